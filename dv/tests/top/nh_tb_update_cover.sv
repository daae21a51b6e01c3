// Cover points of the training path, on unit signals that the ports do not show.
// A netlist build has neither the units nor the queue manager's package, so the
// module is left out there.
`ifndef NH_TB_NETLIST
module nh_tb_update_cover
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
  import nh_red_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entries into nh_upd and row bags in nh_red
    input logic                    i_entry_opens,
    input logic    [BAG_LEN_W-1:0] i_entry_count,
    input logic                    i_entry_poison,
    input logic                    i_red_issue_valid,
    input red_op_e                 i_red_issue_kind,
    input logic                    i_red_issue_row_bag,

    // Training rows at nh_out
    input logic i_row_dropped,

    // Dispatch barriers in nh_qmgr
    input hold_state_e [NUM_QUEUES-1:0]             i_hold_state,
    input logic        [NUM_QUEUES-1:0]             i_hold_is_update,
    input logic        [NUM_QUEUES-1:0]             i_update_running,
    input logic        [NUM_QUEUES-1:0][JOBS_W-1:0] i_jobs,

    // Walks and the table-bad mark
    input upd_state_e i_walk_state,
    input logic       i_walk_done,
    input logic       i_table_bad,

    // First pass and early end in nh_csr
    input logic        i_rows_fail,
    input err_reason_e i_rows_fail_reason,
    input logic        i_row_bag_poisoned,

    // Update buffer
    input ecc_count_t i_buf_ecc
);

  // Barrier waits, per queue
  logic [NUM_QUEUES-1:0] hold_full;
  logic [NUM_QUEUES-1:0] wait_drain;
  logic [NUM_QUEUES-1:0] wait_other;
  logic [NUM_QUEUES-1:0] wait_record;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      hold_full[queue] = i_hold_state[queue] == HOLD_FULL;
      wait_drain[queue] = hold_full[queue] && i_hold_is_update[queue] && !i_update_running[queue]
          && i_jobs[queue] != '0;
      wait_other[queue] = hold_full[queue] && i_hold_is_update[queue] && !i_update_running[queue]
          && (i_update_running & ~(NUM_QUEUES'(1) << queue)) != '0;
      wait_record[queue] = hold_full[queue] && i_update_running[queue];
    end
  end

  // The first-pass verdict holds until the next job starts, so count its first cycle
  logic rows_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_fail_r <= 1'b0;
    end else begin
      rows_fail_r <= i_rows_fail;
    end
  end

  // Entries
  cp_upd_entry_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_opens && !i_entry_poison && i_entry_count == '0);

  cp_upd_entry_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_opens && !i_entry_poison && i_entry_count == BAG_LEN_W'(1));

  cp_upd_entry_many :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_opens && !i_entry_poison && i_entry_count > BAG_LEN_W'(1));

  cp_upd_row_bag_copy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_red_issue_valid && i_red_issue_kind == OP_ROW && i_red_issue_row_bag);

  cp_upd_row_not_written :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_dropped);

  // Barriers
  cp_upd_wait_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |wait_drain);

  cp_upd_wait_other_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |wait_other);

  cp_upd_wait_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |wait_record);

  // Walks and marks
  cp_upd_walk_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done && i_walk_state == UPD_START_WAIT);

  cp_upd_walk_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_done && i_walk_state == UPD_END_WAIT);

  cp_upd_table_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_table_bad);

  // Rejections and early ends
  cp_upd_rows_bad :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rows_fail && !rows_fail_r && i_rows_fail_reason == ERR_ROWS_BAD);

  cp_upd_early_end_row_bag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_row_bag_poisoned);

  // Update buffer ECC
  cp_upd_buf_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_ecc.single != '0);

  cp_upd_buf_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_ecc.double != '0);

endmodule

bind nh_top nh_tb_update_cover u_tb_update_cover (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_entry_opens      (u_upd.entry_opens),
    .i_entry_count      (u_upd.i_final.count),
    .i_entry_poison     (u_upd.i_final.poison),
    .i_red_issue_valid  (u_red.issue_valid),
    .i_red_issue_kind   (u_red.issue_op.kind),
    .i_red_issue_row_bag(u_red.issue_op.row_bag),
    .i_row_dropped      (u_out.head_take && u_out.head.drop),
    .i_hold_state       (u_qmgr.hold_state),
    .i_hold_is_update   (u_qmgr.hold_is_update),
    .i_update_running   (u_qmgr.update_r),
    .i_jobs             (u_qmgr.jobs_r),
    .i_walk_state       (u_qmgr.u_upd.state_r),
    .i_walk_done        (u_qmgr.u_upd.upd_inv_done),
    .i_table_bad        (u_qmgr.o_table_bad_valid),
    .i_rows_fail        (u_csr.u_rows.o_fail),
    .i_rows_fail_reason (u_csr.u_rows.o_fail_reason),
    .i_row_bag_poisoned (u_csr.u_window.pick_poison && u_csr.u_window.pick_bag.row_bag),
    .i_buf_ecc          (ecc_count[RAM_UPD])
);
`endif
