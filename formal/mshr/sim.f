// Simulation of the nh_mshr harness. Paths are relative to the repository root.
rtl/common/nh_pkg.sv
rtl/common/nh_secded_pkg.sv
rtl/cache/nh_cache_pkg.sv
rtl/common/nh_find_first.sv
rtl/common/nh_find_first2.sv
rtl/common/nh_popcount.sv
rtl/common/nh_fifo.sv
rtl/common/nh_skid.sv
rtl/cache/nh_mshr_port.sv
rtl/cache/nh_mshr_candidates.sv
rtl/cache/nh_mshr_hint.sv
rtl/cache/nh_mshr_direct.sv
rtl/cache/nh_mshr.sv
formal/mshr/nh_fv_mshr.sv
formal/mshr/nh_fv_mshr_tb.sv
