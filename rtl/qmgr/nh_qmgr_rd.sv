// Read side of the control master. Descriptor fetches, nh_csr's reads and the
// list reads of nh_pf share the AR channel by round-robin and sixteen
// transaction slots taken in rotation, and R beats are routed back by slot and
// generation. A read that outlives the watchdog is retired and ends with a
// timeout, as a RD_TIMEOUT beat to its reader or a failed fetch. Retirement
// waits for a cycle without an R beat in hand, so a slot is never ended twice.
module nh_qmgr_rd
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
#(
    // Proofs run with fewer slots. The names hide the packages' on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int RD_SLOTS   = nh_qmgr_pkg::RD_SLOTS,
    parameter int CTRL_TXN_W = nh_pkg::CTRL_TXN_W,
    /* verilator lint_on VARHIDDEN */
    // The read-side proof harness instances this unit without the list port,
    // so the port is off unless asked for
    parameter bit LIST_READS = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // AR and R channels
    output logic                   o_m_ctrl_arvalid,
    input  logic                   i_m_ctrl_arready,
    output logic [  CTRL_ID_W-1:0] o_m_ctrl_arid,
    output logic [     ADDR_W-1:0] o_m_ctrl_araddr,
    output logic [            7:0] o_m_ctrl_arlen,
    output logic [            2:0] o_m_ctrl_arsize,
    output logic [            1:0] o_m_ctrl_arburst,
    input  logic                   i_m_ctrl_rvalid,
    output logic                   o_m_ctrl_rready,
    input  logic [  CTRL_ID_W-1:0] i_m_ctrl_rid,
    input  logic [CTRL_DATA_W-1:0] i_m_ctrl_rdata,
    input  logic [            1:0] i_m_ctrl_rresp,
    input  logic                   i_m_ctrl_rlast,

    input logic [WDOG_W-1:0] i_wdog_ctrl,

    // Reads of nh_csr
    input  logic         i_ctrl_rd_req_valid,
    output logic         o_ctrl_rd_req_ready,
    input  ctrl_rd_req_t i_ctrl_rd_req,
    output logic         o_ctrl_rd_rsp_valid,
    output ctrl_rd_rsp_t o_ctrl_rd_rsp,

    // List reads of nh_pf, whose beats are never held
    input  logic         i_list_req_valid,
    output logic         o_list_req_ready,
    input  ctrl_rd_req_t i_list_req,
    output logic         o_list_rsp_valid,
    output ctrl_rd_rsp_t o_list_rsp,

    // Descriptor fetches
    input  logic               i_fetch_valid,
    output logic               o_fetch_ready,
    input  logic [QUEUE_W-1:0] i_fetch_queue,
    input  logic [ ADDR_W-1:0] i_fetch_addr,

    // Fetched beats; the last one, or a retirement, ends the fetch
    output logic                          o_fetch_beat_valid,
    output logic                          o_fetch_beat_second,
    output logic        [CTRL_DATA_W-1:0] o_fetch_beat_data,
    output logic                          o_fetch_end,
    output err_reason_e                   o_fetch_reason,
    output logic        [    QUEUE_W-1:0] o_fetch_queue,

    // Dropped responses
    output logic o_late,
    input  logic i_late_hold
);

  localparam int SLOT_W = $clog2(RD_SLOTS);
  localparam int NUM_READERS = 3;
  localparam int READER_FETCH = 0;
  localparam int READER_CSR = 1;
  localparam int READER_LIST = 2;
  localparam int READER_W = 2;

  // Slot owners
  logic         [   RD_SLOTS-1:0]                 owner_fetch_r;
  logic         [   RD_SLOTS-1:0]                 owner_list;
  logic         [   RD_SLOTS-1:0][CTRL_TAG_W-1:0] owner_tag_r;
  logic         [   RD_SLOTS-1:0]                 second_beat_r;
  logic         [   RD_SLOTS-1:0]                 fetch_error_r;
  logic         [   RD_SLOTS-1:0]                 slot_busy;
  logic         [   RD_SLOTS-1:0][CTRL_GEN_W-1:0] slot_gen;
  logic                                           retire_enable;
  logic                                           retire_valid;
  logic         [     SLOT_W-1:0]                 retire_slot;
  logic         [   RD_SLOTS-1:0]                 notice_r;
  logic                                           notice_found;
  logic         [     SLOT_W-1:0]                 notice_slot;
  logic         [   RD_SLOTS-1:0]                 notice_onehot;
  logic                                           notice_go;

  // Address channel: the presented AR and one read queued behind it
  ar_beat_t                                       ar_in;
  ar_beat_t                                       ar_out_r;
  ar_beat_t                                       ar_wait_r;
  logic                                           ar_out_valid_r;
  logic                                           ar_wait_valid_r;
  logic                                           ar_take;
  logic                                           ar_wait_drop;
  logic         [   RD_SLOTS-1:0]                 ar_out_hold;
  logic                                           ar_room;
  logic                                           active_r;
  logic                                           ar_load;
  logic                                           pick_fetch;
  logic                                           pick_list;
  logic                                           list_valid;
  logic         [NUM_READERS-1:0]                 reader_req;
  logic         [NUM_READERS-1:0]                 reader_pick;
  logic         [   READER_W-1:0]                 last_reader_r;
  logic         [   READER_W-1:0]                 pick_reader;
  logic         [     SLOT_W-1:0]                 alloc_ptr_r;
  logic         [   RD_SLOTS-1:0]                 slot_free;
  logic         [   RD_SLOTS-1:0]                 free_rotated;
  logic                                           free_found;
  logic         [     SLOT_W-1:0]                 free_offset;
  logic         [   RD_SLOTS-1:0]                 free_offset_onehot;
  logic         [     SLOT_W-1:0]                 alloc_slot;

  // Response stage
  logic                                           rready_r;
  logic                                           r_valid_r;
  logic         [  CTRL_ID_W-1:0]                 r_id_r;
  logic         [CTRL_DATA_W-1:0]                 r_data_r;
  logic         [            1:0]                 r_resp_r;
  logic                                           r_last_r;
  logic         [     SLOT_W-1:0]                 r_slot;
  logic         [ CTRL_GEN_W-1:0]                 r_gen;
  logic                                           r_match;
  logic                                           r_done;
  logic                                           r_take;
  logic                                           r_gap;
  logic                                           rsp_valid_r;
  logic                                           list_rsp_valid_r;
  ctrl_rd_rsp_t                                   rsp_r;

  // Free slot search from the rotation pointer. A slot whose timeout is still
  // owed, or whose retired read is still on AR, is not free.
  always_comb begin
    ar_out_hold = '0;
    ar_out_hold[ar_out_r.id[SLOT_W-1:0]] = ar_out_valid_r;
  end

  assign slot_free = ~slot_busy & ~notice_r & ~ar_out_hold;
  assign free_rotated = slot_free >> alloc_ptr_r | slot_free << (RD_SLOTS - int'(alloc_ptr_r));

  nh_find_first #(
      .N(RD_SLOTS)
  ) u_free (
      .i_vec   (free_rotated),
      .o_found (free_found),
      .o_idx   (free_offset),
      .o_onehot(free_offset_onehot)
  );

  assign alloc_slot = alloc_ptr_r + free_offset;

  // AR arbitration is round-robin over the three readers: the first waiting
  // one after the last served, in the order fetch, nh_csr, list. The queued
  // entry keeps arready away from the request handshakes.
  assign list_valid = LIST_READS && i_list_req_valid;
  assign reader_req[READER_FETCH] = i_fetch_valid;
  assign reader_req[READER_CSR] = i_ctrl_rd_req_valid;
  assign reader_req[READER_LIST] = list_valid;

  always_comb begin
    reader_pick = '0;
    pick_reader = READER_W'(READER_LIST);
    unique case (last_reader_r)
      READER_W'(READER_FETCH): begin
        if (reader_req[READER_CSR]) begin
          pick_reader = READER_W'(READER_CSR);
        end else if (reader_req[READER_LIST]) begin
          pick_reader = READER_W'(READER_LIST);
        end else begin
          pick_reader = READER_W'(READER_FETCH);
        end
      end
      READER_W'(READER_CSR): begin
        if (reader_req[READER_LIST]) begin
          pick_reader = READER_W'(READER_LIST);
        end else if (reader_req[READER_FETCH]) begin
          pick_reader = READER_W'(READER_FETCH);
        end else begin
          pick_reader = READER_W'(READER_CSR);
        end
      end
      default: begin
        if (reader_req[READER_FETCH]) begin
          pick_reader = READER_W'(READER_FETCH);
        end else if (reader_req[READER_CSR]) begin
          pick_reader = READER_W'(READER_CSR);
        end else begin
          pick_reader = READER_W'(READER_LIST);
        end
      end
    endcase
    reader_pick[pick_reader] = reader_req[pick_reader];
  end

  assign pick_fetch = reader_pick[READER_FETCH];
  assign pick_list = reader_pick[READER_LIST];
  assign ar_load = active_r && ar_room && free_found && reader_req != '0;
  assign o_fetch_ready = ar_load && pick_fetch;
  assign o_ctrl_rd_req_ready = ar_load && reader_pick[READER_CSR];
  assign o_list_req_ready = ar_load && pick_list;

  always_comb begin
    ar_in.id = {slot_gen[alloc_slot], alloc_slot};
    if (pick_fetch) begin
      ar_in.addr = i_fetch_addr;
      ar_in.len  = 8'd1;
    end else if (pick_list) begin
      ar_in.addr = i_list_req.addr;
      ar_in.len  = i_list_req.len;
    end else begin
      ar_in.addr = i_ctrl_rd_req.addr;
      ar_in.len  = i_ctrl_rd_req.len;
    end
  end

  // Requests are refused in reset, when the skid buffer would show room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_reader_r <= READER_W'(READER_LIST);
      alloc_ptr_r   <= '0;
    end else if (ar_load) begin
      alloc_ptr_r   <= alloc_slot + 1'b1;
      last_reader_r <= pick_reader;
    end
  end

  // AR stage. The queued read is dropped in the cycle its slot retires, also
  // when AR takes the presented one then, so it is never presented late. No
  // answer can name it, so its slot keeps its generation.
  assign ar_room = !ar_wait_valid_r;
  assign ar_take = ar_out_valid_r && i_m_ctrl_arready;
  assign ar_wait_drop = ar_wait_valid_r && retire_valid && retire_slot == ar_wait_r.id[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_out_valid_r  <= 1'b0;
      ar_wait_valid_r <= 1'b0;
    end else begin
      if (!ar_out_valid_r || ar_take) begin
        ar_out_valid_r <= ar_wait_valid_r ? !ar_wait_drop : ar_load;
      end
      if (ar_wait_drop || (!ar_out_valid_r || ar_take)) begin
        ar_wait_valid_r <= 1'b0;
      end else if (ar_load) begin
        ar_wait_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ar_out_valid_r || ar_take) begin
      ar_out_r <= ar_wait_valid_r ? ar_wait_r : ar_in;
    end
    if (ar_load && ar_out_valid_r && !ar_take) begin
      ar_wait_r <= ar_in;
    end
  end

  // Owner of each slot, and the progress of a fetch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_fetch_r <= '0;
      owner_tag_r   <= '0;
      second_beat_r <= '0;
      fetch_error_r <= '0;
    end else begin
      if (ar_load) begin
        owner_fetch_r[alloc_slot] <= pick_fetch;
        if (pick_fetch) begin
          owner_tag_r[alloc_slot] <= CTRL_TAG_W'(i_fetch_queue);
        end else if (pick_list) begin
          owner_tag_r[alloc_slot] <= i_list_req.tag;
        end else begin
          owner_tag_r[alloc_slot] <= i_ctrl_rd_req.tag;
        end
        second_beat_r[alloc_slot] <= 1'b0;
        fetch_error_r[alloc_slot] <= 1'b0;
      end
      if (r_valid_r && r_match && !r_last_r) begin
        second_beat_r[r_slot] <= 1'b1;
        fetch_error_r[r_slot] <= fetch_error_r[r_slot] || r_resp_r[1];
      end
    end
  end

  // Without the list port no slot is a list read's, also in a proof that
  // starts from any state
  if (LIST_READS) begin : g_list_owner
    logic [RD_SLOTS-1:0] owner_list_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owner_list_r <= '0;
      end else if (ar_load) begin
        owner_list_r[alloc_slot] <= pick_list;
      end
    end

    assign owner_list = owner_list_r;
  end else begin : g_no_list_owner
    assign owner_list = '0;
  end

  assign o_m_ctrl_arvalid = ar_out_valid_r;
  assign o_m_ctrl_arid = ar_out_r.id;
  assign o_m_ctrl_araddr = ar_out_r.addr;
  assign o_m_ctrl_arlen = ar_out_r.len;
  assign o_m_ctrl_arsize = CTRL_SIZE;
  assign o_m_ctrl_arburst = BURST_INCR;

  // Slots, generations and ages
  nh_qmgr_wdog #(
      .N(RD_SLOTS)
  ) u_wdog (
      .i_clk,
      .i_rst_n,
      .i_limit          (i_wdog_ctrl),
      .i_alloc_valid    (ar_load),
      .i_alloc_idx      (alloc_slot),
      .i_done_valid     (r_done),
      .i_done_idx       (r_slot),
      .i_retire_enable  (retire_enable),
      .i_retire_keep_gen(ar_wait_drop),
      .o_expired        (),
      .o_retire_valid   (retire_valid),
      .o_retire_idx     (retire_slot),
      .o_busy           (slot_busy),
      .o_gen            (slot_gen)
  );

  // A retirement waits while the slot's last beat is in the R register, or a
  // beat of the slot's own generation is being taken, so a beat that comes in
  // the cycle of retirement wins and a slot never ends twice. A stale beat
  // with the slot's number does not hold it off.
  assign r_take = i_m_ctrl_rvalid && rready_r;
  assign retire_enable = !(r_done && r_slot == retire_slot)
      && !(r_take && i_m_ctrl_rid[SLOT_W-1:0] == retire_slot
      && i_m_ctrl_rid[CTRL_TXN_W+:CTRL_GEN_W] == slot_gen[retire_slot]);

  // Timeouts owed to their readers, sent in a cycle with no routed beat
  nh_find_first #(
      .N(RD_SLOTS)
  ) u_notice (
      .i_vec   (notice_r),
      .o_found (notice_found),
      .o_idx   (notice_slot),
      .o_onehot(notice_onehot)
  );

  assign notice_go = notice_found && !(r_valid_r && r_match);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_r <= '0;
    end else begin
      for (int slot = 0; slot < RD_SLOTS; slot++) begin
        if (retire_valid && int'(retire_slot) == slot) begin
          notice_r[slot] <= 1'b1;
        end else if (notice_go && notice_onehot[slot]) begin
          notice_r[slot] <= 1'b0;
        end
      end
    end
  end

  // R beats are taken into a register and routed the next cycle. Ready stays
  // high through retirements. Only while a timeout is owed and a beat is taken
  // in every cycle does it drop for one cycle, to free a cycle for the
  // timeout, so a beat waits at most one cycle for it.
  assign r_gap = notice_found && !notice_go && r_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r  <= 1'b0;
      r_valid_r <= 1'b0;
    end else begin
      rready_r  <= !r_gap && !i_late_hold;
      r_valid_r <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      r_id_r   <= i_m_ctrl_rid;
      r_data_r <= i_m_ctrl_rdata;
      r_resp_r <= i_m_ctrl_rresp;
      r_last_r <= i_m_ctrl_rlast;
    end
  end

  assign o_m_ctrl_rready = rready_r;

  assign r_slot = r_id_r[SLOT_W-1:0];
  assign r_gen = r_id_r[CTRL_TXN_W+:CTRL_GEN_W];
  assign r_match = slot_busy[r_slot] && (slot_gen[r_slot] == r_gen);
  assign r_done = r_valid_r && r_match && r_last_r;

  // Dropped bursts count once, on their last beat
  assign o_late = r_valid_r && !r_match && r_last_r;

  // Beats for nh_csr and nh_pf, or a timeout beat. Both readers share the
  // beat register, and each has its own valid.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      list_rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= (r_valid_r && r_match && !owner_fetch_r[r_slot] && !owner_list[r_slot])
          || (notice_go && !owner_fetch_r[notice_slot] && !owner_list[notice_slot]);
      list_rsp_valid_r <= (r_valid_r && r_match && owner_list[r_slot])
          || (notice_go && owner_list[notice_slot]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (notice_go) begin
      rsp_r.data <= '0;
      rsp_r.tag  <= owner_tag_r[notice_slot];
      rsp_r.last <= 1'b1;
      rsp_r.err  <= RD_TIMEOUT;
    end else begin
      rsp_r.data <= r_data_r;
      rsp_r.tag  <= owner_tag_r[r_slot];
      rsp_r.last <= r_last_r;
      rsp_r.err  <= rd_err_from_resp(r_resp_r);
    end
  end

  assign o_ctrl_rd_rsp_valid = rsp_valid_r;
  assign o_ctrl_rd_rsp = rsp_r;
  assign o_list_rsp_valid = list_rsp_valid_r;
  assign o_list_rsp = rsp_r;

  // Fetch beats and ends
  always_comb begin
    o_fetch_beat_valid = r_valid_r && r_match && owner_fetch_r[r_slot];
    o_fetch_beat_second = second_beat_r[r_slot];
    o_fetch_beat_data = r_data_r;
    o_fetch_end = o_fetch_beat_valid && r_last_r;
    o_fetch_queue = QUEUE_W'(owner_tag_r[r_slot]);

    // An error on either beat, or a burst cut short, fails the fetch
    o_fetch_reason = (fetch_error_r[r_slot] || r_resp_r[1] || !second_beat_r[r_slot])
        ? ERR_RING_READ : ERR_NONE;

    if (notice_go && owner_fetch_r[notice_slot]) begin
      o_fetch_end = 1'b1;
      o_fetch_reason = ERR_RING_TIMEOUT;
      o_fetch_queue = QUEUE_W'(owner_tag_r[notice_slot]);
    end
  end

  logic unused_rd;
  assign unused_rd = ^free_offset_onehot;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_m_ctrl_arvalid && !i_m_ctrl_arready |=> o_m_ctrl_arvalid && $stable(
      {o_m_ctrl_arid, o_m_ctrl_araddr, o_m_ctrl_arlen}
  ))
  else $error("nh_qmgr_rd: AR changed before it was accepted");

  a_csr_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_ctrl_rd_req_valid && !o_ctrl_rd_req_ready |=> i_ctrl_rd_req_valid && $stable(
      i_ctrl_rd_req
  ))
  else $error("nh_qmgr_rd: nh_csr request changed before it was accepted");

  a_fetch_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_fetch_valid && !o_fetch_ready |=> i_fetch_valid && $stable(
      {i_fetch_queue, i_fetch_addr}
  ))
  else $error("nh_qmgr_rd: fetch request changed before it was accepted");

  a_list_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      list_valid && !o_list_req_ready |=> i_list_req_valid && $stable(
      i_list_req
  ))
  else $error("nh_qmgr_rd: list request changed before it was accepted");

  a_list_req_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      list_valid |-> i_list_req.len < 8'd16 && i_list_req.addr[4:0] == '0
      && {1'b0, i_list_req.addr[11:5]} + {1'b0, i_list_req.len[6:0]} < 8'd128)
  else $error("nh_qmgr_rd: list read longer than 16 beats, unaligned or across 4 KiB");

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) $onehot0(
      reader_pick
  ) && (reader_pick != '0) == (reader_req != '0) && (reader_pick & ~reader_req) == '0)
  else $error("nh_qmgr_rd: read arbitration picked other than one waiting reader");

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      (owner_fetch_r & owner_list & slot_busy) == '0)
  else $error("nh_qmgr_rd: slot owned by a fetch and a list read at once");

  a_csr_req_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_ctrl_rd_req_valid |-> i_ctrl_rd_req.len < 8'd16 && i_ctrl_rd_req.addr[4:0] == '0)
  else $error("nh_qmgr_rd: nh_csr burst longer than 16 beats or unaligned");

  a_one_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) !(notice_go && r_valid_r && r_match))
  else $error("nh_qmgr_rd: a timeout and a beat sent in one cycle");

  a_notice_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) (notice_r & slot_busy) == '0)
  else $error("nh_qmgr_rd: timeout owed for a busy slot");

  a_ar_new_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_m_ctrl_arvalid && !$past(
      o_m_ctrl_arvalid && !i_m_ctrl_arready
  ) |-> slot_busy[o_m_ctrl_arid[SLOT_W-1:0]] &&
      slot_gen[o_m_ctrl_arid[SLOT_W-1:0]] == o_m_ctrl_arid[CTRL_TXN_W+:CTRL_GEN_W])
  else $error("nh_qmgr_rd: retired read presented on AR");

  a_gap_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !o_m_ctrl_rready && !i_late_hold |=> o_m_ctrl_rready)
  else $error("nh_qmgr_rd: R held off two cycles for a timeout");

  a_wait_needs_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) ar_wait_valid_r |-> ar_out_valid_r)
  else $error("nh_qmgr_rd: queued read with no AR presented");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_seen |=> !o_m_ctrl_arvalid && !o_m_ctrl_rready
      && !o_ctrl_rd_rsp_valid && !o_list_rsp_valid && !o_list_req_ready)
  else $error("nh_qmgr_rd: valid or ready high in reset");
`endif

endmodule
