rtl/out/nh_out.sv
