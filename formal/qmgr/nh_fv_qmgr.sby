# nh_qmgr control master: nh_qmgr_rd, with its list port on, and nh_qmgr_cpl at
# their shipped 16 read slots and 4 job slots. The h_* helpers tie every read
# and write on its way to the generation of its slot and the unit's dispatch
# order to the harness's, which makes the properties inductive at depth 3.
# The response task bounds the time to each job's completion record under
# stated answer times, and respcover reaches a record for a job at least 8
# cycles old under them.
[tasks]
prove
cover
response
respcover

[options]
prove: mode prove
prove: depth 3
response: mode prove
response: depth 3
respcover: mode cover
respcover: depth 16
cover: mode cover
cover: depth 14
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G SLOTS=16 -D FORMAL -D SYNTHESIS --top nh_fv_qmgr nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_rd.sv nh_qmgr_cpl.sv nh_fv_qmgr.sv
cover: read_slang -G SLOTS=16 -D FORMAL -D SYNTHESIS --top nh_fv_qmgr nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_rd.sv nh_qmgr_cpl.sv nh_fv_qmgr.sv
response: read_slang -G SLOTS=16 -G RESPONSE=1 -D FORMAL -D SYNTHESIS --top nh_fv_qmgr nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_rd.sv nh_qmgr_cpl.sv nh_fv_qmgr.sv
respcover: read_slang -G SLOTS=16 -G RESPONSE=1 -D FORMAL -D SYNTHESIS --top nh_fv_qmgr nh_pkg.sv nh_qmgr_pkg.sv nh_find_first.sv nh_skid.sv nh_qmgr_wdog.sv nh_qmgr_rd.sv nh_qmgr_cpl.sv nh_fv_qmgr.sv
prep -top nh_fv_qmgr

[files]
../../rtl/common/nh_pkg.sv
../../rtl/qmgr/nh_qmgr_pkg.sv
../../rtl/common/nh_find_first.sv
../../rtl/common/nh_skid.sv
../../rtl/qmgr/nh_qmgr_wdog.sv
../../rtl/qmgr/nh_qmgr_rd.sv
../../rtl/qmgr/nh_qmgr_cpl.sv
nh_fv_qmgr.sv
