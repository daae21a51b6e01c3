# The job ends of nh_csr at its shipped size, with the passes, the window, the
# buffers and the read answers cut at their outputs (read_slang flattens the
# design, so the cuts name the nets that leave each unit).
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_csrjob nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_ram_pkg.sv nh_popcount.sv nh_find_first.sv nh_fifo.sv nh_rr_arb.sv nh_secded_enc.sv nh_secded_enc_wide.sv nh_secded_dec.sv nh_secded_dec_wide.sv nh_ecc_inject.sv nh_ram_1r1w.sv nh_csr_stream.sv nh_csr_check.sv nh_csr_rows.sv nh_csr_offbuf.sv nh_csr_open.sv nh_csr_token.sv nh_csr_window.sv nh_csr_decode.sv nh_csr_bases.sv nh_csr_short.sv nh_csr_reads.sv nh_csr.sv nh_fv_csrjob.sv
# The cuts come before any optimization, which could otherwise merge logic
# of the harness with the logic behind a cut net.
hierarchy -top nh_fv_csrjob
proc
cutpoint w:u_dut.check_idle w:u_dut.check_done_valid w:u_dut.check_done_job w:u_dut.check_beat_ready w:u_dut.check_stream_busy w:u_dut.check_req_valid w:u_dut.check_req w:u_dut.check_rd_valid w:u_dut.check_rd_entry w:u_dut.check_beat_valid w:u_dut.check_beat w:u_dut.open_stream_busy w:u_dut.open_req_valid w:u_dut.open_req w:u_dut.open_rd_valid w:u_dut.open_rd_entry w:u_dut.open_beat_valid w:u_dut.open_beat w:u_dut.open_job_ready w:u_dut.open_stream_start w:u_dut.open_stream_job w:u_dut.open_beat_ready w:u_dut.item_valid w:u_dut.item w:u_dut.item_ready w:u_dut.window_req_valid w:u_dut.window_req w:u_dut.token_valid w:u_dut.o_token w:u_dut.bag_closed w:u_dut.bag_closed_job w:u_dut.eoj w:u_dut.eoj_job w:u_dut.window_single w:u_dut.window_double w:u_dut.u_off_buf.rdata w:u_dut.off_word w:u_dut.off_single w:u_dut.off_double w:u_dut.u_check.o_end w:u_dut.u_open.o_end w:u_dut.u_window.o_end w:u_dut.u_reads.rsp_valid_r w:u_dut.u_reads.rsp_tag w:u_dut.bases_busy w:u_dut.bases_req_valid w:u_dut.bases_req w:u_dut.based_valid w:u_dut.based w:u_dut.bases_single w:u_dut.bases_double w:u_dut.u_bases.o_end w:u_dut.short_req_valid w:u_dut.short_req w:u_dut.rows_busy w:u_dut.rows_req_valid w:u_dut.rows_req w:u_dut.rows_rd_valid w:u_dut.rows_rd_entry
prep -top nh_fv_csrjob

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/common/nh_ram_pkg.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_fifo.sv
../../rtl/common/nh_rr_arb.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_enc_wide.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_secded_dec_wide.sv
../../rtl/common/nh_ecc_inject.sv
../common/nh_ram_1r1w.sv
../../rtl/csr/nh_csr_stream.sv
../../rtl/csr/nh_csr_check.sv
../../rtl/csr/nh_csr_rows.sv
../../rtl/csr/nh_csr_offbuf.sv
../../rtl/csr/nh_csr_open.sv
../../rtl/csr/nh_csr_token.sv
../../rtl/csr/nh_csr_window.sv
../../rtl/csr/nh_csr_decode.sv
../../rtl/csr/nh_csr_bases.sv
../../rtl/csr/nh_csr_short.sv
../../rtl/csr/nh_csr_reads.sv
../../rtl/csr/nh_csr.sv
nh_fv_csrjob.sv
