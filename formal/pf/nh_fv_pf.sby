# nh_pf at its shipped size. prove is k-induction with the h_* helpers and
# without the row value check (DATA=0); bmcdata is bounded, without helpers and
# with the list contents checked.
[tasks]
prove
bmcdata

[options]
prove: mode prove
prove: depth 3
bmcdata: mode bmc
bmcdata: depth 5
timeout 3600

[engines]
bmcdata: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
prove: read_slang -G DATA=0 -D FORMAL -D SYNTHESIS --top nh_fv_pf nh_pkg.sv nh_pf_pkg.sv nh_fifo.sv nh_pf_list.sv nh_pf.sv nh_fv_pf.sv
bmcdata: read_slang -G HELPERS=0 -D FORMAL -D SYNTHESIS --top nh_fv_pf nh_pkg.sv nh_pf_pkg.sv nh_fifo.sv nh_pf_list.sv nh_pf.sv nh_fv_pf.sv
prep -top nh_fv_pf

[files]
../../rtl/common/nh_pkg.sv
../../rtl/pf/nh_pf_pkg.sv
../../rtl/common/nh_fifo.sv
../../rtl/pf/nh_pf_list.sv
../../rtl/pf/nh_pf.sv
nh_fv_pf.sv
