# nh_mshr at 4 MSHRs, 2 waiters each and 8 ROB slots, bounded from reset. PDR
# had not closed these properties after 3 minutes at 2 MSHRs, and each further step of
# the bounded check takes about twice as long, so the depth is 9. An MSHR
# allocated in cycle 2 presents its read in cycle 3 and can be answered in
# cycle 4 and replayed in cycle 6, or retired at small watchdog limits, so
# depth 9 reaches a replay with data and one with a timeout, a merge of the
# followed slot and a late answer (the cover task shows each), but not an
# MSHR retired twice or a limit above about 5.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr.sv nh_fv_mshr.sv
prep -top nh_fv_mshr

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_secded_pkg.sv
../../rtl/cache/nh_cache_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_find_first2.sv
../../rtl/common/nh_popcount.sv
../../rtl/common/nh_fifo.sv
../../rtl/common/nh_skid.sv
../../rtl/cache/nh_mshr_port.sv
../../rtl/cache/nh_mshr.sv
nh_fv_mshr.sv
