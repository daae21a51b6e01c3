# k-induction of the nh_pf harness with its h_* helpers and without the row
# value check. It does not close yet, so it is not in FORMAL_PROOFS.
[tasks]
prove

[options]
mode prove
depth 3
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -G DATA=0 -D FORMAL -D SYNTHESIS --top nh_fv_pf nh_pkg.sv nh_pf_pkg.sv nh_fifo.sv nh_pf_list.sv nh_pf.sv nh_fv_pf.sv
prep -top nh_fv_pf

[files]
../../rtl/common/nh_pkg.sv
../../rtl/pf/nh_pf_pkg.sv
../../rtl/common/nh_fifo.sv
../../rtl/pf/nh_pf_list.sv
../../rtl/pf/nh_pf.sv
../pf/nh_fv_pf.sv
