// Formal harness for nh_mshr at small sizes, standing in for the banks, the
// ROB, the data RAM and an in-order memory, and following one ROB slot from
// its link to an MSHR until its replay. With FREE_R_PORT set, that port's R
// channel carries any beat at all, in any cycle, in place of its memory.
module nh_fv_mshr
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    parameter int MSHRS = 4,
    parameter int WAITERS = 2,
    parameter int ROB_ENTRIES = 8,
    parameter int FREE_R_PORT = -1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ROB_SLOT_W-1:0] i_track_slot,

    // Banks: allocations, merges, tag updates and landed fills
    input logic        [   CACHE_BANKS-1:0] i_take_offer,
    input logic        [   CACHE_BANKS-1:0] i_refetch_offer,
    input mshr_alloc_t [   CACHE_BANKS-1:0] i_alloc_raw,
    input logic        [   CACHE_BANKS-1:0] i_merge_offer,
    input mshr_merge_t [   CACHE_BANKS-1:0] i_merge_raw,
    input logic        [   CACHE_BANKS-1:0] i_tagop_ready,
    input logic        [   CACHE_BANKS-1:0] i_tagop_done_offer,
    input logic        [NUM_READ_PORTS-1:0] i_fill_wr_ready,
    input logic        [NUM_READ_PORTS-1:0] i_landed_offer,
    input logic        [NUM_READ_PORTS-1:0] i_landed_half,

    // ROB and error port
    input logic [NUM_READ_PORTS-1:0] i_fill_ready,
    input logic                      i_err_ready,

    // Memory
    input logic [NUM_READ_PORTS-1:0]      i_arready,
    input logic [NUM_READ_PORTS-1:0]      i_r_offer,
    input logic [NUM_READ_PORTS-1:0][7:0] i_rdata_raw,
    input logic [NUM_READ_PORTS-1:0][1:0] i_rresp,
    input logic [NUM_READ_PORTS-1:0][3:0] i_wdog_raw,

    // R beats of the free port
    input logic                 i_free_rvalid,
    input logic [READ_ID_W-1:0] i_free_rid,
    input logic [          7:0] i_free_rdata_raw,
    input logic [          1:0] i_free_rresp
);

  localparam int PORTS = NUM_READ_PORTS;
  localparam int BANKS = CACHE_BANKS;
  localparam int LANES = CACHE_BANKS * HALVES;
  localparam int MSHR_IDX_W = $clog2(MSHRS);
  localparam int MEM_DEPTH = 4;
  localparam int MEM_W = $clog2(MEM_DEPTH);
  // A row read is retired at an age of exactly LIMIT + 1, answered or not,
  // so it spends at most LIMIT + 1 cycles in M_WAIT (ages 0 to LIMIT)
  // Encodings of nh_mshr's M_FREE and M_WAIT
  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_WAIT = 3'd1;

  typedef struct packed {
    logic [READ_ID_W-1:0] id;
    logic [7:0] data;
    logic [1:0] resp;
  } mem_read_t;

  // ---------------------------------------------------------------------------
  // Unit under test

  logic        [PORTS-1:0]                  arvalid;
  logic        [PORTS-1:0][  READ_ID_W-1:0] arid;
  logic        [PORTS-1:0][     ADDR_W-1:0] araddr;
  logic        [PORTS-1:0]                  rvalid;
  logic        [PORTS-1:0]                  rready;
  logic        [PORTS-1:0][  READ_ID_W-1:0] rid;
  logic        [PORTS-1:0][READ_DATA_W-1:0] rdata;
  logic        [PORTS-1:0][            1:0] rresp;
  logic        [PORTS-1:0][     WDOG_W-1:0] wdog;
  logic        [PORTS-1:0]                  fill_valid;
  rob_write_t  [PORTS-1:0]                  fill;
  logic        [BANKS-1:0]                  alloc_ok;
  logic        [BANKS-1:0][ MSHR_IDX_W-1:0] alloc_idx;
  logic        [BANKS-1:0]                  alloc_take;
  logic        [BANKS-1:0]                  alloc_valid;
  mshr_alloc_t [BANKS-1:0]                  alloc;
  logic        [BANKS-1:0]                  merge_valid;
  mshr_merge_t [BANKS-1:0]                  merge;
  logic        [BANKS-1:0]                  merge_ok;
  logic        [BANKS-1:0]                  tagop_valid;
  tag_op_t     [BANKS-1:0]                  tagop;
  logic        [BANKS-1:0]                  tagop_ready;
  logic        [BANKS-1:0]                  tagop_done;
  logic        [BANKS-1:0][ MSHR_IDX_W-1:0] tagop_done_mshr;
  logic        [PORTS-1:0]                  fill_wr_valid;
  fill_write_t [PORTS-1:0]                  fill_wr;
  logic        [LANES-1:0]                  landed_valid;
  logic        [LANES-1:0][ MSHR_IDX_W-1:0] landed_mshr;
  logic                                     err_valid;
  err_event_t                               err_event;

  nh_mshr #(
      .NUM_MSHRS  (MSHRS),
      .MSHR_W     (MSHR_IDX_W),
      .MAX_WAITERS(WAITERS),
      .ROB_SLOTS  (ROB_ENTRIES)
  ) u_dut (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .o_m_rd_arvalid        (arvalid),
      .i_m_rd_arready        (i_arready),
      .o_m_rd_arid           (arid),
      .o_m_rd_araddr         (araddr),
      .i_m_rd_rvalid         (rvalid),
      .o_m_rd_rready         (rready),
      .i_m_rd_rid            (rid),
      .i_m_rd_rdata          (rdata),
      .i_m_rd_rresp          (rresp),
      .i_m_rd_rlast          ('1),
      .i_wdog_read           (wdog),
      .o_fill_valid          (fill_valid),
      .i_fill_ready          (i_fill_ready),
      .o_fill                (fill),
      .o_alloc_ok            (alloc_ok),
      .o_alloc_idx           (alloc_idx),
      .i_alloc_take          (alloc_take),
      .i_alloc_valid         (alloc_valid),
      .i_alloc               (alloc),
      .i_refetch_ahead       ('0),
      .i_refetch_ahead_sector('0),
      .i_merge_valid         (merge_valid),
      .i_merge               (merge),
      .o_merge_ok            (merge_ok),
      .o_tagop_valid         (tagop_valid),
      .i_tagop_ready         (tagop_ready),
      .o_tagop               (tagop),
      .i_tagop_done          (tagop_done),
      .i_tagop_done_mshr     (tagop_done_mshr),
      .o_fill_wr_valid       (fill_wr_valid),
      .i_fill_wr_ready       (i_fill_wr_ready),
      .o_fill_wr             (fill_wr),
      .i_landed_valid        (landed_valid),
      .i_landed_mshr         (landed_mshr),
      .i_pf_ctx              ('0),
      .o_free_count          (),
      .o_hint_end            (),
      .o_err_valid           (err_valid),
      .i_err_ready           (i_err_ready),
      .o_err_event           (err_event)
  );

  logic unused_outputs;
  assign unused_outputs = ^{araddr, err_event, tagop};

  // Watchdog limits from 1 to 15, steady between resets
  for (genvar port = 0; port < PORTS; port++) begin : g_wdog
    assign wdog[port] = WDOG_W'(i_wdog_raw[port]);
  end

  // ---------------------------------------------------------------------------
  // Banks. A bank takes a candidate only when offered one and allocates it in
  // the next cycle. A line is owned by its MSHR from the allocation until its
  // fill has landed or its error tag update is done, and a bank allocates no
  // set and way, and no sector, that is owned, because its lookup would merge.
  // A refetch after a data double error takes the candidate and allocates it
  // in the same cycle, as a bypass read, and only in a cycle with no
  // allocation of an earlier take, as nh_cache_bank does.

  logic [BANKS-1:0]                    take_r;
  logic [BANKS-1:0][   MSHR_IDX_W-1:0] take_idx_r;
  logic [BANKS-1:0]                    refetch_go;
  logic [BANKS-1:0][   MSHR_IDX_W-1:0] alloc_mshr;
  logic [MSHRS-1:0]                    owner_r;
  logic [MSHRS-1:0][SECTOR_ADDR_W-1:0] owner_sector_r;
  logic [MSHRS-1:0][        WAY_W-1:0] owner_way_r;
  logic [MSHRS-1:0]                    owner_clear;
  logic [MSHRS-1:0]                    owner_set;

  assign refetch_go = i_refetch_offer & alloc_ok & ~take_r;
  assign alloc_take = (i_take_offer | refetch_go) & alloc_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= alloc_take & ~refetch_go;
    end
    take_idx_r <= alloc_idx;
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      alloc_valid[bank] = take_r[bank] || refetch_go[bank];
      alloc_mshr[bank] = refetch_go[bank] ? alloc_idx[bank] : take_idx_r[bank];
      alloc[bank] = i_alloc_raw[bank];
      alloc[bank].mshr = MSHR_W'(alloc_mshr[bank]);
      alloc[bank].refetch = refetch_go[bank];
      // Hint reads are not in this harness
      alloc[bank].hint = 1'b0;
      if (refetch_go[bank]) begin
        alloc[bank].way = '0;
        alloc[bank].bypass = 1'b1;
      end
      // Set bit 0 picks the bank
      alloc[bank].sector[0] = 1'(bank);
    end
  end

  // Merges name the owner of a line, as the bank's tag does
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [MSHR_IDX_W-1:0] mshr;
      mshr = MSHR_IDX_W'(i_merge_raw[bank].mshr);
      merge[bank] = i_merge_raw[bank];
      merge[bank].mshr = MSHR_W'(mshr);
      merge[bank].set = owner_sector_r[mshr][SET_W-1:1];
      merge[bank].way = owner_way_r[mshr];
      merge_valid[bank] = i_merge_offer[bank] && owner_r[mshr]
          && owner_sector_r[mshr][0] == 1'(bank);
    end
  end

  // Tag updates: one at a time per bank, done some cycles after the grant
  logic [BANKS-1:0]                 tag_pend_r;
  logic [BANKS-1:0][MSHR_IDX_W-1:0] tag_mshr_r;

  assign tagop_ready = i_tagop_ready & ~tag_pend_r;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      tagop_done[bank] = tag_pend_r[bank] && i_tagop_done_offer[bank];
      tagop_done_mshr[bank] = tag_mshr_r[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_pend_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (tagop_valid[bank] && tagop_ready[bank]) begin
          tag_pend_r[bank] <= 1'b1;
          tag_mshr_r[bank] <= MSHR_IDX_W'(tagop[bank].mshr);
        end else if (tagop_done[bank]) begin
          tag_pend_r[bank] <= 1'b0;
        end
      end
    end
  end

  // Fill writes land some cycles after they are taken, one lane per port
  logic [PORTS-1:0]                 fill_pend_r;
  logic [PORTS-1:0][MSHR_IDX_W-1:0] fill_mshr_r;
  logic [PORTS-1:0]                 fill_wr_ready;

  assign fill_wr_ready = i_fill_wr_ready & ~fill_pend_r;

  always_comb begin
    landed_valid = '0;
    landed_mshr  = '0;
    for (int port = 0; port < PORTS; port++) begin
      logic [1:0] lane;
      lane = {1'(port), i_landed_half[port]};
      landed_valid[lane] = fill_pend_r[port] && i_landed_offer[port];
      landed_mshr[lane] = fill_mshr_r[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_pend_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (fill_wr_valid[port] && fill_wr_ready[port]) begin
          fill_pend_r[port] <= 1'b1;
          fill_mshr_r[port] <= MSHR_IDX_W'(fill_wr[port].mshr);
        end else if (i_landed_offer[port]) begin
          fill_pend_r[port] <= 1'b0;
        end
      end
    end
  end

  // Line owners
  always_comb begin
    owner_clear = '0;
    owner_set   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (landed_valid[lane]) begin
        owner_clear[landed_mshr[lane]] = 1'b1;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (tagop_done[bank]) begin
        owner_clear[tagop_done_mshr[bank]] = 1'b1;
      end
      if (alloc_valid[bank] && !alloc[bank].bypass) begin
        owner_set[alloc_mshr[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= '0;
    end else begin
      owner_r <= (owner_r & ~owner_clear) | owner_set;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_valid[bank] && !alloc[bank].bypass) begin
        owner_sector_r[alloc_mshr[bank]] <= alloc[bank].sector;
        owner_way_r[alloc_mshr[bank]] <= alloc[bank].way;
      end
    end
  end

  // ROB slots linked to an MSHR and not yet replayed
  logic [ROB_ENTRIES-1:0] slot_busy_r;
  logic [ROB_ENTRIES-1:0] slot_link;
  logic [ROB_ENTRIES-1:0] slot_replay;
  logic [      PORTS-1:0] fill_fire;

  always_comb begin
    slot_link   = '0;
    slot_replay = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_valid[bank]) begin
        slot_link[alloc[bank].rob_slot] = 1'b1;
      end
      if (merge_valid[bank] && merge_ok[bank]) begin
        slot_link[merge[bank].rob_slot] = 1'b1;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      fill_fire[port] = fill_valid[port] && i_fill_ready[port];
      if (fill_fire[port]) begin
        slot_replay[fill[port].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      slot_busy_r <= (slot_busy_r & ~slot_replay) | slot_link;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: each port's accepted reads are answered in order, a beat held
  // until taken, whatever has become of the MSHR since

  mem_read_t [PORTS-1:0][MEM_DEPTH-1:0] mem_r;
  logic      [PORTS-1:0][    MEM_W-1:0] mem_head_r;
  logic      [PORTS-1:0][      MEM_W:0] mem_count_r;
  logic      [PORTS-1:0]                ar_fire;
  logic      [PORTS-1:0]                r_fire;
  logic      [PORTS-1:0]                arready;
  logic      [PORTS-1:0]                rvalid_r;

  mem_read_t [PORTS-1:0]                r_beat;
  logic      [PORTS-1:0]                mem_push;
  logic      [PORTS-1:0]                mem_pop;

  for (genvar port = 0; port < PORTS; port++) begin : g_mem
    mem_read_t head;

    assign head = mem_r[port][mem_head_r[port]];
    assign arready[port] = i_arready[port];
    assign ar_fire[port] = arvalid[port] && arready[port];
    assign r_fire[port] = rvalid[port] && rready[port];
    assign rid[port] = r_beat[port].id;
    assign rdata[port] = READ_DATA_W'(r_beat[port].data);
    assign rresp[port] = r_beat[port].resp;

    // The free port's memory takes its reads and never answers them
    if (port == FREE_R_PORT) begin : g_free
      assign mem_push[port] = 1'b0;
      assign mem_pop[port]  = 1'b0;
      assign rvalid[port]   = i_free_rvalid;
      assign r_beat[port]   = '{id: i_free_rid, data: i_free_rdata_raw, resp: i_free_rresp};
    end else begin : g_answer
      assign mem_push[port] = ar_fire[port];
      assign mem_pop[port]  = r_fire[port];
      assign rvalid[port]   = mem_count_r[port] != '0 && (rvalid_r[port] || i_r_offer[port]);
      assign r_beat[port]   = head;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mem_head_r[port]  <= '0;
        mem_count_r[port] <= '0;
        rvalid_r[port]    <= 1'b0;
      end else begin
        mem_head_r[port] <= mem_head_r[port] + MEM_W'(mem_pop[port]);
        mem_count_r[port] <= mem_count_r[port] + (MEM_W + 1)'(mem_push[port])
            - (MEM_W + 1)'(mem_pop[port]);
        rvalid_r[port] <= rvalid[port] && !rready[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (mem_push[port]) begin
        mem_r[port][mem_head_r[port]+MEM_W'(mem_count_r[port])] <= '{
            id: arid[port],
            data: i_rdata_raw[port],
            resp: i_rresp[port]
        };
      end
    end
  end

  // IDs the memory holds
  function automatic logic id_held(input logic [READ_ID_W-1:0] id);
    logic held;
    held = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      for (int entry = 0; entry < MEM_DEPTH; entry++) begin
        if ({1'b0, MEM_W'(MEM_W'(entry) - mem_head_r[port])} < mem_count_r[port]
            && mem_r[port][entry].id == id) begin
          held = 1'b1;
        end
      end
    end
    return held;
  endfunction

  logic [PORTS-1:0] ar_id_held;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      ar_id_held[port] = id_held(arid[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // Answer of each MSHR, as the memory gave it or as the watchdog made it

  logic    [MSHRS-1:0]               answer_set;
  rd_err_e [MSHRS-1:0]               answer_err;
  logic    [MSHRS-1:0][SECTOR_W-1:0] answer_data;
  rd_err_e [MSHRS-1:0]               answer_err_r;
  logic    [MSHRS-1:0][SECTOR_W-1:0] answer_data_r;

  function automatic rd_err_e resp_err(input logic [1:0] resp);
    case (resp)
      AXI_RESP_SLVERR: return RD_SLVERR;
      AXI_RESP_DECERR: return RD_DECERR;
      default: return RD_OK;
    endcase
  endfunction

  // Beats taken off R and not yet out of the port's skid buffer, in order
  logic      [PORTS-1:0][           1:0] rx_count_r;
  mem_read_t [PORTS-1:0][           1:0] rx_q_r;
  mem_read_t [PORTS-1:0]                 rx_beat;
  logic      [PORTS-1:0]                 rx_accept;
  logic      [PORTS-1:0][MSHR_IDX_W-1:0] rx_mshr;

  always_comb begin
    answer_set  = '0;
    answer_err  = answer_err_r;
    answer_data = answer_data_r;
    for (int port = 0; port < PORTS; port++) begin
      rx_beat[port] = rx_q_r[port][0];
      if (rx_accept[port]) begin
        answer_set[rx_mshr[port]]  = 1'b1;
        answer_err[rx_mshr[port]]  = resp_err(rx_beat[port].resp);
        answer_data[rx_mshr[port]] = SECTOR_W'(rx_beat[port].data);
      end
      if (u_dut.timeout_push[port]) begin
        answer_set[u_dut.timeout_mshr[port]]  = 1'b1;
        answer_err[u_dut.timeout_mshr[port]]  = RD_TIMEOUT;
        answer_data[u_dut.timeout_mshr[port]] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    answer_err_r  <= answer_err;
    answer_data_r <= answer_data;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_rx
    logic rx_pop;
    assign rx_pop = u_dut.g_port[port].u_port.rx_pop;
    assign rx_accept[port] = u_dut.g_port[port].u_port.rx_accept;
    assign rx_mshr[port] = MSHR_IDX_W'(u_dut.g_port[port].u_port.rx_mshr);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rx_count_r[port] <= '0;
      end else begin
        rx_count_r[port] <= rx_count_r[port] + 2'(r_fire[port]) - 2'(rx_pop);
      end
      if (rx_pop) begin
        rx_q_r[port][0] <= rx_q_r[port][1];
      end
      if (r_fire[port]) begin
        rx_q_r[port][1'(rx_count_r[port]-2'(rx_pop))] <= r_beat[port];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The tracked ROB slot and the MSHR it waits on

  logic                  track_linked_r;
  logic [MSHR_IDX_W-1:0] track_mshr_r;
  logic                  track_link;
  logic [MSHR_IDX_W-1:0] track_link_mshr;
  logic [     PORTS-1:0] track_replay;

  always_comb begin
    track_link = 1'b0;
    track_link_mshr = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_valid[bank] && alloc[bank].rob_slot == i_track_slot) begin
        track_link = 1'b1;
        track_link_mshr = alloc_mshr[bank];
      end
      if (merge_valid[bank] && merge_ok[bank] && merge[bank].rob_slot == i_track_slot) begin
        track_link = 1'b1;
        track_link_mshr = MSHR_IDX_W'(merge[bank].mshr);
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      track_replay[port] = fill_fire[port] && fill[port].slot == i_track_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_linked_r <= 1'b0;
    end else if (track_link) begin
      track_linked_r <= 1'b1;
      track_mshr_r   <= track_link_mshr;
    end else if (track_replay != '0) begin
      track_linked_r <= 1'b0;
    end
  end

  // Cycles since each MSHR's last allocation (the only way into M_WAIT), the
  // last load of its read into the AR register or its AR handshake
  logic [MSHRS-1:0][4:0] wait_age_r;
  logic [MSHRS-1:0]      allocated;
  logic [MSHRS-1:0]      restarted;

  always_comb begin
    allocated = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (alloc_valid[bank]) begin
        allocated[alloc_mshr[bank]] = 1'b1;
      end
    end
    restarted = allocated;
    for (int port = 0; port < PORTS; port++) begin
      if (u_dut.ar_load[port]) begin
        restarted[MSHR_IDX_W'(u_dut.ar_pick[port])] = 1'b1;
      end
      if (u_dut.ar_accept[port]) begin
        restarted[MSHR_IDX_W'(u_dut.ar_mshr_r[port])] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_age_r <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (restarted[mshr]) begin
          wait_age_r[mshr] <= '0;
        end else if (wait_age_r[mshr] != '1) begin
          wait_age_r[mshr] <= wait_age_r[mshr] + 1'b1;
        end
      end
    end
  end

  // The age of each waiting read is the harness count and within the limit
  logic wait_ok;

  always_comb begin
    wait_ok = 1'b1;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (u_dut.state_r[mshr] == STATE_WAIT) begin
        wait_ok = wait_ok && u_dut.age_r[mshr] == WDOG_W'(wait_age_r[mshr])
            && u_dut.age_r[mshr] <= wdog[u_dut.port_r[mshr]];
      end
    end
  end

  // MSHRs whose refetch went straight into the AR register
  logic [MSHRS-1:0] direct_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (alloc_valid[bank]) begin
          direct_r[alloc_mshr[bank]] <= u_dut.direct_go[bank];
        end
      end
    end
  end

  logic [PORTS-1:0] refetch_answered;
  logic [PORTS-1:0] refetch_retired;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      refetch_answered[port] = fill_fire[port] && direct_r[u_dut.head_mshr[port]]
          && fill[port].err != RD_TIMEOUT;
      refetch_retired[port] = fill_fire[port] && direct_r[u_dut.head_mshr[port]]
          && fill[port].err == RD_TIMEOUT;
    end
  end

  // Answer records of each MSHR in this cycle, from R or from the watchdog,
  // and whether it had one since its allocation
  logic [MSHRS-1:0][1:0] records;
  logic [MSHRS-1:0]      answered_r;

  always_comb begin
    records = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (rx_accept[port]) begin
        records[rx_mshr[port]] = records[rx_mshr[port]] + 1'b1;
      end
      if (u_dut.timeout_push[port]) begin
        records[MSHR_IDX_W'(u_dut.timeout_mshr[port])] =
            records[MSHR_IDX_W'(u_dut.timeout_mshr[port])] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (allocated[mshr]) begin
          answered_r[mshr] <= 1'b0;
        end else if (records[mshr] != '0) begin
          answered_r[mshr] <= 1'b1;
        end
      end
    end
  end

  // A beat on one port with the ID of a waiting read of the other, in the
  // cycle the read's own port hands over a beat
  logic [PORTS-1:0] other_port_id;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [MSHR_IDX_W-1:0] mshr;
      mshr = MSHR_IDX_W'(rid[port]);
      other_port_id[port] = r_fire[port] && r_fire[1-port] && rid[port] == rid[1-port]
          && u_dut.state_r[mshr] == STATE_WAIT && u_dut.port_r[mshr] != 1'(port)
          && rid[port] >> MSHR_IDX_W == READ_ID_W'(u_dut.gen_r[mshr]);
    end
  end

  // MSHRs going free in this cycle
  logic [MSHRS-1:0] freeing;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      freeing[mshr] = u_dut.state_r[mshr] != STATE_FREE && u_dut.state_nxt[mshr] == STATE_FREE;
    end
  end

`ifdef FORMAL
  logic                       first_r = 1'b1;
  logic [ROB_SLOT_W-1:0]      track_slot_r;
  logic [     PORTS-1:0][3:0] wdog_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    track_slot_r <= i_track_slot;
    wdog_r <= i_wdog_raw;
  end

  // Interface contract
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_track_fixed : assume (i_track_slot == track_slot_r);
      m_wdog_fixed : assume (i_wdog_raw == wdog_r);
    end
    m_track_range : assume (int'(i_track_slot) < ROB_ENTRIES);
    if (i_rst_n && alloc_valid[0] && alloc_valid[1]) begin
      m_alloc_distinct : assume (alloc[0].rob_slot != alloc[1].rob_slot);
    end
    if (i_rst_n && merge_valid[0] && merge_valid[1]) begin
      m_merge_distinct : assume (merge[0].rob_slot != merge[1].rob_slot);
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port_contract
    always_comb begin
      m_wdog_range : assume (i_wdog_raw[port] != '0);
      if (i_rst_n) begin
        m_ar_room : assume (!i_arready[port] || int'(mem_count_r[port]) < MEM_DEPTH);
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_contract
    always_comb begin
      m_merge_range : assume (int'(i_merge_raw[bank].mshr) < MSHRS);
      if (i_rst_n && alloc_valid[bank]) begin
        m_alloc_slot :
        assume (int'(alloc[bank].rob_slot) < ROB_ENTRIES && !slot_busy_r[alloc[bank].rob_slot]);
      end
      if (i_rst_n && merge_valid[bank]) begin
        m_merge_slot :
        assume (int'(merge[bank].rob_slot) < ROB_ENTRIES && !slot_busy_r[merge[bank].rob_slot]
            && (!alloc_valid[0] || alloc[0].rob_slot != merge[bank].rob_slot)
            && (!alloc_valid[1] || alloc[1].rob_slot != merge[bank].rob_slot));
      end
    end

    for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_owner
      always_comb begin
        if (i_rst_n && alloc_valid[bank] && !alloc[bank].bypass && owner_r[mshr]) begin
          m_alloc_line :
          assume (owner_sector_r[mshr] != alloc[bank].sector
              && (owner_sector_r[mshr][SET_W-1:0] != alloc[bank].sector[SET_W-1:0]
                  || owner_way_r[mshr] != alloc[bank].way));
        end
      end
    end
  end

  // Properties
  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    always_comb begin
      if (i_rst_n && arvalid[port]) begin
        a_id_free : assert (!ar_id_held[port]);
      end
      if (i_rst_n && fill_fire[port] && fill[port].slot == i_track_slot) begin
        a_replay_once :
        assert (track_linked_r && fill[port].err == answer_err_r[track_mshr_r]
            && (fill[port].err == RD_TIMEOUT || fill[port].data == answer_data_r[track_mshr_r]));
      end
    end
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_mshr_check
    always_comb begin
      if (i_rst_n) begin
        if (u_dut.state_r[mshr] == STATE_WAIT) begin
          a_wait_bound : assert (int'(wait_age_r[mshr]) <= int'(wdog[u_dut.port_r[mshr]]));
        end
        if (owner_r[mshr]) begin
          a_owner_live :
          assert (u_dut.state_r[mshr] != STATE_FREE && !u_dut.bypass_r[mshr]
              && u_dut.sector_r[mshr] == owner_sector_r[mshr]
              && u_dut.way_r[mshr] == owner_way_r[mshr]);
        end
        if (freeing[mshr]) begin
          a_free_after_tag : assert (!owner_r[mshr] || owner_clear[mshr]);
          a_free_no_waiter : assert (!track_linked_r || track_mshr_r != mshr || track_replay != '0);
        end
      end
    end
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_answer_check
    always_comb begin
      if (i_rst_n && records[mshr] != '0) begin
        a_one_answer : assert (records[mshr] == 2'd1 && !answered_r[mshr]);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      if (track_link) begin
        a_link_free : assert (!track_linked_r || track_replay != '0);
      end
      h_wait : assert (wait_ok);
      h_link : assert (track_linked_r == slot_busy_r[i_track_slot]);
    end
  end

  always_comb begin
    c_replay_data : cover (i_rst_n && track_replay[1] && fill[1].err == RD_OK && track_linked_r);
    c_replay_timeout :
    cover (i_rst_n && track_replay != '0 && answer_err_r[track_mshr_r] == RD_TIMEOUT);
    c_late : cover (i_rst_n && err_valid && i_err_ready);
    c_merge :
    cover (i_rst_n && track_link && (merge_valid & merge_ok) != '0 && !alloc_valid[0]
        && !alloc_valid[1]);
    c_refetch_answered : cover (i_rst_n && refetch_answered != '0);
    c_refetch_retired : cover (i_rst_n && refetch_retired != '0);
    c_other_port_id : cover (i_rst_n && other_port_id != '0);
  end
`else
  for (genvar port = 0; port < PORTS; port++) begin : g_port_check
    a_id_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) arvalid[port] |-> !ar_id_held[port])
    else $error("nh_fv_mshr: port %0d presents ID %h while the memory holds it", port, arid[port]);

    a_replay_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_fire[port] && fill[port].slot == i_track_slot |-> track_linked_r
        && fill[port].err == answer_err_r[track_mshr_r]
        && (fill[port].err == RD_TIMEOUT || fill[port].data == answer_data_r[track_mshr_r]))
    else $error("nh_fv_mshr: slot %0d replayed without a link or with other data", i_track_slot);
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_mshr_check
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.state_r[mshr] == STATE_WAIT |-> int'(wait_age_r[mshr]) <= int'(wdog[u_dut.port_r[mshr]]))
    else $error("nh_fv_mshr: MSHR %0d waited %0d cycles", mshr, wait_age_r[mshr]);

    a_owner_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        owner_r[mshr] |-> u_dut.state_r[mshr] != STATE_FREE && !u_dut.bypass_r[mshr]
        && u_dut.sector_r[mshr] == owner_sector_r[mshr] && u_dut.way_r[mshr] == owner_way_r[mshr])
    else $error("nh_fv_mshr: MSHR %0d lost its line before the tag update", mshr);

    a_free_after_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        freeing[mshr] |-> !owner_r[mshr] || owner_clear[mshr])
    else $error("nh_fv_mshr: MSHR %0d freed before its tag update", mshr);

    a_free_no_waiter :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        freeing[mshr] && track_linked_r && track_mshr_r == mshr |-> track_replay != '0)
    else $error("nh_fv_mshr: MSHR %0d freed with slot %0d still waiting", mshr, i_track_slot);
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_answer_check
    a_one_answer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        records[mshr] != '0 |-> records[mshr] == 2'd1 && !answered_r[mshr])
    else $error("nh_fv_mshr: MSHR %0d took a second answer since its allocation", mshr);
  end

  a_link_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_link |-> !track_linked_r || track_replay != '0)
  else $error("nh_fv_mshr: slot %0d linked twice", i_track_slot);

  h_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_ok)
  else $error("nh_fv_mshr: an MSHR's age and its time in M_WAIT disagree");

  h_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_linked_r == slot_busy_r[i_track_slot])
  else $error("nh_fv_mshr: the followed slot's link and its busy flag disagree");

  // The rules a bench could break by mistake
  logic [BANKS-1:0] alloc_line_owned;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      alloc_line_owned[bank] = 1'b0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (owner_r[mshr] && (owner_sector_r[mshr] == alloc[bank].sector
            || (owner_sector_r[mshr][SET_W-1:0] == alloc[bank].sector[SET_W-1:0]
                && owner_way_r[mshr] == alloc[bank].way))) begin
          alloc_line_owned[bank] = 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_contract
    m_alloc_slot :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_valid[bank] |-> !slot_busy_r[alloc[bank].rob_slot])
    else $error("nh_fv_mshr_tb: bank %0d allocated with a busy ROB slot", bank);

    m_merge_slot :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_valid[bank] |-> !slot_busy_r[merge[bank].rob_slot])
    else $error("nh_fv_mshr_tb: bank %0d merged with a busy ROB slot", bank);

    m_alloc_line :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_valid[bank] && !alloc[bank].bypass |-> !alloc_line_owned[bank])
    else $error("nh_fv_mshr_tb: bank %0d allocated a line that is owned", bank);
  end
`endif

endmodule
