# nh_csr_check, the first offsets pass, at its shipped size against a
# reference that applies the rules of the specification position by position
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_check nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_find_first.sv nh_csr_check.sv nh_fv_check.sv
prep -top nh_fv_check

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/csr/nh_csr_check.sv
nh_fv_check.sv
