rtl/fin/nh_fin.sv
