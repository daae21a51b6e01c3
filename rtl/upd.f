// Arithmetic of the training path's update unit, after rtl/fp.f
rtl/upd/nh_upd_sqrt.sv
rtl/upd/nh_upd_div.sv
