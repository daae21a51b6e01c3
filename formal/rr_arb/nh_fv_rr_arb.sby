[tasks]
prove_n2 prove n2
prove_n3 prove n3
prove_n4 prove n4
prove_n8 prove n8
cover_n4 cover n4
bmc_n4 bmc n4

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
n2: read_slang -D FORMAL -D SYNTHESIS -G N=2 --top nh_fv_rr_arb nh_find_first.sv nh_rr_arb.sv nh_fv_rr_arb.sv
n3: read_slang -D FORMAL -D SYNTHESIS -G N=3 --top nh_fv_rr_arb nh_find_first.sv nh_rr_arb.sv nh_fv_rr_arb.sv
n4: read_slang -D FORMAL -D SYNTHESIS -G N=4 --top nh_fv_rr_arb nh_find_first.sv nh_rr_arb.sv nh_fv_rr_arb.sv
n8: read_slang -D FORMAL -D SYNTHESIS -G N=8 --top nh_fv_rr_arb nh_find_first.sv nh_rr_arb.sv nh_fv_rr_arb.sv
prep -top nh_fv_rr_arb

[files]
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_rr_arb.sv
nh_fv_rr_arb.sv
