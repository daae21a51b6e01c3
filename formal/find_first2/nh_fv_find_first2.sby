[tasks]
prove_n5 prove n5
prove_n8 prove n8
prove_n16 prove n16
prove_n256 prove n256
cover_n16 cover n16

[options]
prove: mode prove
cover: mode cover
cover: depth 1
timeout 300

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n5: read_slang -D FORMAL -D SYNTHESIS -G N=5 --top nh_fv_find_first2 nh_find_first2.sv nh_fv_find_first2.sv
n8: read_slang -D FORMAL -D SYNTHESIS -G N=8 --top nh_fv_find_first2 nh_find_first2.sv nh_fv_find_first2.sv
n16: read_slang -D FORMAL -D SYNTHESIS -G N=16 --top nh_fv_find_first2 nh_find_first2.sv nh_fv_find_first2.sv
n256: read_slang -D FORMAL -D SYNTHESIS -G N=256 --top nh_fv_find_first2 nh_find_first2.sv nh_fv_find_first2.sv
prep -top nh_fv_find_first2

[files]
../../rtl/common/nh_find_first2.sv
nh_fv_find_first2.sv
