// Simulation of the lru_touch harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/cache/nh_cache_pkg.sv
formal/common/nh_fv_lru_pkg.sv
formal/lru/nh_fv_lru.sv
formal/lru/nh_fv_lru_tb.sv
