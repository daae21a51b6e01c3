# nh_csr bag window at 2 slots, bounded from reset. PDR had not closed these
# properties after 6 minutes, and each further step of the bounded check
# takes about twice as long, so the depth is 10. A bag taken in cycle 2 is
# fetched in cycle 4, lands in cycle 5 and picks its first token in cycle 6,
# so depth 10 reaches a whole bag of up to 3 tokens in each slot, an early
# close and its drain, and the end of a job right after its last bag, but not
# a ring that wraps, nor the first token of a slot's second delta bag (step
# 11), so it does not suffice (formal/README.rst, Bounded proofs).
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_csr nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_popcount.sv nh_find_first.sv nh_fifo.sv nh_rr_arb.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_dec_wide.sv nh_ram_1r1w.sv nh_csr_decode.sv nh_csr_token.sv nh_csr_window.sv nh_fv_csr.sv
# read_slang flattens the design, so the decoders are cut at their output
# nets. The cut comes before any optimization, which could otherwise merge
# logic of the harness with the logic behind a cut net.
hierarchy -top nh_fv_csr
proc
cutpoint w:u_dut.u_token.idx_word w:u_dut.u_token.idx_single w:u_dut.u_token.idx_double w:u_dut.u_token.wgt_word w:u_dut.u_token.wgt_single w:u_dut.u_token.wgt_double
prep -top nh_fv_csr

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_fifo.sv
../../rtl/common/nh_rr_arb.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_secded_dec_wide.sv
../common/nh_ram_1r1w.sv
../../rtl/csr/nh_csr_decode.sv
../../rtl/csr/nh_csr_token.sv
../../rtl/csr/nh_csr_window.sv
nh_fv_csr.sv
