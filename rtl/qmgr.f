// Queue manager, paths from the repository root
rtl/qmgr/nh_qmgr_pkg.sv
rtl/qmgr/nh_qmgr_wdog.sv
rtl/qmgr/nh_qmgr_rd.sv
rtl/qmgr/nh_qmgr_cpl.sv
rtl/qmgr/nh_qmgr.sv
