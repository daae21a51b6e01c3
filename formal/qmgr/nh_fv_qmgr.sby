# nh_qmgr control master: nh_qmgr_rd at 4 read slots and nh_qmgr_cpl at its
# shipped 4 job slots, bounded from reset. PDR had not closed these properties
# after 3 minutes, so the check is bounded. Depth 12 reaches a read retired
# by the watchdog while the memory still holds it, a late answer beside a new
# read, a job retired while all four job slots are busy and a late B response
# (the cover task shows each), but not a slot reused after many retirements.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_qmgr nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_rd.sv nh_qmgr_cpl.sv nh_fv_qmgr.sv
prep -top nh_fv_qmgr

[files]
../../rtl/common/nh_pkg.sv
../../rtl/qmgr/nh_qmgr_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_skid.sv
../../rtl/qmgr/nh_qmgr_wdog.sv
../../rtl/qmgr/nh_qmgr_rd.sv
../../rtl/qmgr/nh_qmgr_cpl.sv
nh_fv_qmgr.sv
