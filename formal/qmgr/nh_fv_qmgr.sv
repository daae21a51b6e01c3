// Formal harness for the nh_qmgr control master (nh_qmgr_rd at SLOTS read
// slots with its list port on, and nh_qmgr_cpl): fresh IDs, reads of nh_csr
// and nh_pf and fetches ended once and routed to their own reader, and
// completion records and retirement in dispatch order.
module nh_fv_qmgr
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
#(
    parameter int SLOTS = 4,
    // 1 bounds the environment's answer times and checks the record bound
    parameter bit RESPONSE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Memory
    input logic       i_arready,
    input logic       i_r_offer,
    input logic [1:0] i_rresp,
    input logic [7:0] i_rdata_raw,
    input logic [3:0] i_wdog_raw,
    input logic       i_late_hold,

    // nh_csr reads, list reads of nh_pf and descriptor fetches
    input logic                  i_csr_offer,
    input logic [CTRL_TAG_W-1:0] i_csr_tag,
    input logic [           3:0] i_csr_len,
    input logic                  i_list_offer,
    input logic [CTRL_TAG_W-1:0] i_list_tag,
    input logic [           3:0] i_list_len,
    input logic                  i_fetch_offer,
    input logic [   QUEUE_W-1:0] i_fetch_queue,

    // Jobs, commands and the write channels of the completion records
    input logic                  i_push_offer,
    input logic [JOB_SLOT_W-1:0] i_push_slot,
    input logic [   QUEUE_W-1:0] i_push_queue,
    input logic                  i_push_reject,
    input logic                  i_done_offer,
    input logic [JOB_SLOT_W-1:0] i_done_slot,
    input logic                  i_cmd_offer,
    input logic [   QUEUE_W-1:0] i_cmd_queue,
    input logic                  i_awready,
    input logic                  i_wready,
    input logic                  i_b_offer,
    input logic [           1:0] i_bresp,
    input logic                  i_err_ready
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int MEM_DEPTH = 4;
  localparam int MEM_W = $clog2(MEM_DEPTH);
  localparam int NUM_TAGS = 1 << CTRL_TAG_W;

  typedef struct packed {
    logic [CTRL_ID_W-1:0] id;
    logic [7:0] len;
  } mem_read_t;

  logic                           arvalid;
  logic                           arready;
  logic         [  CTRL_ID_W-1:0] arid;
  logic         [     ADDR_W-1:0] araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic                           rvalid;
  logic                           rready;
  logic         [  CTRL_ID_W-1:0] rid;
  logic                           rlast;
  logic                           csr_valid_r;
  logic                           csr_ready;
  ctrl_rd_req_t                   csr_req_r;
  logic                           rsp_valid;
  ctrl_rd_rsp_t                   rsp;
  logic                           list_valid_r;
  logic                           list_ready;
  ctrl_rd_req_t                   list_req_r;
  logic                           list_rsp_valid;
  ctrl_rd_rsp_t                   list_rsp;
  logic                           fetch_valid_r;
  logic                           fetch_ready;
  logic         [    QUEUE_W-1:0] fetch_queue_r;
  logic         [     ADDR_W-1:0] fetch_addr_r;
  logic                           fetch_beat_valid;
  logic                           fetch_beat_second;
  logic         [CTRL_DATA_W-1:0] fetch_beat_data;
  logic                           fetch_end;
  err_reason_e                    fetch_reason;
  logic         [    QUEUE_W-1:0] fetch_end_queue;
  logic                           late;

  nh_qmgr_rd #(
      .RD_SLOTS  (SLOTS),
      .CTRL_TXN_W(SLOT_W),
      .LIST_READS(1'b1)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_m_ctrl_arvalid   (arvalid),
      .i_m_ctrl_arready   (arready),
      .o_m_ctrl_arid      (arid),
      .o_m_ctrl_araddr    (araddr),
      .o_m_ctrl_arlen     (arlen),
      .o_m_ctrl_arsize    (arsize),
      .o_m_ctrl_arburst   (arburst),
      .i_m_ctrl_rvalid    (rvalid),
      .o_m_ctrl_rready    (rready),
      .i_m_ctrl_rid       (rid),
      .i_m_ctrl_rdata     (CTRL_DATA_W'(i_rdata_raw)),
      .i_m_ctrl_rresp     (i_rresp),
      .i_m_ctrl_rlast     (rlast),
      .i_wdog_ctrl        (WDOG_W'(i_wdog_raw)),
      .i_ctrl_rd_req_valid(csr_valid_r),
      .o_ctrl_rd_req_ready(csr_ready),
      .i_ctrl_rd_req      (csr_req_r),
      .o_ctrl_rd_rsp_valid(rsp_valid),
      .o_ctrl_rd_rsp      (rsp),
      .i_fetch_valid      (fetch_valid_r),
      .o_fetch_ready      (fetch_ready),
      .i_fetch_queue      (fetch_queue_r),
      .i_fetch_addr       (fetch_addr_r),
      .o_fetch_beat_valid (fetch_beat_valid),
      .o_fetch_beat_second(fetch_beat_second),
      .o_fetch_beat_data  (fetch_beat_data),
      .o_fetch_end        (fetch_end),
      .o_fetch_reason     (fetch_reason),
      .o_fetch_queue      (fetch_end_queue),
      .o_late             (late),
      .i_late_hold        (i_late_hold),
      .i_list_req_valid   (list_valid_r),
      .o_list_req_ready   (list_ready),
      .i_list_req         (list_req_r),
      .o_list_rsp_valid   (list_rsp_valid),
      .o_list_rsp         (list_rsp)
  );

  logic unused_outputs;
  assign unused_outputs = ^{araddr, arsize, arburst, fetch_beat_second, fetch_beat_data, fetch_reason,
                            late};

  // ---------------------------------------------------------------------------
  // Requesters. nh_csr and nh_pf each hold a read until taken and reuse a tag
  // only after its last beat, and each queue has one descriptor fetch in
  // flight at most. The two readers draw their tags from the same values.

  logic [  NUM_TAGS-1:0] tag_open_r;
  logic [  NUM_TAGS-1:0] tag_close;
  logic [  NUM_TAGS-1:0] list_open_r;
  logic [  NUM_TAGS-1:0] list_close;
  logic                  list_take;
  logic [NUM_QUEUES-1:0] queue_open_r;
  logic [NUM_QUEUES-1:0] queue_close;
  logic                  csr_take;
  logic                  fetch_take;

  assign csr_take   = csr_valid_r && csr_ready;
  assign fetch_take = fetch_valid_r && fetch_ready;
  assign list_take  = list_valid_r && list_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csr_valid_r   <= 1'b0;
      list_valid_r  <= 1'b0;
      fetch_valid_r <= 1'b0;
    end else begin
      if (!csr_valid_r || csr_take) begin
        csr_valid_r <= i_csr_offer && !tag_open_r[i_csr_tag]
            && !(csr_take && csr_req_r.tag == i_csr_tag);
        csr_req_r.tag <= i_csr_tag;
        csr_req_r.len <= 8'(i_csr_len);
        csr_req_r.addr <= '0;
      end
      if (!list_valid_r || list_take) begin
        list_valid_r <= i_list_offer && !list_open_r[i_list_tag]
            && !(list_take && list_req_r.tag == i_list_tag);
        list_req_r.tag <= i_list_tag;
        list_req_r.len <= 8'(i_list_len);
        list_req_r.addr <= '0;
      end
      if (!fetch_valid_r || fetch_take) begin
        fetch_valid_r <= i_fetch_offer && !queue_open_r[i_fetch_queue]
            && !(fetch_take && fetch_queue_r == i_fetch_queue);
        fetch_queue_r <= i_fetch_queue;
        fetch_addr_r <= '0;
      end
    end
  end

  always_comb begin
    tag_close   = '0;
    list_close  = '0;
    queue_close = '0;
    if (rsp_valid && rsp.last) begin
      tag_close[rsp.tag] = 1'b1;
    end
    if (list_rsp_valid && list_rsp.last) begin
      list_close[list_rsp.tag] = 1'b1;
    end
    if (fetch_end) begin
      queue_close[fetch_end_queue] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_open_r   <= '0;
      list_open_r  <= '0;
      queue_open_r <= '0;
    end else begin
      // The request registers are not reset, so the shifts are guarded
      tag_open_r <= (tag_open_r & ~tag_close) | (csr_take ? NUM_TAGS'(1) << csr_req_r.tag : '0);
      list_open_r <= (list_open_r & ~list_close)
          | (list_take ? NUM_TAGS'(1) << list_req_r.tag : '0);
      queue_open_r <= (queue_open_r & ~queue_close)
          | (fetch_take ? NUM_QUEUES'(1) << fetch_queue_r : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: reads answered in the order taken, beats held until taken

  mem_read_t [MEM_DEPTH-1:0] mem_r;
  logic      [    MEM_W-1:0] mem_head_r;
  logic      [      MEM_W:0] mem_count_r;
  logic      [          7:0] beat_r;
  logic                      rvalid_r;
  logic                      ar_fire;
  logic                      r_fire;
  logic      [MEM_DEPTH-1:0] mem_live;
  logic                      ar_id_held;

  assign arready = i_arready && int'(mem_count_r) < MEM_DEPTH;
  assign ar_fire = arvalid && arready;
  assign rvalid  = mem_count_r != '0 && (rvalid_r || i_r_offer);
  assign rid     = mem_r[mem_head_r].id;
  assign rlast   = beat_r == mem_r[mem_head_r].len;
  assign r_fire  = rvalid && rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_head_r  <= '0;
      mem_count_r <= '0;
      beat_r      <= '0;
      rvalid_r    <= 1'b0;
    end else begin
      mem_head_r  <= mem_head_r + MEM_W'(r_fire && rlast);
      mem_count_r <= mem_count_r + (MEM_W + 1)'(ar_fire) - (MEM_W + 1)'(r_fire && rlast);
      if (r_fire) begin
        beat_r <= rlast ? '0 : beat_r + 1'b1;
      end
      rvalid_r <= rvalid && !rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      mem_r[mem_head_r+MEM_W'(mem_count_r)] <= '{id: arid, len: arlen};
    end
  end

  always_comb begin
    ar_id_held = 1'b0;
    for (int entry = 0; entry < MEM_DEPTH; entry++) begin
      mem_live[entry] = {1'b0, MEM_W'(MEM_W'(entry) - mem_head_r)} < mem_count_r;
      if (mem_live[entry] && mem_r[entry].id == arid) begin
        ar_id_held = 1'b1;
      end
    end
  end

  // An AR first presented in this cycle carries the live ID of its slot, so a
  // read retired while it was queued never reaches AR
  logic ar_held_r;
  logic ar_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
    end else begin
      ar_held_r <= arvalid && !arready;
    end
  end

  assign ar_live = u_dut.slot_busy[arid[SLOT_W-1:0]]
      && u_dut.slot_gen[arid[SLOT_W-1:0]] == arid[SLOT_W+:CTRL_GEN_W];

  // ---------------------------------------------------------------------------
  // Reads on their way, oldest first: a last beat in the R register, the
  // memory's reads in order, the AR register and the skid entry behind it.
  // Retirement advances a slot's generation and a new read takes the slot only
  // once it is free, so a read's generation is behind its slot's by the number
  // of later reads of that slot, plus one while the slot is free. The memory
  // answers in order, so at most seven reads of a slot are on their way and
  // the generation cannot wrap onto one of them.

  localparam int READ_PLACES = MEM_DEPTH + 3;
  localparam int ID_USED_W = SLOT_W + CTRL_GEN_W;

  ar_beat_t                                   ar_out_beat;
  ar_beat_t                                   ar_skid_beat;
  logic     [READ_PLACES-1:0]                 place_valid;
  logic     [READ_PLACES-1:0][ CTRL_ID_W-1:0] place_id;
  logic     [READ_PLACES-1:0][CTRL_GEN_W-1:0] place_behind;
  logic     [READ_PLACES-1:0]                 place_ok;

  always_comb begin
    ar_out_beat = u_dut.ar_out_r;
    ar_skid_beat = u_dut.ar_wait_r;
    place_valid[0] = u_dut.r_valid_r && u_dut.r_last_r;
    place_id[0] = u_dut.r_id_r;
    for (int age = 0; age < MEM_DEPTH; age++) begin
      place_valid[age+1] = (MEM_W + 1)'(age) < mem_count_r;
      place_id[age+1] = mem_r[mem_head_r+MEM_W'(age)].id;
    end
    place_valid[MEM_DEPTH+1] = u_dut.ar_out_valid_r;
    place_id[MEM_DEPTH+1] = ar_out_beat.id;
    place_valid[MEM_DEPTH+2] = u_dut.ar_wait_valid_r;
    place_id[MEM_DEPTH+2] = ar_skid_beat.id;
    for (int place = 0; place < READ_PLACES; place++) begin
      logic [SLOT_W-1:0] slot;
      slot = place_id[place][SLOT_W-1:0];
      place_behind[place] = CTRL_GEN_W'(!u_dut.slot_busy[slot]);
      for (int later = place + 1; later < READ_PLACES; later++) begin
        if (place_valid[later] && place_id[later][SLOT_W-1:0] == slot) begin
          place_behind[place] = place_behind[place] + 1'b1;
        end
      end
      place_ok[place] = !place_valid[place] || ((place_id[place] >> ID_USED_W) == '0
          && u_dut.slot_gen[slot] - place_id[place][SLOT_W+:CTRL_GEN_W] == place_behind[place]);
    end
  end

  // Reader of each read slot as the harness handed it over, and the reader
  // that its beat or timeout in the R register is owed to
  typedef enum logic [1:0] {
    READ_BY_FETCH,
    READ_BY_CSR,
    READ_BY_LIST
  } read_by_e;

  read_by_e [SLOTS-1:0] read_by_r;
  read_by_e             r_by;
  read_by_e             retire_by;
  logic                 owed_csr_r;
  logic                 owed_list_r;
  logic                 fetch_owed;

  assign r_by = read_by_r[u_dut.r_slot];
  assign retire_by = read_by_r[u_dut.notice_slot];

  always_ff @(posedge i_clk) begin
    if (u_dut.ar_load) begin
      read_by_r[u_dut.alloc_slot] <= fetch_take ? READ_BY_FETCH
          : list_take ? READ_BY_LIST : READ_BY_CSR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_csr_r  <= 1'b0;
      owed_list_r <= 1'b0;
    end else begin
      owed_csr_r <= u_dut.r_valid_r && u_dut.r_match && r_by == READ_BY_CSR
          || u_dut.notice_go && retire_by == READ_BY_CSR;
      owed_list_r <= u_dut.r_valid_r && u_dut.r_match && r_by == READ_BY_LIST
          || u_dut.notice_go && retire_by == READ_BY_LIST;
    end
  end

  assign fetch_owed = fetch_beat_valid == (u_dut.r_valid_r && u_dut.r_match && r_by == READ_BY_FETCH)
      && (!(u_dut.notice_go && retire_by == READ_BY_FETCH) || fetch_end);

  // Owners of the busy slots: an open nh_csr or nh_pf tag or an open fetch
  // per queue
  logic rd_owner_ok;
  logic rd_pipe_ok;

  // A slot whose timeout is still owed keeps its reader's tag
  logic [SLOTS-1:0] owned;

  assign owned = u_dut.slot_busy | u_dut.notice_r;

  always_comb begin
    rd_owner_ok = (u_dut.u_wdog.expired_r & ~u_dut.u_wdog.busy_r) == '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [CTRL_TAG_W-1:0] tag;
      tag = u_dut.owner_tag_r[slot];
      if (owned[slot]) begin
        rd_owner_ok = rd_owner_ok && read_by_r[slot] == (u_dut.owner_fetch_r[slot] ? READ_BY_FETCH
            : u_dut.owner_list[slot] ? READ_BY_LIST : READ_BY_CSR)
            && !(u_dut.owner_fetch_r[slot] && u_dut.owner_list[slot]);
      end
      if (owned[slot] && read_by_r[slot] == READ_BY_CSR) begin
        rd_owner_ok = rd_owner_ok && tag_open_r[tag]
            && !(csr_valid_r && csr_req_r.tag == tag)
            && !(rsp_valid && rsp.last && rsp.tag == tag);
      end
      if (owned[slot] && read_by_r[slot] == READ_BY_LIST) begin
        rd_owner_ok = rd_owner_ok && list_open_r[tag]
            && !(list_valid_r && list_req_r.tag == tag)
            && !(list_rsp_valid && list_rsp.last && list_rsp.tag == tag);
      end
      if (owned[slot] && read_by_r[slot] == READ_BY_FETCH) begin
        rd_owner_ok = rd_owner_ok && queue_open_r[QUEUE_W'(tag)]
            && !(fetch_valid_r && fetch_queue_r == QUEUE_W'(tag));
      end
      for (int other = slot + 1; other < SLOTS; other++) begin
        if (owned[slot] && owned[other]
            && read_by_r[slot] == read_by_r[other]) begin
          rd_owner_ok = rd_owner_ok && (read_by_r[slot] == READ_BY_FETCH
              ? QUEUE_W'(tag) != QUEUE_W'(u_dut.owner_tag_r[other])
              : tag != u_dut.owner_tag_r[other]);
        end
      end
    end
    rd_owner_ok = rd_owner_ok && (!csr_valid_r || (!tag_open_r[csr_req_r.tag]
        && csr_req_r.len < 8'd16)) && (!list_valid_r || (!list_open_r[list_req_r.tag]
        && list_req_r.len < 8'd16)) && (!fetch_valid_r || !queue_open_r[fetch_queue_r])
        && (!rsp_valid || tag_open_r[rsp.tag]) && (!list_rsp_valid || list_open_r[list_rsp.tag]);
  end

  // The memory's head and the beats taken from it
  always_comb begin
    rd_pipe_ok = int'(mem_count_r) <= MEM_DEPTH && (!u_dut.ar_wait_valid_r
        || u_dut.ar_out_valid_r) && (!u_dut.ar_out_valid_r || ar_out_beat.len < 8'd16)
        && (!u_dut.ar_wait_valid_r || ar_skid_beat.len < 8'd16);
    // The queued read is live and of another slot than the presented one, and
    // a slot that owes a timeout is free
    if (u_dut.ar_wait_valid_r) begin
      rd_pipe_ok = rd_pipe_ok && ar_skid_beat.id[SLOT_W-1:0] != ar_out_beat.id[SLOT_W-1:0];
      rd_pipe_ok = rd_pipe_ok && u_dut.slot_busy[ar_skid_beat.id[SLOT_W-1:0]]
          && u_dut.slot_gen[ar_skid_beat.id[SLOT_W-1:0]] == ar_skid_beat.id[SLOT_W+:CTRL_GEN_W];
    end
    rd_pipe_ok = rd_pipe_ok && (u_dut.notice_r & u_dut.slot_busy) == '0;
    if (mem_count_r == '0) begin
      rd_pipe_ok = rd_pipe_ok && beat_r == '0 && !rvalid_r;
    end else begin
      rd_pipe_ok = rd_pipe_ok && beat_r <= mem_r[mem_head_r].len;
    end
    for (int entry = 0; entry < MEM_DEPTH; entry++) begin
      if (mem_live[entry]) begin
        rd_pipe_ok = rd_pipe_ok && mem_r[entry].len < 8'd16;
      end
    end
    if (u_dut.r_valid_r && !u_dut.r_last_r) begin
      rd_pipe_ok = rd_pipe_ok && mem_count_r != '0 && beat_r != '0
          && mem_r[mem_head_r].id == u_dut.r_id_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion records. A job slot is pushed only while free, its settings
  // hold until it retires, and it is reported done once. Each push carries a
  // sequence number in its tag, so a record shows which job it belongs to.

  // A job can retire on a timed-out record before its W beat has gone, so the
  // order keeps room for one more job than there are slots
  localparam int ORDER_DEPTH = 2 * NUM_JOB_SLOTS;
  localparam int ORDER_IDX_W = $clog2(ORDER_DEPTH);
  localparam int ORDER_W = ORDER_IDX_W + 1;
  localparam logic [3:0] CMD_OPCODE = 4'd2;

  logic                                           push_valid;
  logic                                           done_valid;
  job_done_t                                      job_done;
  logic                                           cmd_valid_r;
  logic       [      QUEUE_W-1:0]                 cmd_queue_r;
  logic                                           cmd_ready;
  job_ctx_t   [NUM_JOB_SLOTS-1:0]                 job_ctx_r;
  logic       [NUM_JOB_SLOTS-1:0]                 slot_reject_r;
  logic       [NUM_JOB_SLOTS-1:0]                 slot_busy_r;
  logic       [NUM_JOB_SLOTS-1:0]                 slot_done_r;
  logic       [    JOB_TAG_W-1:0]                 push_seq_r;
  queue_cfg_t [   NUM_QUEUES-1:0]                 queue_cfg;
  logic                                           awvalid;
  logic                                           awready;
  logic       [    CTRL_ID_W-1:0]                 awid;
  logic       [       ADDR_W-1:0]                 awaddr;
  logic       [              7:0]                 awlen;
  logic       [              2:0]                 awsize;
  logic       [              1:0]                 awburst;
  logic                                           wvalid;
  logic       [  CTRL_DATA_W-1:0]                 wdata;
  logic       [  CTRL_STRB_W-1:0]                 wstrb;
  logic                                           wlast;
  logic                                           bvalid;
  logic                                           bready;
  logic       [    CTRL_ID_W-1:0]                 bid;
  logic                                           job_retire;
  logic       [   JOB_SLOT_W-1:0]                 job_retire_slot;
  logic                                           cmd_retire;
  logic       [      QUEUE_W-1:0]                 retire_queue;
  logic       [   NUM_QUEUES-1:0][RING_PTR_W-1:0] cpl_tail;
  logic       [   NUM_QUEUES-1:0]                 cpl_event;
  logic                                           cpl_err_valid;
  err_event_t                                     cpl_err_event;
  logic                                           cpl_late;

  assign push_valid = i_rst_n && i_push_offer && !slot_busy_r[i_push_slot];
  assign done_valid = i_rst_n && i_done_offer && slot_busy_r[i_done_slot] && !slot_done_r[i_done_slot];
  assign job_done.slot = i_done_slot;
  assign job_done.write_reason = ERR_NONE;
  assign job_done.write_bag = '0;

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_cfg[queue] = '0;
      queue_cfg[queue].cpl_size_log2 = RING_SIZE_W'(4);
    end
  end

  nh_qmgr_cpl u_cpl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_m_ctrl_awvalid (awvalid),
      .i_m_ctrl_awready (awready),
      .o_m_ctrl_awid    (awid),
      .o_m_ctrl_awaddr  (awaddr),
      .o_m_ctrl_awlen   (awlen),
      .o_m_ctrl_awsize  (awsize),
      .o_m_ctrl_awburst (awburst),
      .o_m_ctrl_wvalid  (wvalid),
      .i_m_ctrl_wready  (i_wready),
      .o_m_ctrl_wdata   (wdata),
      .o_m_ctrl_wstrb   (wstrb),
      .o_m_ctrl_wlast   (wlast),
      .i_m_ctrl_bvalid  (bvalid),
      .o_m_ctrl_bready  (bready),
      .i_m_ctrl_bid     (bid),
      .i_m_ctrl_bresp   (i_bresp),
      .i_wdog_ctrl      (WDOG_W'(i_wdog_raw)),
      .i_queue_cfg      (queue_cfg),
      .i_push_valid     (push_valid),
      .i_push_slot      (i_push_slot),
      .i_job_ctx        (job_ctx_r),
      .i_slot_opcode    ('0),
      .i_slot_reject    (slot_reject_r),
      .i_slot_reason    ('{default: ERR_NONE}),
      .i_csr_job_end    ('0),
      .i_agen_skipped   ('0),
      .i_fin_job        ('0),
      .i_job_done_valid (done_valid),
      .i_job_done       (job_done),
      .i_cmd_valid      (cmd_valid_r),
      .o_cmd_ready      (cmd_ready),
      .i_cmd_queue      (cmd_queue_r),
      .i_cmd_opcode     (CMD_OPCODE),
      .i_cmd_tag        ('0),
      .o_job_retire     (job_retire),
      .o_job_retire_slot(job_retire_slot),
      .o_cmd_retire     (cmd_retire),
      .o_retire_queue   (retire_queue),
      .i_queue_clear    ('0),
      .o_cpl_tail       (cpl_tail),
      .o_cpl_event      (cpl_event),
      .o_err_valid      (cpl_err_valid),
      .i_err_ready      (i_err_ready),
      .o_err_event      (cpl_err_event),
      .o_late           (cpl_late),
      .i_late_hold      (i_late_hold)
  );

  logic unused_cpl;
  assign unused_cpl = ^{awaddr, awlen, awsize, awburst, wstrb, wlast, cpl_tail, cpl_event,
                        cpl_err_valid, cpl_err_event, cpl_late};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      slot_done_r <= '0;
      push_seq_r  <= '0;
      cmd_valid_r <= 1'b0;
    end else begin
      if (job_retire) begin
        slot_busy_r[job_retire_slot] <= 1'b0;
      end
      if (push_valid) begin
        slot_busy_r[i_push_slot] <= 1'b1;
        slot_done_r[i_push_slot] <= 1'b0;
        push_seq_r <= push_seq_r + 1'b1;
      end
      if (done_valid) begin
        slot_done_r[i_done_slot] <= 1'b1;
      end
      if (!cmd_valid_r || cmd_ready) begin
        cmd_valid_r <= i_cmd_offer;
        cmd_queue_r <= i_cmd_queue;
      end
    end
    if (push_valid) begin
      job_ctx_r[i_push_slot] <= '0;
      job_ctx_r[i_push_slot].queue <= i_push_queue;
      job_ctx_r[i_push_slot].tag <= push_seq_r;
      slot_reject_r[i_push_slot] <= i_push_reject;
    end
  end

  // Jobs in dispatch order, with the next one to get its record and the next
  // one to retire
  logic        [ORDER_DEPTH-1:0][JOB_SLOT_W-1:0] order_slot_r;
  logic        [ORDER_DEPTH-1:0][ JOB_TAG_W-1:0] order_seq_r;
  logic        [ORDER_DEPTH-1:0][   QUEUE_W-1:0] order_queue_r;
  logic        [ORDER_DEPTH-1:0]                 order_reject_r;
  logic        [    ORDER_W-1:0]                 order_tail_r;
  logic        [    ORDER_W-1:0]                 record_next_r;
  logic        [    ORDER_W-1:0]                 retire_next_r;
  logic                                          w_fire;
  cpl_record_t                                   w_record;
  logic                                          job_record;

  assign w_fire = wvalid && i_wready;
  assign w_record = cpl_record_t'(wdata[$bits(cpl_record_t)-1:0]);
  assign job_record = w_fire && w_record.opcode != CMD_OPCODE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_tail_r  <= '0;
      record_next_r <= '0;
      retire_next_r <= '0;
    end else begin
      order_tail_r  <= order_tail_r + ORDER_W'(push_valid);
      record_next_r <= record_next_r + ORDER_W'(job_record);
      retire_next_r <= retire_next_r + ORDER_W'(job_retire);
    end
    if (push_valid) begin
      order_slot_r[order_tail_r[ORDER_IDX_W-1:0]] <= i_push_slot;
      order_seq_r[order_tail_r[ORDER_IDX_W-1:0]] <= push_seq_r;
      order_queue_r[order_tail_r[ORDER_IDX_W-1:0]] <= i_push_queue;
      order_reject_r[order_tail_r[ORDER_IDX_W-1:0]] <= i_push_reject;
    end
  end

  // Write memory: AW and W pair up in order and get their B in that order
  mem_read_t [MEM_DEPTH-1:0] wmem_r;
  logic      [    MEM_W-1:0] wmem_head_r;
  logic      [      MEM_W:0] wmem_count_r;
  logic      [      MEM_W:0] wdata_count_r;
  logic                      bvalid_r;
  logic                      aw_fire;
  logic                      b_fire;
  logic                      aw_id_held;

  assign awready = i_awready && int'(wmem_count_r) < MEM_DEPTH;
  assign aw_fire = awvalid && awready;
  assign bvalid  = wmem_count_r != '0 && wdata_count_r != '0 && (bvalid_r || i_b_offer);
  assign bid     = wmem_r[wmem_head_r].id;
  assign b_fire  = bvalid && bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wmem_head_r   <= '0;
      wmem_count_r  <= '0;
      wdata_count_r <= '0;
      bvalid_r      <= 1'b0;
    end else begin
      wmem_head_r   <= wmem_head_r + MEM_W'(b_fire);
      wmem_count_r  <= wmem_count_r + (MEM_W + 1)'(aw_fire) - (MEM_W + 1)'(b_fire);
      wdata_count_r <= wdata_count_r + (MEM_W + 1)'(w_fire) - (MEM_W + 1)'(b_fire);
      bvalid_r      <= bvalid && !bready;
    end
    if (aw_fire) begin
      wmem_r[wmem_head_r+MEM_W'(wmem_count_r)] <= '{id: awid, len: 8'd0};
    end
  end

  always_comb begin
    aw_id_held = 1'b0;
    for (int entry = 0; entry < MEM_DEPTH; entry++) begin
      if ({1'b0, MEM_W'(MEM_W'(entry) - wmem_head_r)} < wmem_count_r && wmem_r[entry].id == awid) begin
        aw_id_held = 1'b1;
      end
    end
  end

  // Jobs of the unit's dispatch order against the harness's. A record still
  // on W belongs to the job after the last one written, which can already
  // have retired on a timed-out write.
  localparam int UNIT_PTR_W = JOB_SLOT_W + 1;

  logic                  cpl_order_ok;
  logic [UNIT_PTR_W-1:0] unit_count;
  logic [UNIT_PTR_W-1:0] unit_issued;
  logic [   ORDER_W-1:0] harness_count;
  logic [   ORDER_W-1:0] record_ahead;
  logic                  record_pending;

  always_comb begin
    unit_count = u_cpl.tail_r - u_cpl.head_r;
    unit_issued = u_cpl.issue_r - u_cpl.head_r;
    harness_count = order_tail_r - retire_next_r;
    record_ahead = order_tail_r - record_next_r;
    record_pending = wvalid && w_record.opcode != CMD_OPCODE;
    cpl_order_ok = int'(unit_count) <= NUM_JOB_SLOTS && unit_issued <= unit_count
        && ORDER_W'(unit_count) == harness_count
        && ORDER_W'(unit_issued) == record_next_r - retire_next_r + ORDER_W'(record_pending)
        && int'(record_ahead) <= NUM_JOB_SLOTS + 1
        && !(u_cpl.ws_busy[WR_SLOT_CMD] && u_cpl.written_r[WR_SLOT_CMD])
        && int'(wmem_count_r) <= MEM_DEPTH && (!bvalid_r || (wmem_count_r != '0
        && wdata_count_r != '0)) && wmem_count_r + (MEM_W + 1)'(awvalid)
        == wdata_count_r + (MEM_W + 1)'(wvalid)
        && (u_cpl.u_wdog.expired_r & ~u_cpl.u_wdog.busy_r) == '0;
    if (record_pending) begin
      cpl_order_ok = cpl_order_ok && w_record.tag == order_seq_r[record_next_r[ORDER_IDX_W-1:0]]
          && w_record.queue_index == order_queue_r[record_next_r[ORDER_IDX_W-1:0]]
          && (w_record.status == STATUS_REJECTED) == order_reject_r[record_next_r[ORDER_IDX_W-1:0]];
    end
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      logic listed;
      logic issued;
      listed = 1'b0;
      issued = 1'b0;
      for (int place = 0; place < NUM_JOB_SLOTS; place++) begin
        if (place < int'(unit_count)
            && u_cpl.order_r[JOB_SLOT_W'(u_cpl.head_r)+JOB_SLOT_W'(place)] == JOB_SLOT_W'(slot)) begin
          listed = 1'b1;
          issued = place < int'(unit_issued);
        end
      end
      cpl_order_ok = cpl_order_ok && listed == slot_busy_r[slot]
          && (issued || !(u_cpl.ws_busy[slot] || u_cpl.written_r[slot] || u_cpl.failed_r[slot]))
          && (!issued || u_cpl.ws_queue_r[slot] == job_ctx_r[slot].queue)
          && !(u_cpl.ws_busy[slot] && u_cpl.written_r[slot]);
    end
    for (int place = 0; place < NUM_JOB_SLOTS; place++) begin
      logic [ JOB_SLOT_W-1:0] slot;
      logic [ORDER_IDX_W-1:0] entry;
      slot  = u_cpl.order_r[JOB_SLOT_W'(u_cpl.head_r)+JOB_SLOT_W'(place)];
      entry = retire_next_r[ORDER_IDX_W-1:0] + ORDER_IDX_W'(place);
      if (place < int'(unit_count)) begin
        cpl_order_ok = cpl_order_ok && order_slot_r[entry] == slot
            && job_ctx_r[slot].tag == order_seq_r[entry]
            && job_ctx_r[slot].queue == order_queue_r[entry]
            && slot_reject_r[slot] == order_reject_r[entry];
        for (int other = place + 1; other < NUM_JOB_SLOTS; other++) begin
          if (other < int'(unit_count)) begin
            cpl_order_ok = cpl_order_ok
                && u_cpl.order_r[JOB_SLOT_W'(u_cpl.head_r)+JOB_SLOT_W'(other)] != slot;
          end
        end
      end
    end
  end

  // Response bound. Every job of the order still owed its record has an age,
  // counted from its push. With the job done within DONE_BOUND cycles of its
  // push, AW and W each taken within WAIT_BOUND cycles of being offered and no
  // commands, its record must be on W and taken within RECORD_BOUND cycles.
  localparam int DONE_BOUND = 4;
  localparam int WAIT_BOUND = 3;
  localparam int RECORD_BOUND = DONE_BOUND + (NUM_JOB_SLOTS + 1) * WAIT_BOUND;
  localparam int AGE_W = 6;

  logic [ORDER_DEPTH-1:0]            owed;
  logic [ORDER_DEPTH-1:0][AGE_W-1:0] age_r;
  logic [NUM_JOB_SLOTS-1:0][AGE_W-1:0] done_age_r;
  logic [AGE_W-1:0]                  aw_wait_r;
  logic [AGE_W-1:0]                  w_wait_r;
  logic [ORDER_DEPTH-1:0]            record_late;
  logic [NUM_JOB_SLOTS-1:0]          done_missed;
  logic                              ages_ok;
  logic                              done_due_ok;
  logic                              done_kept_ok;
  logic                              waits_ok;
  int                                issue_wait;
  logic                              slack_ok;

  always_comb begin
    for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
      owed[entry] = {1'b0, ORDER_IDX_W'(ORDER_IDX_W'(entry) - record_next_r[ORDER_IDX_W-1:0])}
          < order_tail_r - record_next_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r      <= '0;
      done_age_r <= '0;
      aw_wait_r  <= '0;
      w_wait_r   <= '0;
    end else begin
      for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
        if (push_valid && order_tail_r[ORDER_IDX_W-1:0] == ORDER_IDX_W'(entry)) begin
          age_r[entry] <= '0;
        end else if (owed[entry] && !(job_record
            && record_next_r[ORDER_IDX_W-1:0] == ORDER_IDX_W'(entry)) && age_r[entry] != '1) begin
          age_r[entry] <= age_r[entry] + 1'b1;
        end
      end
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        if (push_valid && i_push_slot == JOB_SLOT_W'(slot)) begin
          done_age_r[slot] <= '0;
        end else if (slot_busy_r[slot] && !slot_done_r[slot] && done_age_r[slot] != '1) begin
          done_age_r[slot] <= done_age_r[slot] + 1'b1;
        end
      end
      aw_wait_r <= awvalid && !awready && aw_wait_r != '1 ? aw_wait_r + 1'b1 : '0;
      w_wait_r  <= wvalid && !i_wready && w_wait_r != '1 ? w_wait_r + 1'b1 : '0;
    end
  end

  // Ages of the owed jobs fall from the oldest to the newest, and a job not
  // yet done is as old as its slot's wait for done
  always_comb begin
    ages_ok = 1'b1;
    for (int entry = 0; entry < ORDER_DEPTH; entry++) begin
      record_late[entry] = owed[entry] && int'(age_r[entry]) >= RECORD_BOUND;
    end
    for (int place = 0; place < ORDER_DEPTH; place++) begin
      logic [ORDER_IDX_W-1:0] entry;
      logic [ORDER_IDX_W-1:0] next;
      entry = record_next_r[ORDER_IDX_W-1:0] + ORDER_IDX_W'(place);
      next  = entry + 1'b1;
      if (place + 1 < ORDER_DEPTH && ORDER_W'(place + 1) < ORDER_W'(order_tail_r - record_next_r)) begin
        ages_ok = ages_ok && age_r[entry] > age_r[next];
      end
    end
    waits_ok = int'(aw_wait_r) < WAIT_BOUND && int'(w_wait_r) < WAIT_BOUND
        && (awvalid || aw_wait_r == '0) && (wvalid || w_wait_r == '0)
        && !cmd_valid_r && !(wvalid && !record_pending)
        && !u_cpl.ws_busy[WR_SLOT_CMD] && !u_cpl.written_r[WR_SLOT_CMD];
    done_due_ok = 1'b1;
    done_kept_ok = 1'b1;
    // Each owed job keeps its age plus its worst wait for the record below
    // the bound: the wait for AW and W to go, then one turn per record ahead
    issue_wait = 0;
    if (awvalid && WAIT_BOUND - 1 - int'(aw_wait_r) > issue_wait) begin
      issue_wait = WAIT_BOUND - 1 - int'(aw_wait_r);
    end
    if (wvalid && WAIT_BOUND - 1 - int'(w_wait_r) > issue_wait) begin
      issue_wait = WAIT_BOUND - 1 - int'(w_wait_r);
    end
    slack_ok = 1'b1;
    for (int place = 0; place < ORDER_DEPTH; place++) begin
      logic [ORDER_IDX_W-1:0] entry;
      entry = record_next_r[ORDER_IDX_W-1:0] + ORDER_IDX_W'(place);
      if (ORDER_W'(place) < ORDER_W'(order_tail_r - record_next_r)) begin
        if (place == 0 && record_pending) begin
          slack_ok = slack_ok && int'(age_r[entry]) + WAIT_BOUND - 1 - int'(w_wait_r) < RECORD_BOUND;
        end else begin
          slack_ok = slack_ok && int'(age_r[entry]) + issue_wait
              + WAIT_BOUND * (place - int'(record_pending) + 1) < RECORD_BOUND;
        end
      end
    end
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      done_missed[slot] = slot_busy_r[slot] && !slot_done_r[slot]
          && int'(done_age_r[slot]) >= DONE_BOUND - 1
          && !(done_valid && i_done_slot == JOB_SLOT_W'(slot));
    end
    for (int place = 0; place < NUM_JOB_SLOTS; place++) begin
      logic [ORDER_IDX_W-1:0] entry;
      logic [JOB_SLOT_W-1:0] slot;
      entry = retire_next_r[ORDER_IDX_W-1:0] + ORDER_IDX_W'(place);
      slot  = order_slot_r[entry];
      if (ORDER_W'(place) < harness_count && slot_busy_r[slot]) begin
        done_kept_ok = done_kept_ok && u_cpl.done_r[slot] == slot_done_r[slot];
      end
      if (ORDER_W'(place) < harness_count && slot_busy_r[slot] && !slot_done_r[slot]) begin
        done_due_ok = done_due_ok && UNIT_PTR_W'(place) >= unit_issued && owed[entry]
            && done_age_r[slot] == age_r[entry]
            && int'(done_age_r[slot]) < DONE_BOUND;
      end
    end
  end

  // Writes on their way, oldest first, with generations as for the reads
  localparam int WRITE_PLACES = MEM_DEPTH + 2;

  logic [WRITE_PLACES-1:0]                 wplace_valid;
  logic [WRITE_PLACES-1:0][ CTRL_ID_W-1:0] wplace_id;
  logic [WRITE_PLACES-1:0][CTRL_GEN_W-1:0] wplace_behind;
  logic [WRITE_PLACES-1:0]                 wplace_ok;

  always_comb begin
    wplace_valid[0] = u_cpl.b_valid_r;
    wplace_id[0] = u_cpl.b_id_r;
    for (int age = 0; age < MEM_DEPTH; age++) begin
      wplace_valid[age+1] = (MEM_W + 1)'(age) < wmem_count_r;
      wplace_id[age+1] = wmem_r[wmem_head_r+MEM_W'(age)].id;
    end
    wplace_valid[MEM_DEPTH+1] = awvalid;
    wplace_id[MEM_DEPTH+1] = awid;
    for (int place = 0; place < WRITE_PLACES; place++) begin
      logic [CTRL_TXN_W-1:0] slot;
      slot = wplace_id[place][CTRL_TXN_W-1:0];
      wplace_behind[place] = CTRL_GEN_W'(!u_cpl.ws_busy[WR_SLOT_W'(slot)]);
      for (int later = place + 1; later < WRITE_PLACES; later++) begin
        if (wplace_valid[later] && wplace_id[later][CTRL_TXN_W-1:0] == slot) begin
          wplace_behind[place] = wplace_behind[place] + 1'b1;
        end
      end
      wplace_ok[place] = !wplace_valid[place] || (int'(slot) < WR_SLOTS
          && u_cpl.ws_gen[WR_SLOT_W'(slot)] - wplace_id[place][CTRL_TXN_W+:CTRL_GEN_W]
          == wplace_behind[place]);
    end
  end

  // Completion-write responses. Outside a late hold BREADY is low for one
  // cycle at most, and a B first offered before its write expired is used: the
  // write is not retired while that B waits or is taken, unless a late hold
  // kept it waiting.
  logic                  b_short_r;
  logic [CTRL_TXN_W-1:0] b_txn;
  logic                  b_live;
  logic                  b_young;
  logic                  b_young_r;
  logic                  b_young_retired;

  assign b_txn = bid[CTRL_TXN_W-1:0];
  assign b_live = int'(b_txn) < WR_SLOTS && u_cpl.ws_busy[WR_SLOT_W'(b_txn)]
      && u_cpl.ws_gen[WR_SLOT_W'(b_txn)] == bid[CTRL_TXN_W+:CTRL_GEN_W];
  assign b_young = bvalid && b_live
      && (bvalid_r ? b_young_r : !u_cpl.u_wdog.expired_r[WR_SLOT_W'(b_txn)]);
  assign b_young_retired = b_young && u_cpl.retire_valid && u_cpl.retire_slot == WR_SLOT_W'(b_txn);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_short_r <= 1'b0;
      b_young_r <= 1'b0;
    end else begin
      b_short_r <= !bready && !i_late_hold;
      b_young_r <= b_young && !b_fire && !i_late_hold;
    end
  end

`ifdef FORMAL
  logic       first_r = 1'b1;
  logic [3:0] wdog_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    wdog_r  <= i_wdog_raw;
  end

  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_wdog_fixed : assume (i_wdog_raw == wdog_r);
    end
    m_wdog_range : assume (i_wdog_raw != '0);
    if (i_rst_n) begin
      if (arvalid) begin
        a_id_free : assert (!ar_id_held);
      end
      if (arvalid && !ar_held_r) begin
        a_ar_live : assert (ar_live);
      end
      if (rsp_valid) begin
        a_csr_once : assert (tag_open_r[rsp.tag]);
      end
      if (list_rsp_valid) begin
        a_list_once : assert (list_open_r[list_rsp.tag]);
      end
      a_reader : assert (rsp_valid == owed_csr_r && list_rsp_valid == owed_list_r && fetch_owed);
      a_take_one :
      assert (u_dut.ar_load == (csr_take || list_take || fetch_take)
          && !(csr_take && list_take || csr_take && fetch_take || list_take && fetch_take));
      if (fetch_end) begin
        a_fetch_once : assert (queue_open_r[fetch_end_queue]);
      end
      if (awvalid) begin
        a_aw_id_free : assert (!aw_id_held);
      end
      if (b_short_r) begin
        a_bready_gap : assert (bready);
      end
      a_b_young_used : assert (!b_young_retired);
      if (job_record) begin
        a_record_order :
        assert (record_next_r != order_tail_r
            && w_record.tag == order_seq_r[record_next_r[ORDER_IDX_W-1:0]]
            && w_record.queue_index == order_queue_r[record_next_r[ORDER_IDX_W-1:0]]
            && (w_record.status == STATUS_REJECTED) == order_reject_r[record_next_r[ORDER_IDX_W-1:0]]);
      end
      if (job_retire) begin
        a_retire_order :
        assert (retire_next_r != order_tail_r
            && job_retire_slot == order_slot_r[retire_next_r[ORDER_IDX_W-1:0]]
            && retire_queue == order_queue_r[retire_next_r[ORDER_IDX_W-1:0]]);
      end
      if (RESPONSE) begin
        m_cmd_none : assume (!i_cmd_offer);
        m_done_due : assume (done_missed == '0);
        if (awvalid && int'(aw_wait_r) >= WAIT_BOUND - 1) begin
          m_aw_due : assume (awready);
        end
        if (wvalid && int'(w_wait_r) >= WAIT_BOUND - 1) begin
          m_w_due : assume (i_wready);
        end
        a_record_bound : assert (record_late == '0);
        h_ages : assert (ages_ok);
        h_done_due : assert (done_due_ok);
        h_done_kept : assert (done_kept_ok);
        h_waits : assert (waits_ok);
        h_slack : assert (slack_ok);
      end
      h_read_gen : assert (&place_ok);
      h_order : assert (cpl_order_ok);
      h_write_gen : assert (&wplace_ok);
      h_read_owner : assert (rd_owner_ok);
      h_read_pipe : assert (rd_pipe_ok);
    end
  end

  always_comb begin
    c_timeout : cover (i_rst_n && rsp_valid && rsp.err == RD_TIMEOUT && mem_count_r != '0);
    c_list_timeout :
    cover (i_rst_n && list_rsp_valid && list_rsp.err == RD_TIMEOUT && mem_count_r != '0);
    c_list_beside_csr :
    cover (i_rst_n && list_rsp_valid && !list_rsp.last && tag_open_r != '0
        && csr_valid_r && fetch_valid_r);
    c_late_then_reuse : cover (i_rst_n && late && arvalid && mem_count_r == 3'd2);
    c_queued_dropped : cover (i_rst_n && u_dut.ar_wait_drop && !arready);
    c_retire_full : cover (i_rst_n && job_retire && slot_busy_r == '1);
    c_cpl_late : cover (i_rst_n && cpl_late && awvalid);
    c_retire_beside_b : cover (i_rst_n && u_cpl.retire_valid && u_cpl.b_valid_r);
    c_bready_gap : cover (i_rst_n && u_cpl.b_gap);
    if (RESPONSE) begin
      c_record_old : cover (i_rst_n && job_record && int'(age_r[record_next_r[ORDER_IDX_W-1:0]]) >= 8);
    end
  end
`else
  a_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid |-> !ar_id_held)
  else $error("nh_fv_qmgr: ID %h sent while the memory holds a read with it", arid);

  a_ar_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid && !ar_held_r |-> ar_live)
  else $error("nh_fv_qmgr: AR %h presented after its read was retired", arid);

  a_csr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid |-> tag_open_r[rsp.tag])
  else $error("nh_fv_qmgr: beat for nh_csr tag %0d after its read ended", rsp.tag);

  a_list_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      list_rsp_valid |-> list_open_r[list_rsp.tag])
  else $error("nh_fv_qmgr: beat for nh_pf tag %0d after its read ended", list_rsp.tag);

  a_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_valid == owed_csr_r && list_rsp_valid == owed_list_r && fetch_owed)
  else $error("nh_fv_qmgr: read beat sent to a reader other than its own");

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_dut.ar_load == (csr_take || list_take || fetch_take)
      && !(csr_take && list_take || csr_take && fetch_take || list_take && fetch_take))
  else $error("nh_fv_qmgr: read slot taken other than by exactly one request");

  a_fetch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_end |-> queue_open_r[fetch_end_queue])
  else $error("nh_fv_qmgr: fetch of queue %0d ended twice", fetch_end_queue);

  a_aw_id_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) awvalid |-> !aw_id_held)
  else $error("nh_fv_qmgr: AW ID %h sent while the memory holds a write with it", awid);

  a_bready_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bready && !i_late_hold |=> bready)
  else $error("nh_fv_qmgr: BREADY low two cycles outside a late hold");

  a_b_young_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_young_retired)
  else $error("nh_fv_qmgr: write %h retired beside a B offered before it expired", bid);

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_record |-> record_next_r != order_tail_r
      && w_record.tag == order_seq_r[record_next_r[ORDER_IDX_W-1:0]]
      && w_record.queue_index == order_queue_r[record_next_r[ORDER_IDX_W-1:0]]
      && (w_record.status == STATUS_REJECTED) == order_reject_r[record_next_r[ORDER_IDX_W-1:0]])
  else $error("nh_fv_qmgr: record of job %0d out of dispatch order", w_record.tag);

  a_retire_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_retire |-> retire_next_r != order_tail_r
      && job_retire_slot == order_slot_r[retire_next_r[ORDER_IDX_W-1:0]]
      && retire_queue == order_queue_r[retire_next_r[ORDER_IDX_W-1:0]])
  else $error("nh_fv_qmgr: job slot %0d retired out of dispatch order or with another queue",
              job_retire_slot);

  if (RESPONSE) begin : g_response
    m_cmd_none :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_cmd_offer)
    else $error("nh_fv_qmgr: command offered while the record bound is checked");

    m_done_due :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) done_missed == '0)
    else $error("nh_fv_qmgr: job slots %b not done within %0d cycles of their push", done_missed,
                DONE_BOUND);

    m_aw_due :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        awvalid && int'(aw_wait_r) >= WAIT_BOUND - 1 |-> awready)
    else $error("nh_fv_qmgr: AW not taken within %0d cycles", WAIT_BOUND);

    m_w_due :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        wvalid && int'(w_wait_r) >= WAIT_BOUND - 1 |-> i_wready)
    else $error("nh_fv_qmgr: W not taken within %0d cycles", WAIT_BOUND);

    for (genvar entry = 0; entry < ORDER_DEPTH; entry++) begin : g_entry
      a_record_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          push_valid && order_tail_r[ORDER_IDX_W-1:0] == ORDER_IDX_W'(entry)
          |=> ##[0:RECORD_BOUND-1] job_record && record_next_r[ORDER_IDX_W-1:0] == ORDER_IDX_W'(entry))
      else $error("nh_fv_qmgr: no record within %0d cycles for the job pushed to entry %0d",
                  RECORD_BOUND, entry);
    end

    h_ages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ages_ok)
    else $error("nh_fv_qmgr: ages of the owed jobs out of dispatch order");

    h_done_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done_due_ok)
    else $error("nh_fv_qmgr: age of a job not done disagrees with its slot's");

    h_done_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) done_kept_ok)
    else $error("nh_fv_qmgr: done flags of nh_qmgr_cpl disagree with the jobs done");

    h_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_ok)
    else $error("nh_fv_qmgr: AW or W wait out of bounds, or a command on its way");

    h_slack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slack_ok)
    else $error("nh_fv_qmgr: an owed job's age and wait exceed %0d cycles", RECORD_BOUND);
  end

  h_read_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &place_ok)
  else $error("nh_fv_qmgr: read generations out of step with their slots (%b)", place_ok);

  h_read_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_owner_ok)
  else $error("nh_fv_qmgr: a busy read slot and its nh_csr or nh_pf tag or fetch disagree");

  h_read_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pipe_ok)
  else $error("nh_fv_qmgr: R beat or memory head out of step");

  h_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_order_ok)
  else $error("nh_fv_qmgr: dispatch order of nh_qmgr_cpl out of step with the jobs pushed");

  h_write_gen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &wplace_ok)
  else $error("nh_fv_qmgr: write generations out of step with their slots (%b)", wplace_ok);
`endif

endmodule
