// Simulation of the nh_pf harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/pf/nh_pf_pkg.sv
rtl/common/nh_fifo.sv
rtl/pf/nh_pf_list.sv
rtl/pf/nh_pf.sv
formal/pf/nh_fv_pf.sv
formal/pf/nh_fv_pf_tb.sv
