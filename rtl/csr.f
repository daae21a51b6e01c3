rtl/csr/nh_csr_pkg.sv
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
