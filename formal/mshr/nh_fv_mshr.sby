# nh_mshr. a_wait_bound and a_link_free are proved by k-induction with the
# h_wait and h_link helpers, at 16 MSHRs with 4 waiters each and 32 ROB slots.
# The other properties are bounded from reset at depth 9, at 4 MSHRs with 2
# waiters each and 8 ROB slots, and formal/README.rst (Bounded proofs) says
# what that depth reaches and what it does not. They are split over tasks that
# run side by side, because the replay checks take about twice as long as the
# others. a_one_answer runs with the R channel of port 1 driven freely, so
# that any beat, with any ID, can meet an answer on port 0.
[tasks]
prove
bmc_lines
bmc_replay
bmc_answer
cover
cover_answer

[options]
prove: mode prove
prove: depth 2
bmc_lines: mode bmc
bmc_lines: depth 9
bmc_replay: mode bmc
bmc_replay: depth 9
bmc_answer: mode bmc
bmc_answer: depth 9
cover: mode cover
cover: depth 12
cover_answer: mode cover
cover_answer: depth 12
timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G MSHRS=16 -G WAITERS=4 -G ROB_ENTRIES=32 -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
bmc_lines: read_slang -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
bmc_replay: read_slang -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
bmc_answer: read_slang -G FREE_R_PORT=1 -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
cover: read_slang -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
cover_answer: read_slang -G FREE_R_PORT=1 -D FORMAL -D SYNTHESIS --top nh_fv_mshr nh_pkg.sv nh_secded_pkg.sv nh_cache_pkg.sv nh_find_first.sv nh_find_first2.sv nh_popcount.sv nh_fifo.sv nh_skid.sv nh_mshr_port.sv nh_mshr_candidates.sv nh_mshr_hint.sv nh_mshr_direct.sv nh_mshr.sv nh_fv_mshr.sv
prep -top nh_fv_mshr
prove: chformal -remove nh_fv_mshr/*a_replay_once nh_fv_mshr/*a_free_no_waiter nh_fv_mshr/*a_id_free nh_fv_mshr/*a_owner_live nh_fv_mshr/*a_free_after_tag nh_fv_mshr/*a_one_answer
bmc_lines: chformal -remove nh_fv_mshr/*a_replay_once nh_fv_mshr/*a_free_no_waiter nh_fv_mshr/a_link_free nh_fv_mshr/*a_wait_bound nh_fv_mshr/h_* nh_fv_mshr/*a_one_answer
bmc_replay: chformal -remove nh_fv_mshr/*a_id_free nh_fv_mshr/*a_wait_bound nh_fv_mshr/*a_owner_live nh_fv_mshr/*a_free_after_tag nh_fv_mshr/a_link_free nh_fv_mshr/h_* nh_fv_mshr/*a_one_answer
bmc_answer: chformal -remove nh_fv_mshr/*a_replay_once nh_fv_mshr/*a_free_no_waiter nh_fv_mshr/*a_id_free nh_fv_mshr/*a_wait_bound nh_fv_mshr/*a_owner_live nh_fv_mshr/*a_free_after_tag nh_fv_mshr/a_link_free nh_fv_mshr/h_*
cover: chformal -remove nh_fv_mshr/c_other_port_id
cover_answer: chformal -remove nh_fv_mshr/c_replay_data nh_fv_mshr/c_replay_timeout nh_fv_mshr/c_late nh_fv_mshr/c_merge nh_fv_mshr/c_refetch_answered nh_fv_mshr/c_refetch_retired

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
../../rtl/cache/nh_mshr_candidates.sv
../../rtl/cache/nh_mshr_hint.sv
../../rtl/cache/nh_mshr_direct.sv
../../rtl/cache/nh_mshr.sv
nh_fv_mshr.sv
