# nh_qmgr dispatch at its shipped 8 queues and 4 job slots. The ring fetch,
# the control reads and the completion unit are cut at their outputs, and the
# harness holds the completion unit's outputs to what the qmgr proof shows.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 18
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS --top nh_fv_disp nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_rr_arb.sv nh_wrr_arb.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_ring.sv nh_qmgr_rd.sv nh_qmgr_disp.sv nh_qmgr_slots.sv nh_qmgr_cmd.sv nh_qmgr_upd.sv nh_qmgr_err.sv nh_qmgr_cpl.sv nh_qmgr.sv nh_fv_disp.sv
# read_slang flattens the design, so the units are cut at their output nets.
# The cut comes before any optimization, which could otherwise merge logic of
# the harness with the logic behind a cut net.
hierarchy -top nh_fv_disp
proc
cutpoint w:u_dut.job_retire w:u_dut.job_retire_slot w:u_dut.cmd_retire w:u_dut.retire_queue w:u_dut.cmd_ready w:u_dut.cpl_tail w:u_dut.cpl_err_valid w:u_dut.cpl_err_event w:u_dut.late_wr w:u_dut.hold_state w:u_dut.hold_desc w:u_dut.hold_reason w:u_dut.ring_head w:u_dut.fetch_valid w:u_dut.fetch_queue w:u_dut.fetch_addr w:u_dut.fetch_ready w:u_dut.beat_valid w:u_dut.beat_second w:u_dut.beat_data w:u_dut.beat_queue w:u_dut.fetch_end w:u_dut.fetch_reason w:u_dut.late_rd
prep -top nh_fv_disp

[files]
../../rtl/common/nh_pkg.sv
../../rtl/qmgr/nh_qmgr_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_rr_arb.sv
../../rtl/common/nh_wrr_arb.sv
../../rtl/common/nh_skid.sv
../../rtl/qmgr/nh_qmgr_wdog.sv
../../rtl/qmgr/nh_qmgr_ring.sv
../../rtl/qmgr/nh_qmgr_rd.sv
../../rtl/qmgr/nh_qmgr_disp.sv
../../rtl/qmgr/nh_qmgr_slots.sv
../../rtl/qmgr/nh_qmgr_cmd.sv
../../rtl/qmgr/nh_qmgr_upd.sv
../../rtl/qmgr/nh_qmgr_err.sv
../../rtl/qmgr/nh_qmgr_cpl.sv
../../rtl/qmgr/nh_qmgr.sv
nh_fv_disp.sv
