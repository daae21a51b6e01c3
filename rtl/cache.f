// Row cache and MSHRs, paths from the repository root
rtl/cache/nh_cache_pkg.sv
rtl/cache/nh_cache_victim.sv
rtl/cache/nh_cache_decide.sv
rtl/cache/nh_cache_data.sv
rtl/cache/nh_cache_scrub.sv
rtl/cache/nh_cache_hit.sv
rtl/cache/nh_cache_write.sv
rtl/cache/nh_cache_bank.sv
rtl/cache/nh_cache.sv
rtl/cache/nh_mshr_port.sv
rtl/cache/nh_mshr_candidates.sv
rtl/cache/nh_mshr_hint.sv
rtl/cache/nh_mshr_direct.sv
rtl/cache/nh_mshr.sv
