// The update unit's square root and division with the FP parts they use, for
// the arithmetic bench
rtl/fp/nh_fp_pkg.sv
rtl/fp/nh_fp_lzc.sv
rtl/upd/nh_upd_sqrt.sv
rtl/upd/nh_upd_div.sv
