rtl/out/nh_out_txn.sv
rtl/out/nh_out.sv
