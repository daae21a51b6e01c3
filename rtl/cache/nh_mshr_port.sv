// One read port of nh_mshr: the AR register, the R skid, and the queue of
// answers waiting for replay. Whether a beat answers a read is decided by
// nh_mshr in the cycle R hands it over, and the skid carries that decision
// with the beat. The head answer sends its fill write once, replays one
// waiter a cycle to the ROB, and ends in a cycle with no merge for its MSHR.
// A failed answer only replays its waiters here, because nh_mshr sends its
// tag update and hint record on its own, so R keeps its rate whatever the
// answers are.
module nh_mshr_port
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AR
    output logic                 o_arvalid,
    input  logic                 i_arready,
    output logic [READ_ID_W-1:0] o_arid,
    output logic [   ADDR_W-1:0] o_araddr,
    input  logic                 i_pick_found,
    input  logic [   MSHR_W-1:0] i_pick_mshr,
    input  logic [READ_ID_W-1:0] i_pick_id,
    input  logic [   ADDR_W-1:0] i_pick_addr,
    output logic                 o_ar_load,
    output logic                 o_ar_free,
    input  logic                 i_direct_valid,
    input  logic [   MSHR_W-1:0] i_direct_mshr,
    input  logic [READ_ID_W-1:0] i_direct_id,
    input  logic [   ADDR_W-1:0] i_direct_addr,
    output logic                 o_ar_accept,
    output logic [   MSHR_W-1:0] o_ar_mshr,
    output logic                 o_ar_blocked,

    // R, with the MSHR its ID names and whether the beat answers that read
    input  logic                      i_rvalid,
    output logic                      o_rready,
    input  logic    [     MSHR_W-1:0] i_rmshr,
    input  logic    [READ_DATA_W-1:0] i_rdata,
    input  logic    [            1:0] i_rresp,
    input  logic                      i_rlast,
    input  logic                      i_rmatch,
    output rd_err_e                   o_rerr,

    // Timeout record, late response
    input  logic              i_timeout_found,
    input  logic [MSHR_W-1:0] i_timeout_mshr,
    output logic              o_timeout_push,
    output logic              o_late_want,
    input  logic              i_late_grant,

    // Head answer and its MSHR
    output logic                         o_head_valid,
    output logic    [        MSHR_W-1:0] o_head_mshr,
    output rd_err_e                      o_head_err,
    input  logic    [WAITER_COUNT_W-1:0] i_head_count,
    input  logic    [    ROB_SLOT_W-1:0] i_head_slot,
    input  logic                         i_head_bypass,
    input  logic    [         SET_W-1:0] i_head_set,
    input  logic    [         WAY_W-1:0] i_head_way,
    input  logic                         i_head_landed,
    input  logic                         i_head_merged,
    output logic                         o_head_pop,
    output logic                         o_head_done,
    output logic                         o_head_to_land,

    // Fill write to the cache
    output logic        o_fill_wr_valid,
    input  logic        i_fill_wr_ready,
    output fill_write_t o_fill_wr,

    // Replay into the ROB
    output logic       o_fill_valid,
    input  logic       i_fill_ready,
    output rob_write_t o_fill
);

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    rd_err_e err;
    logic [SECTOR_W-1:0] data;
  } record_t;

  // ---------------------------------------------------------------------------
  // AR: one read presented at a time, held until accepted. A direct read (a
  // refetch in its allocation cycle) goes ahead of the pick.

  logic                 ar_valid_r;
  logic [READ_ID_W-1:0] ar_id_r;
  logic [   ADDR_W-1:0] ar_addr_r;
  logic [   MSHR_W-1:0] ar_mshr_r;

  assign o_ar_accept = ar_valid_r && i_arready;
  assign o_ar_free   = !ar_valid_r || i_arready;
  assign o_ar_load   = i_pick_found && o_ar_free && !i_direct_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (o_ar_load || i_direct_valid) begin
      ar_valid_r <= 1'b1;
    end else if (o_ar_accept) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_direct_valid) begin
      ar_mshr_r <= i_direct_mshr;
      ar_id_r   <= i_direct_id;
      ar_addr_r <= i_direct_addr;
    end else if (o_ar_load) begin
      ar_mshr_r <= i_pick_mshr;
      ar_id_r   <= i_pick_id;
      ar_addr_r <= i_pick_addr;
    end
  end

  assign o_arvalid = ar_valid_r;
  assign o_arid    = ar_id_r;
  assign o_araddr  = ar_addr_r;
  assign o_ar_mshr = ar_mshr_r;

  // Blocked mark: AR held unaccepted for AR_BLOCK_CYCLES in a row
  logic [AR_WAIT_W-1:0] ar_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= '0;
    end else if (!ar_valid_r || i_arready) begin
      ar_wait_r <= '0;
    end else if (int'(ar_wait_r) < AR_BLOCK_CYCLES) begin
      ar_wait_r <= ar_wait_r + 1'b1;
    end
  end

  assign o_ar_blocked = int'(ar_wait_r) == AR_BLOCK_CYCLES;

  // ---------------------------------------------------------------------------
  // R into a skid register

  localparam int LATE_COUNT_W = 8;

  logic                      rx_valid;
  logic                      rx_answer;
  logic    [     MSHR_W-1:0] rx_mshr;
  logic    [READ_DATA_W-1:0] rx_data;
  logic    [            1:0] rx_resp;
  rd_err_e                   rx_err;
  logic                      rx_accept;
  logic                      rx_late;
  logic                      rx_pop;
  logic                      unused_rlast;
  logic                      skid_ready;

  assign unused_rlast = i_rlast;

  // The skid buffer is empty, and so ready, in reset; the port must not be
  assign o_rready = skid_ready && i_rst_n;

  nh_skid #(
      .WIDTH(1 + MSHR_W + READ_DATA_W + 2)
  ) u_r_skid (
      .i_clk,
      .i_rst_n,
      .i_valid(i_rvalid),
      .o_ready(skid_ready),
      .i_data ({i_rmatch, i_rmshr, i_rdata, i_rresp}),
      .o_valid(rx_valid),
      .i_ready(rx_pop),
      .o_data ({rx_answer, rx_mshr, rx_data, rx_resp})
  );

  function automatic rd_err_e resp_err(input logic [1:0] resp);
    unique case (resp)
      AXI_RESP_SLVERR: return RD_SLVERR;
      AXI_RESP_DECERR: return RD_DECERR;
      default: return RD_OK;
    endcase
  endfunction

  assign o_rerr = resp_err(i_rresp);
  assign rx_err = resp_err(rx_resp);

  // Late beats are dropped at once and only counted here until the error port
  // takes their events, so a busy error port does not hold R.
  logic [LATE_COUNT_W-1:0] late_count_r;
  logic                    late_room;

  assign late_room = late_count_r != '1;
  assign rx_late = rx_valid && !rx_answer && late_room;
  assign o_late_want = late_count_r != '0 || rx_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else if (rx_late && !i_late_grant) begin
      late_count_r <= late_count_r + 1'b1;
    end else if (!rx_late && i_late_grant) begin
      late_count_r <= late_count_r - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Answers queue. Beats go first, and a timeout record takes a cycle with no
  // beat to push, because a beat held back here can expire in turn.

  logic       rec_push;
  record_t    rec_push_data;
  logic       rec_push_ready;
  record_t    rec_head;
  logic [1:0] unused_count;

  assign rx_accept = rx_valid && rx_answer && rec_push_ready;
  assign rx_pop = rx_accept || rx_late;
  assign o_timeout_push = i_timeout_found && rec_push_ready && !(rx_valid && rx_answer);

  assign rec_push = o_timeout_push || rx_accept;
  assign rec_push_data.mshr = o_timeout_push ? i_timeout_mshr : rx_mshr;
  assign rec_push_data.err = o_timeout_push ? RD_TIMEOUT : rx_err;
  assign rec_push_data.data = o_timeout_push ? '0 : rx_data;

  nh_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(2)
  ) u_records (
      .i_clk,
      .i_rst_n,
      .i_push_valid(rec_push),
      .o_push_ready(rec_push_ready),
      .i_push_data (rec_push_data),
      .o_pop_valid (o_head_valid),
      .i_pop_ready (o_head_done),
      .o_pop_data  (rec_head),
      .o_count     (unused_count),
      .o_empty     (),
      .o_full      ()
  );

  // ---------------------------------------------------------------------------
  // Head answer

  logic head_ok;
  logic fill_sent_r;
  logic fill_wr_done;

  assign o_head_mshr = rec_head.mshr;
  assign o_head_err = rec_head.err;
  assign head_ok = rec_head.err == RD_OK;

  // Fill write, once
  assign o_fill_wr_valid = o_head_valid && head_ok && !i_head_bypass && !fill_sent_r;
  assign o_fill_wr.mshr = rec_head.mshr;
  assign o_fill_wr.set = i_head_set;
  assign o_fill_wr.way = i_head_way;
  assign o_fill_wr.data = rec_head.data;
  assign fill_wr_done = fill_sent_r || (o_fill_wr_valid && i_fill_wr_ready);

  // One waiter a cycle
  assign o_fill_valid = o_head_valid && i_head_count != '0;
  assign o_fill.slot = i_head_slot;
  assign o_fill.data = rec_head.data;
  assign o_fill.err = rec_head.err;
  assign o_head_pop = o_fill_valid && i_fill_ready;

  // Done once the list is empty with no merge arriving in this cycle
  assign o_head_done = o_head_valid && !i_head_merged
      && (i_head_count == (o_head_pop ? WAITER_COUNT_W'(1) : '0))
      && (!head_ok || i_head_bypass || fill_wr_done);
  assign o_head_to_land = head_ok && !i_head_bypass && !i_head_landed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_sent_r <= 1'b0;
    end else if (o_head_done) begin
      fill_sent_r <= 1'b0;
    end else begin
      fill_sent_r <= fill_wr_done;
    end
  end

`ifndef SYNTHESIS
  a_direct_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_direct_valid |-> o_ar_free)
  else $error("nh_mshr_port: direct read while AR was held");

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_arid
  ) && $stable(
      o_araddr
  ))
  else $error("nh_mshr_port: AR changed before it was accepted");

  a_blocked_presents :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_blocked |-> o_arvalid)
  else $error("nh_mshr_port: port marked blocked with nothing on AR");

  a_blocked_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ar_accept |=> !o_ar_blocked)
  else $error("nh_mshr_port: blocked mark kept after an AR handshake");

  a_r_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rlast)
  else $error("nh_mshr_port: read response of more than one beat");

  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ))
  else $error("nh_mshr_port: ROB replay changed before it was taken");

  a_fill_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fill_wr_valid && !i_fill_wr_ready |=> o_fill_wr_valid && $stable(
      o_fill_wr
  ))
  else $error("nh_mshr_port: fill write changed before it was taken");

  a_answer_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_timeout_push |-> !(rx_valid && rx_answer))
  else $error("nh_mshr_port: timeout record pushed ahead of an answer");

  a_late_grant_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_late_grant |-> o_late_want)
  else $error("nh_mshr_port: late event granted with none counted");
`endif

endmodule
