# nh_pf at its shipped size, bounded: bmcdata checks the list contents without
# helpers, and bmchelp checks the helpers from reset. The k-induction task of
# the same harness is in formal/pfk.
[tasks]
bmcdata
bmchelp

[options]
mode bmc
depth 5
timeout 3600

[engines]
smtbmc bitwuzla

[script]
bmcdata: read_slang -G HELPERS=0 -D FORMAL -D SYNTHESIS --top nh_fv_pf nh_pkg.sv nh_pf_pkg.sv nh_fifo.sv nh_pf_list.sv nh_pf.sv nh_fv_pf.sv
bmchelp: read_slang -G DATA=0 -D FORMAL -D SYNTHESIS --top nh_fv_pf nh_pkg.sv nh_pf_pkg.sv nh_fifo.sv nh_pf_list.sv nh_pf.sv nh_fv_pf.sv
prep -top nh_fv_pf

[files]
../../rtl/common/nh_pkg.sv
../../rtl/pf/nh_pf_pkg.sv
../../rtl/common/nh_fifo.sv
../../rtl/pf/nh_pf_list.sv
../../rtl/pf/nh_pf.sv
nh_fv_pf.sv
