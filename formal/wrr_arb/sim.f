// Simulation of the nh_wrr_arb harness. Paths are relative to the repository root.
rtl/common/nh_find_first.sv
rtl/common/nh_wrr_arb.sv
formal/wrr_arb/nh_fv_wrr_arb.sv
formal/wrr_arb/nh_fv_wrr_arb_tb.sv
