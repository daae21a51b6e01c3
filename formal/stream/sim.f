// Simulation of the nh_csr_stream harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/common/nh_fifo.sv
rtl/csr/nh_csr_stream.sv
formal/stream/nh_fv_stream.sv
formal/stream/nh_fv_stream_tb.sv
