// Whole shipped design, paths from the repository root
-f rtl/common.f
-f rtl/fp.f
-f rtl/regs.f
-f rtl/qmgr.f
-f rtl/csr.f
-f rtl/agen.f
-f rtl/cache.f
-f rtl/pf.f
-f rtl/rob.f
-f rtl/deq.f
-f rtl/red.f
-f rtl/fin.f
-f rtl/out.f
-f rtl/upd.f
rtl/top/nh_top.sv
