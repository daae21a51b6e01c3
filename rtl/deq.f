rtl/deq/nh_deq_pkg.sv
rtl/deq/nh_deq_lanes.sv
rtl/deq/nh_deq.sv
