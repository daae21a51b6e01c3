// Queue manager, paths from the repository root
rtl/qmgr/nh_qmgr_pkg.sv
rtl/qmgr/nh_qmgr_wdog.sv
rtl/qmgr/nh_qmgr_rd.sv
rtl/qmgr/nh_qmgr_cpl.sv
rtl/qmgr/nh_qmgr_ring.sv
rtl/qmgr/nh_qmgr_disp.sv
rtl/qmgr/nh_qmgr_slots.sv
rtl/qmgr/nh_qmgr_cmd.sv
rtl/qmgr/nh_qmgr_upd.sv
rtl/qmgr/nh_qmgr_err.sv
rtl/qmgr/nh_qmgr.sv
