// Simulation of the nh_qmgr dispatch harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/qmgr/nh_qmgr_pkg.sv
rtl/common/nh_find_first.sv
rtl/common/nh_rr_arb.sv
rtl/common/nh_wrr_arb.sv
rtl/common/nh_skid.sv
rtl/qmgr/nh_qmgr_wdog.sv
rtl/qmgr/nh_qmgr_ring.sv
rtl/qmgr/nh_qmgr_rd.sv
rtl/qmgr/nh_qmgr_disp.sv
rtl/qmgr/nh_qmgr_slots.sv
rtl/qmgr/nh_qmgr_cmd.sv
rtl/qmgr/nh_qmgr_upd.sv
rtl/qmgr/nh_qmgr_err.sv
rtl/qmgr/nh_qmgr_cpl.sv
rtl/qmgr/nh_qmgr.sv
formal/disp/nh_fv_disp.sv
formal/disp/nh_fv_disp_tb.sv
