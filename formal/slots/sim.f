// Simulation of the nh_qmgr_slots harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_find_first.sv
rtl/qmgr/nh_qmgr_slots.sv
formal/slots/nh_fv_slots.sv
formal/slots/nh_fv_slots_tb.sv
