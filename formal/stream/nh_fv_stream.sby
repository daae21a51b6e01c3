# nh_csr_stream as shipped (32 ring entries, bursts of up to 16 beats), with
# arrays of up to 63 offsets or bases and a memory that can fail any beat,
# bounded from reset. PDR had not closed the properties after 4 minutes and
# k-induction at depth 8 without helpers fails on a_read_whole, so the depth
# is 20 (formal/README.rst, Bounded proofs).
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_stream nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_fifo.sv nh_csr_stream.sv nh_fv_stream.sv
prep -top nh_fv_stream

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/common/nh_fifo.sv
../../rtl/csr/nh_csr_stream.sv
nh_fv_stream.sv
