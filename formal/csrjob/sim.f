// Simulation of the nh_csr job-end harness, with the whole unit, the real RAM
// wrapper and the macro models. Paths are relative to the repository root.
-f rtl/macros.f
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/common/nh_ram_pkg.sv
rtl/csr/nh_csr_pkg.sv
rtl/common/nh_popcount.sv
rtl/common/nh_find_first.sv
rtl/common/nh_fifo.sv
rtl/common/nh_rr_arb.sv
rtl/common/nh_secded_enc.sv
rtl/common/nh_secded_dec.sv
rtl/common/nh_secded_enc_wide.sv
rtl/common/nh_secded_dec_wide.sv
rtl/common/nh_ecc_inject.sv
rtl/common/nh_ram_macro_1r1w.sv
rtl/common/nh_ram_read.sv
rtl/common/nh_ram_1r1w.sv
rtl/csr/nh_csr_stream.sv
rtl/csr/nh_csr_check.sv
rtl/csr/nh_csr_rows.sv
rtl/csr/nh_csr_offbuf.sv
rtl/csr/nh_csr_open.sv
rtl/csr/nh_csr_decode.sv
rtl/csr/nh_csr_token.sv
rtl/csr/nh_csr_window.sv
rtl/csr/nh_csr_bases.sv
rtl/csr/nh_csr_short.sv
rtl/csr/nh_csr_reads.sv
rtl/csr/nh_csr.sv
formal/csrjob/nh_fv_csrjob.sv
formal/csrjob/nh_fv_csrjob_tb.sv
