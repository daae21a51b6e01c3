// Prefetch hint side of nh_mshr: the count of free MSHRs for the hint
// reserve, the end notices of hint MSHRs, and the error port, where the
// records of failed hint reads go out beside late responses. The MSHR state
// stays in nh_mshr, which says which MSHRs are free and which hint MSHRs
// leave in this cycle.
module nh_mshr_hint
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    // The names hide the package's on purpose, as in nh_mshr
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_MSHRS = nh_pkg::NUM_MSHRS,
    parameter int MSHR_W = $clog2(NUM_MSHRS),
    /* verilator lint_on VARHIDDEN */
    parameter int FREE_LANES = NUM_READ_PORTS + CACHE_BANKS * HALVES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free MSHRs for the hint reserve
    input  logic [NUM_MSHRS-1:0] i_free,
    output logic [   MSHR_W:0] o_free_count,

    // Hint MSHRs freed in this cycle, and their end notices
    input  logic [FREE_LANES-1:0] i_hint_free,
    output logic [  PF_END_W-1:0] o_hint_end,

    // Late responses and hint read records of the read ports
    input  logic    [NUM_READ_PORTS-1:0]              i_late,
    output logic    [NUM_READ_PORTS-1:0]              o_late_grant,
    input  logic    [NUM_READ_PORTS-1:0]              i_rec_want,
    output logic    [NUM_READ_PORTS-1:0]              o_rec_grant,
    input  rd_err_e [NUM_READ_PORTS-1:0]              i_rec_err,
    input  logic    [NUM_READ_PORTS-1:0][INDEX_W-1:0] i_rec_index,
    input  pf_ctx_t                                   i_pf_ctx,

    // Error port
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int LANE_COUNT_W = $clog2(FREE_LANES + 1);

  // ---------------------------------------------------------------------------
  // Free MSHRs, registered

  logic [MSHR_W:0] free_count;
  logic [MSHR_W:0] free_count_r;

  nh_popcount #(
      .N(NUM_MSHRS)
  ) u_free_count (
      .i_vec  (i_free),
      .o_count(free_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= '0;
    end else begin
      free_count_r <= free_count;
    end
  end

  assign o_free_count = free_count_r;

  // ---------------------------------------------------------------------------
  // End notices. Up to eight hint MSHRs can free in a cycle and the notice
  // carries three, so the rest wait in a count. The notice is registered, a
  // cycle after the free.

  logic [LANE_COUNT_W-1:0] hint_free_count;
  logic [        MSHR_W:0] end_total;
  logic [        MSHR_W:0] end_backlog_r;
  logic [    PF_END_W-1:0] end_send;
  logic [    PF_END_W-1:0] hint_end_r;

  nh_popcount #(
      .N(FREE_LANES)
  ) u_hint_free (
      .i_vec  (i_hint_free),
      .o_count(hint_free_count)
  );

  assign end_total = end_backlog_r + (MSHR_W + 1)'(hint_free_count);
  assign end_send = (int'(end_total) > PF_HINT_ENDS) ? PF_END_W'(PF_HINT_ENDS) : PF_END_W'(end_total);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_backlog_r <= '0;
      hint_end_r <= '0;
    end else begin
      end_backlog_r <= end_total - (MSHR_W + 1)'(end_send);
      hint_end_r <= end_send;
    end
  end

  assign o_hint_end = hint_end_r;

  // ---------------------------------------------------------------------------
  // Error port: late responses (counted only) and hint read records, each
  // kind with its ports in turn. Late events all look the same, but records
  // differ, so a record offered and not taken is held until it is taken.

  logic       late_turn_r;
  logic       late_pick;
  logic       rec_turn_r;
  logic       rec_pick;
  logic       rec_hold_r;
  logic       rec_hold_port_r;
  logic       rec_port;
  logic       show_rec;
  err_event_t rec_event;
  logic       unused_pf_ctx;

  assign unused_pf_ctx = ^{i_pf_ctx.tdesc, i_pf_ctx.cache_ways};

  assign late_pick = i_late[1] && (!i_late[0] || late_turn_r);
  assign rec_pick = i_rec_want[1] && (!i_rec_want[0] || rec_turn_r);
  assign rec_port = rec_hold_r ? rec_hold_port_r : rec_pick;
  assign show_rec = rec_hold_r || (!(|i_late) && |i_rec_want);
  assign o_err_valid = |i_late || |i_rec_want;

  always_comb begin
    rec_event = '0;
    unique case (i_rec_err[rec_port])
      RD_SLVERR: rec_event.reason = ERR_ROW_SLVERR;
      RD_DECERR: rec_event.reason = ERR_ROW_DECERR;
      default:   rec_event.reason = ERR_ROW_TIMEOUT;
    endcase
    rec_event.queue = i_pf_ctx.queue;
    rec_event.job_tag = i_pf_ctx.tag;
    rec_event.table_id = i_pf_ctx.table_id;
    rec_event.index = i_rec_index[rec_port];
  end

  always_comb begin
    o_late_grant = '0;
    o_rec_grant  = '0;
    if (show_rec) begin
      o_err_event = rec_event;
      o_rec_grant[rec_port] = i_err_ready;
    end else begin
      o_err_event = '0;
      o_err_event.reason = ERR_LATE_RESPONSE;
      if (|i_late && i_err_ready) begin
        o_late_grant[late_pick] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_turn_r <= 1'b0;
      rec_turn_r <= 1'b0;
      rec_hold_r <= 1'b0;
      rec_hold_port_r <= 1'b0;
    end else begin
      if (!show_rec && |i_late && i_err_ready) begin
        late_turn_r <= !late_pick;
      end
      if (show_rec && i_err_ready && &i_rec_want) begin
        rec_turn_r <= !rec_port;
      end
      rec_hold_r <= show_rec && !i_err_ready;
      rec_hold_port_r <= rec_port;
    end
  end

`ifndef SYNTHESIS
  a_late_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && !i_err_ready |=> o_err_valid)
  else $error("nh_mshr: late-response event withdrawn");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && !i_err_ready |=> $stable(
      o_err_event
  ))
  else $error("nh_mshr: error event changed while waiting");

  a_hint_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(end_total) <= NUM_MSHRS)
  else $error("nh_mshr: hint end backlog overflow");
`endif

endmodule
