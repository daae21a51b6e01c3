// Simulation of the nh_out harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_find_first.sv
rtl/common/nh_fifo.sv
rtl/common/nh_skid.sv
rtl/out/nh_out_txn.sv
rtl/out/nh_out.sv
formal/out/nh_fv_out.sv
formal/out/nh_fv_out_tb.sv
