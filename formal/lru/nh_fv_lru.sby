[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_lru nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_fv_lru_pkg.sv nh_fv_lru.sv
prep -top nh_fv_lru

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/cache/nh_cache_pkg.sv
../common/nh_fv_lru_pkg.sv
nh_fv_lru.sv
