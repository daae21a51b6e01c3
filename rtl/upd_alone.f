// The update unit's arithmetic with the FP parts it uses, checked on its own
// while nh_upd is not part of rtl/nh.f
rtl/fp/nh_fp_pkg.sv
rtl/fp/nh_fp_lzc.sv
-f rtl/upd.f
