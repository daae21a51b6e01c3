[tasks]
prove_d2 prove d2
prove_d3 prove d3
prove_d4 prove d4
prove_d5 prove d5
cover_d3 cover d3
bmc_d3 bmc d3

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 20
cover: depth 12
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
d2: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=2 --top nh_fv_fifo nh_fifo.sv nh_fv_fifo.sv
d3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 --top nh_fv_fifo nh_fifo.sv nh_fv_fifo.sv
d4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 --top nh_fv_fifo nh_fifo.sv nh_fv_fifo.sv
d5: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=5 --top nh_fv_fifo nh_fifo.sv nh_fv_fifo.sv
prep -top nh_fv_fifo

[files]
../../rtl/common/nh_fifo.sv
nh_fv_fifo.sv
