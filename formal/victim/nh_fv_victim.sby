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
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_victim nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_cache_victim.sv nh_fv_lru_pkg.sv nh_fv_victim.sv
prep -top nh_fv_victim

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/cache/nh_cache_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/cache/nh_cache_victim.sv
../common/nh_fv_lru_pkg.sv
nh_fv_victim.sv
