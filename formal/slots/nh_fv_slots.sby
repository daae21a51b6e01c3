# nh_qmgr_slots at 2 and 4 job slots with 2 queues, and at its shipped 4 slots
# and 8 queues, unbounded. The bmc task is there for a trace when PDR finds a
# failure. It stops at depth 10 because step 11 alone takes minutes on yices.
# That depth is too short for a late abort, so a failure of a_abort_wait may
# need a deeper run by hand to get its trace.
[tasks]
prove_s2q2 prove s2q2
prove_s4q2 prove s4q2
prove_s4q8 prove s4q8
cover_s4q2 cover s4q2
bmc_s4q2 bmc s4q2

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 10
cover: depth 16
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
s2q2: read_slang -D FORMAL -D SYNTHESIS -G SLOTS=2 -G QUEUES=2 --top nh_fv_slots nh_pkg.sv nh_find_first.sv nh_qmgr_slots.sv nh_fv_slots.sv
s4q2: read_slang -D FORMAL -D SYNTHESIS -G SLOTS=4 -G QUEUES=2 --top nh_fv_slots nh_pkg.sv nh_find_first.sv nh_qmgr_slots.sv nh_fv_slots.sv
s4q8: read_slang -D FORMAL -D SYNTHESIS -G SLOTS=4 -G QUEUES=8 --top nh_fv_slots nh_pkg.sv nh_find_first.sv nh_qmgr_slots.sv nh_fv_slots.sv
prep -top nh_fv_slots

[files]
../../rtl/common/nh_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/qmgr/nh_qmgr_slots.sv
nh_fv_slots.sv
