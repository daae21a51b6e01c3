// Simulation of the nh_fifo harness. Paths are relative to the repository root.
rtl/common/nh_fifo.sv
formal/fifo/nh_fv_fifo.sv
formal/fifo/nh_fv_fifo_tb.sv
