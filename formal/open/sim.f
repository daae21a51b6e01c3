// Simulation of the nh_csr_open harness, with the real bases stream, RAM
// wrapper and macro models. Paths are relative to the repository root.
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_fifo.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/csr/nh_csr_stream.sv
rtl/csr/nh_csr_bases.sv
rtl/csr/nh_csr_open.sv
formal/open/nh_fv_open.sv
formal/open/nh_fv_open_tb.sv
