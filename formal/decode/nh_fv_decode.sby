# nh_csr_decode alone at its shipped 8 window slots. h_row ties the running
# row number of each known slot to the harness record, so k-induction closes.
# The bounded task runs without it, to show the main properties on their own.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D SYNTHESIS --top nh_fv_decode nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_csr_decode.sv nh_fv_decode.sv
bmc: read_slang -G HELPERS=0 -D FORMAL -D SYNTHESIS --top nh_fv_decode nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_csr_decode.sv nh_fv_decode.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top nh_fv_decode nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_csr_decode.sv nh_fv_decode.sv
prep -top nh_fv_decode

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/csr/nh_csr_decode.sv
nh_fv_decode.sv
