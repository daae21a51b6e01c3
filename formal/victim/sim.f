// Simulation of the nh_cache_victim harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/cache/nh_cache_pkg.sv
rtl/common/nh_find_first.sv
rtl/cache/nh_cache_victim.sv
formal/common/nh_fv_lru_pkg.sv
formal/victim/nh_fv_victim.sv
formal/victim/nh_fv_victim_tb.sv
