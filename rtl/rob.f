rtl/rob/nh_rob.sv
