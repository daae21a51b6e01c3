rtl/red/nh_red_pkg.sv
rtl/red/nh_red.sv
