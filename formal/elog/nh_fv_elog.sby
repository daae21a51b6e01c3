[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_elog nh_pkg.sv nh_secded_pkg.sv nh_find_first.sv nh_secded_enc.sv nh_secded_dec.sv nh_ecc_inject.sv nh_ram_1r1w.sv nh_rr_arb.sv nh_regs_elog.sv nh_fv_elog.sv
prep -top nh_fv_elog

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_ecc_inject.sv
../common/nh_ram_1r1w.sv
../../rtl/common/nh_rr_arb.sv
../../rtl/regs/nh_regs_elog.sv
nh_fv_elog.sv
