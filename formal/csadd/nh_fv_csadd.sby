[tasks]
prove_w3 prove w3
prove_w8 prove w8
prove_w62 prove w62
prove_w78 prove w78
cover_w78 cover w78

[options]
prove: mode prove
cover: mode cover
cover: depth 1
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
w3: read_slang -D FORMAL -D SYNTHESIS -G WIDTH=3 -G LOW_W=1 -G MID_W=1 --top nh_fv_csadd nh_carry_select_add.sv nh_fv_csadd.sv
w8: read_slang -D FORMAL -D SYNTHESIS -G WIDTH=8 -G LOW_W=3 -G MID_W=2 --top nh_fv_csadd nh_carry_select_add.sv nh_fv_csadd.sv
w62: read_slang -D FORMAL -D SYNTHESIS -G WIDTH=62 -G LOW_W=19 -G MID_W=16 --top nh_fv_csadd nh_carry_select_add.sv nh_fv_csadd.sv
w78: read_slang -D FORMAL -D SYNTHESIS -G WIDTH=78 -G LOW_W=27 -G MID_W=24 --top nh_fv_csadd nh_carry_select_add.sv nh_fv_csadd.sv
prep -top nh_fv_csadd

[files]
../../rtl/fp/nh_carry_select_add.sv
nh_fv_csadd.sv
