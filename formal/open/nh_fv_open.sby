# nh_csr_open, the second offsets pass, and nh_csr_bases at their shipped
# sizes, against a reference that applies the offset rules position by
# position and a bases stream cut at its beats (read_slang flattens the
# design, so the cut names the nets that leave the stream)
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_open nh_pkg.sv nh_secded_pkg.sv nh_csr_pkg.sv nh_popcount.sv nh_fifo.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_dec_wide.sv nh_ram_1r1w.sv nh_csr_stream.sv nh_csr_bases.sv nh_csr_open.sv nh_fv_open.sv
# The stream is cut before any optimization, which could otherwise merge
# logic of the harness with the logic behind the cut nets.
hierarchy -top nh_fv_open
proc
cutpoint w:u_bases.beat_valid w:u_bases.beat w:u_bases.o_busy
prep -top nh_fv_open

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/csr/nh_csr_pkg.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_fifo.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_secded_dec_wide.sv
../common/nh_ram_1r1w.sv
../../rtl/csr/nh_csr_stream.sv
../../rtl/csr/nh_csr_bases.sv
../../rtl/csr/nh_csr_open.sv
nh_fv_open.sv
