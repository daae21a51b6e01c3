[tasks]
bursts bursts_cfg bmc
jobs jobs_cfg bmc
reset reset_cfg bmc
cover jobs_cfg

[options]
bmc: mode bmc
bursts: depth 16
jobs: depth 12
reset: depth 12
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
bursts_cfg: read_slang -D FORMAL -D SYNTHESIS -G CHECK_JOBS=0 -G CHECK_RESET=0 --top nh_fv_out nh_pkg.sv nh_find_first.sv nh_fifo.sv nh_skid.sv nh_out_txn.sv nh_out.sv nh_fv_out.sv
jobs_cfg: read_slang -D FORMAL -D SYNTHESIS -G CHECK_BURSTS=0 -G CHECK_RESET=0 -G STRIDE_FIXED=1 --top nh_fv_out nh_pkg.sv nh_find_first.sv nh_fifo.sv nh_skid.sv nh_out_txn.sv nh_out.sv nh_fv_out.sv
reset_cfg: read_slang -D FORMAL -D SYNTHESIS -G CHECK_BURSTS=0 -G CHECK_JOBS=0 -G STRIDE_FIXED=1 --top nh_fv_out nh_pkg.sv nh_find_first.sv nh_fifo.sv nh_skid.sv nh_out_txn.sv nh_out.sv nh_fv_out.sv
prep -top nh_fv_out

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_fifo.sv
../../rtl/common/nh_skid.sv
../../rtl/out/nh_out_txn.sv
../../rtl/out/nh_out.sv
nh_fv_out.sv
