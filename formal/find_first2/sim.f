// Simulation of the nh_find_first2 harness. Paths are relative to the repository root.
rtl/common/nh_find_first2.sv
formal/find_first2/nh_fv_find_first2.sv
formal/find_first2/nh_fv_find_first2_tb.sv
