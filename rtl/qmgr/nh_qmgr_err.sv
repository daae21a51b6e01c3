// Error events of the queue manager into one register: dispatch rejections
// first, then failed completion records, then late responses of the control
// master, which are only counted here and leave as bare LATE_RESPONSE events.
module nh_qmgr_err
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Dispatch rejections
    input  logic       i_reject_valid,
    output logic       o_reject_ready,
    input  err_event_t i_reject_event,

    // Failed completion records
    input  logic       i_cpl_valid,
    output logic       o_cpl_ready,
    input  err_event_t i_cpl_event,

    // Late responses of the read and write sides, and their back-pressure
    input  logic i_late_rd,
    input  logic i_late_wr,
    output logic o_late_rd_hold,
    output logic o_late_wr_hold,

    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int LATE_COUNT_W = 4;
  localparam int LATE_HOLD = 8;

  logic       [LATE_COUNT_W-1:0] late_rd_r;
  logic       [LATE_COUNT_W-1:0] late_wr_r;
  logic                          late_rd_hold_r;
  logic                          late_wr_hold_r;
  logic                          err_load;
  logic                          pick_reject;
  logic                          pick_cpl;
  logic                          pick_late_rd;
  logic                          pick_late_wr;
  logic                          err_valid_r;
  err_event_t                    err_event_r;

  assign err_load = !err_valid_r || i_err_ready;
  assign pick_reject = i_reject_valid;
  assign pick_cpl = !pick_reject && i_cpl_valid;
  assign pick_late_rd = !pick_reject && !i_cpl_valid && late_rd_r != '0;
  assign pick_late_wr = !pick_reject && !i_cpl_valid && late_rd_r == '0 && late_wr_r != '0;
  assign o_reject_ready = err_load;
  assign o_cpl_ready = err_load && pick_cpl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_rd_r      <= '0;
      late_wr_r      <= '0;
      late_rd_hold_r <= 1'b0;
      late_wr_hold_r <= 1'b0;
      err_valid_r    <= 1'b0;
    end else begin
      late_rd_r <= late_rd_r + LATE_COUNT_W'(i_late_rd) - LATE_COUNT_W'(err_load && pick_late_rd);
      late_wr_r <= late_wr_r + LATE_COUNT_W'(i_late_wr) - LATE_COUNT_W'(err_load && pick_late_wr);
      late_rd_hold_r <= late_rd_r >= LATE_COUNT_W'(LATE_HOLD);
      late_wr_hold_r <= late_wr_r >= LATE_COUNT_W'(LATE_HOLD);

      if (err_load) begin
        err_valid_r <= pick_reject || pick_cpl || pick_late_rd || pick_late_wr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_load) begin
      if (pick_reject) begin
        err_event_r <= i_reject_event;
      end else if (pick_cpl) begin
        err_event_r <= i_cpl_event;
      end else begin
        err_event_r        <= '0;
        err_event_r.reason <= ERR_LATE_RESPONSE;
      end
    end
  end

  assign o_late_rd_hold = late_rd_hold_r;
  assign o_late_wr_hold = late_wr_hold_r;
  assign o_err_valid = err_valid_r;
  assign o_err_event = err_event_r;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_qmgr_err: error event changed before it was accepted");

  a_late_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) late_rd_r != '1 && late_wr_r != '1)
  else $error("nh_qmgr_err: late response count about to wrap");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen |=> !o_err_valid)
  else $error("nh_qmgr_err: error event valid in reset");
`endif

endmodule
