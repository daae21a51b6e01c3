// The training path's update unit and its arithmetic, after rtl/fp.f
rtl/upd/nh_upd_sqrt.sv
rtl/upd/nh_upd_div.sv
rtl/upd/nh_upd_sum.sv
rtl/upd/nh_upd_scalar.sv
rtl/upd/nh_upd_buf.sv
rtl/upd/nh_upd_lanes.sv
rtl/upd/nh_upd.sv
