[tasks]
clean_64 prove
clean_110 prove
clean_512 prove
flips_64 prove
flips_110 prove
flips_512 prove
cover_512 cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
clean_64: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=64 -G GRANULE_W=64 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
clean_110: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=110 -G GRANULE_W=110 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
clean_512: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=512 -G GRANULE_W=64 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
flips_64: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=64 -G GRANULE_W=64 -G ZERO_DATA=1 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
flips_110: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=110 -G GRANULE_W=110 -G ZERO_DATA=1 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
flips_512: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=512 -G GRANULE_W=64 -G ZERO_DATA=1 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
cover_512: read_slang -D FORMAL -D SYNTHESIS -G DATA_W=512 -G GRANULE_W=64 -G ZERO_DATA=1 --top nh_fv_secded nh_secded_pkg.sv nh_popcount.sv nh_secded_enc.sv nh_secded_dec.sv nh_secded_enc_wide.sv nh_secded_dec_wide.sv nh_fv_secded.sv
prep -top nh_fv_secded

[files]
../../rtl/common/nh_secded_pkg.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_secded_enc.sv
../../rtl/common/nh_secded_dec.sv
../../rtl/common/nh_secded_enc_wide.sv
../../rtl/common/nh_secded_dec_wide.sv
nh_fv_secded.sv
