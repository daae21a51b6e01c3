// Prefetch unit, paths from the repository root
rtl/pf/nh_pf_pkg.sv
rtl/pf/nh_pf_list.sv
rtl/pf/nh_pf.sv
