[tasks]
prove_n2 prove n2
prove_n3 prove n3
prove_n4 prove n4
cover_n3 cover n3
bmc_n3 bmc n3

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 20
cover: depth 16
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
n2: read_slang -D FORMAL -D SYNTHESIS -G N=2 --top nh_fv_wrr_arb nh_find_first.sv nh_wrr_arb.sv nh_fv_wrr_arb.sv
n3: read_slang -D FORMAL -D SYNTHESIS -G N=3 --top nh_fv_wrr_arb nh_find_first.sv nh_wrr_arb.sv nh_fv_wrr_arb.sv
n4: read_slang -D FORMAL -D SYNTHESIS -G N=4 --top nh_fv_wrr_arb nh_find_first.sv nh_wrr_arb.sv nh_fv_wrr_arb.sv
prep -top nh_fv_wrr_arb

[files]
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_wrr_arb.sv
nh_fv_wrr_arb.sv
