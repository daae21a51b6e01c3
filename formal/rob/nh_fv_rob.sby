[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 8
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_rob nh_pkg.sv nh_secded_pkg.sv nh_popcount.sv nh_find_first.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_ecc_inject.sv nh_ram_1r1w.sv nh_rr_arb.sv nh_rob.sv nh_fv_rob.sv
prep -top nh_fv_rob

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_secded_enc_wide.sv
../../rtl/common/nh_secded_dec_wide.sv
../../rtl/common/nh_ecc_inject.sv
../common/nh_ram_1r1w.sv
../../rtl/common/nh_rr_arb.sv
../../rtl/rob/nh_rob.sv
nh_fv_rob.sv
