# nh_csr_open, the second offsets pass, at its shipped size against a
# reference that applies the offset rules position by position
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_open nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_csr_open.sv nh_fv_open.sv
prep -top nh_fv_open

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/csr/nh_csr_open.sv
nh_fv_open.sv
