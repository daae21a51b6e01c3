// Simulation of the nh_qmgr_rd harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/qmgr/nh_qmgr_pkg.sv
rtl/common/nh_find_first.sv
rtl/common/nh_skid.sv
rtl/qmgr/nh_qmgr_wdog.sv
rtl/qmgr/nh_qmgr_rd.sv
rtl/qmgr/nh_qmgr_cpl.sv
formal/qmgr/nh_fv_qmgr.sv
formal/qmgr/nh_fv_qmgr_tb.sv
