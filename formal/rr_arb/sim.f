// Simulation of the nh_rr_arb harness. Paths are relative to the repository root.
rtl/common/nh_find_first.sv
rtl/common/nh_rr_arb.sv
formal/rr_arb/nh_fv_rr_arb.sv
formal/rr_arb/nh_fv_rr_arb_tb.sv
