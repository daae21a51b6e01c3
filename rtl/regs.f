rtl/regs/nh_regs_tdesc.sv
rtl/regs/nh_regs_elog.sv
rtl/regs/nh_regs_cache.sv
rtl/regs/nh_regs_pf.sv
rtl/regs/nh_regs_queue.sv
rtl/regs/nh_regs.sv
