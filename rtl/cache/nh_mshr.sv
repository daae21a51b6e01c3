// 256 MSHRs for the row cache. Each holds one sector read: its line (or
// bypass), the waiters linked through their ROB slots, its port, generation
// and age. Reads issue on the read port with fewer reads outstanding, or on
// the other one while a port's AR is stuck, and answers (data, error or
// watchdog retirement) are replayed to every waiter. The tag update and hint
// record of a failed read go out from the MSHR itself, apart from the replay,
// so a failed read costs its port no more than a good one. An R beat answers a read
// only on the port the read was issued on, decided in the cycle R takes it,
// and the age starts again when the read is presented on AR and when AR takes
// it, so the watchdog's window can be seen at the ports. A prefetch hint's
// MSHR starts with no waiter and only fills its line, and when its read fails
// it writes one error record for the running prefetch command.
// State is in flops so that every MSHR ages and retires in parallel.
module nh_mshr
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    // Proofs run with fewer MSHRs, waiters and ROB slots. The names hide the
    // package's on purpose.
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_MSHRS = nh_pkg::NUM_MSHRS,
    parameter int MSHR_W = $clog2(NUM_MSHRS),
    parameter int MAX_WAITERS = nh_pkg::MAX_WAITERS,
    parameter int ROB_SLOTS = nh_pkg::ROB_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read ports (AR, R)
    output logic [NUM_READ_PORTS-1:0]                  o_m_rd_arvalid,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_arready,
    output logic [NUM_READ_PORTS-1:0][  READ_ID_W-1:0] o_m_rd_arid,
    output logic [NUM_READ_PORTS-1:0][     ADDR_W-1:0] o_m_rd_araddr,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_rvalid,
    output logic [NUM_READ_PORTS-1:0]                  o_m_rd_rready,
    input  logic [NUM_READ_PORTS-1:0][  READ_ID_W-1:0] i_m_rd_rid,
    input  logic [NUM_READ_PORTS-1:0][READ_DATA_W-1:0] i_m_rd_rdata,
    input  logic [NUM_READ_PORTS-1:0][            1:0] i_m_rd_rresp,
    input  logic [NUM_READ_PORTS-1:0]                  i_m_rd_rlast,

    input logic [NUM_READ_PORTS-1:0][WDOG_W-1:0] i_wdog_read,

    // Fill data and replays into the ROB
    output logic       [NUM_READ_PORTS-1:0] o_fill_valid,
    input  logic       [NUM_READ_PORTS-1:0] i_fill_ready,
    output rob_write_t [NUM_READ_PORTS-1:0] o_fill,

    // Allocation candidates, one per bank, and the allocations themselves
    output logic        [CACHE_BANKS-1:0]             o_alloc_ok,
    output logic        [CACHE_BANKS-1:0][MSHR_W-1:0] o_alloc_idx,
    input  logic        [CACHE_BANKS-1:0]             i_alloc_take,
    input  logic        [CACHE_BANKS-1:0]             i_alloc_valid,
    input  mshr_alloc_t [CACHE_BANKS-1:0]             i_alloc,

    // Refetches to put on AR under the bank's candidate, a cycle before their
    // allocation
    input logic [CACHE_BANKS-1:0]                    i_refetch_ahead,
    input logic [CACHE_BANKS-1:0][SECTOR_ADDR_W-1:0] i_refetch_ahead_sector,

    // Merges
    input  logic        [CACHE_BANKS-1:0] i_merge_valid,
    input  mshr_merge_t [CACHE_BANKS-1:0] i_merge,
    output logic        [CACHE_BANKS-1:0] o_merge_ok,

    // Error-fill tag updates
    output logic    [CACHE_BANKS-1:0]             o_tagop_valid,
    input  logic    [CACHE_BANKS-1:0]             i_tagop_ready,
    output tag_op_t [CACHE_BANKS-1:0]             o_tagop,
    input  logic    [CACHE_BANKS-1:0]             i_tagop_done,
    input  logic    [CACHE_BANKS-1:0][MSHR_W-1:0] i_tagop_done_mshr,

    // Fill data into the cache, and fills landed there
    output logic        [    NUM_READ_PORTS-1:0]             o_fill_wr_valid,
    input  logic        [    NUM_READ_PORTS-1:0]             i_fill_wr_ready,
    output fill_write_t [    NUM_READ_PORTS-1:0]             o_fill_wr,
    input  logic        [CACHE_BANKS*HALVES-1:0]             i_landed_valid,
    input  logic        [CACHE_BANKS*HALVES-1:0][MSHR_W-1:0] i_landed_mshr,

    // Prefetch hints: the running command, free MSHRs and hint MSHRs freed
    input  pf_ctx_t                i_pf_ctx,
    output logic    [    MSHR_W:0] o_free_count,
    output logic    [PF_END_W-1:0] o_hint_end,

    // Errors (late responses, counted, and failed hint reads)
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int PORTS = NUM_READ_PORTS;
  localparam int OUTSTANDING_W = $clog2(NUM_MSHRS + 1);

  typedef enum logic [2:0] {
    M_FREE,
    M_WAIT,  // read allocated, not answered
    M_PEND,  // retired by the watchdog, error record not yet queued
    M_DONE,  // answered, record queued for replay
    M_LAND,  // replayed, fill not yet written to the data RAM
    M_FIX    // failed and replayed, tag update not yet done
  } mshr_state_e;

  // ---------------------------------------------------------------------------
  // MSHR state

  mshr_state_e                                         state_r       [NUM_MSHRS];
  mshr_state_e                                         state_nxt     [NUM_MSHRS];
  logic        [    READ_GEN_W-1:0]                    gen_r         [NUM_MSHRS];
  logic        [    READ_GEN_W-1:0]                    gen_nxt       [NUM_MSHRS];
  logic        [        WDOG_W-1:0]                    age_r         [NUM_MSHRS];
  logic        [        WDOG_W-1:0]                    age_nxt       [NUM_MSHRS];
  logic        [     NUM_MSHRS-1:0]                    port_r;
  logic        [     NUM_MSHRS-1:0]                    port_nxt;
  logic        [     NUM_MSHRS-1:0]                    bypass_r;
  logic        [     NUM_MSHRS-1:0]                    bypass_nxt;
  logic        [ SECTOR_ADDR_W-1:0]                    sector_r      [NUM_MSHRS];
  logic        [ SECTOR_ADDR_W-1:0]                    sector_nxt    [NUM_MSHRS];
  logic        [         WAY_W-1:0]                    way_r         [NUM_MSHRS];
  logic        [         WAY_W-1:0]                    way_nxt       [NUM_MSHRS];
  rd_err_e                                             err_r         [NUM_MSHRS];
  rd_err_e                                             err_nxt       [NUM_MSHRS];
  logic        [     NUM_MSHRS-1:0]                    issue_r;
  logic        [     NUM_MSHRS-1:0]                    issue_nxt;
  logic        [     NUM_MSHRS-1:0]                    on_ar_r;
  logic        [     NUM_MSHRS-1:0]                    on_ar_nxt;
  logic        [     NUM_MSHRS-1:0]                    landed_r;
  logic        [     NUM_MSHRS-1:0]                    landed_nxt;
  logic        [     NUM_MSHRS-1:0]                    tag_done_r;
  logic        [     NUM_MSHRS-1:0]                    tag_done_nxt;
  logic        [     NUM_MSHRS-1:0]                    fix_rec_r;
  logic        [     NUM_MSHRS-1:0]                    fix_rec_nxt;
  logic        [     NUM_MSHRS-1:0]                    fix_tag_r;
  logic        [     NUM_MSHRS-1:0]                    fix_tag_nxt;
  logic        [     NUM_MSHRS-1:0]                    reserved_r;
  logic        [     NUM_MSHRS-1:0]                    reserved_nxt;
  logic        [     NUM_MSHRS-1:0]                    hint_r;
  logic        [     NUM_MSHRS-1:0]                    hint_nxt;
  logic        [    ROB_SLOT_W-1:0]                    head_r        [NUM_MSHRS];
  logic        [    ROB_SLOT_W-1:0]                    head_nxt      [NUM_MSHRS];
  logic        [    ROB_SLOT_W-1:0]                    tail_r        [NUM_MSHRS];
  logic        [    ROB_SLOT_W-1:0]                    tail_nxt      [NUM_MSHRS];
  logic        [WAITER_COUNT_W-1:0]                    count_r       [NUM_MSHRS];
  logic        [WAITER_COUNT_W-1:0]                    count_nxt     [NUM_MSHRS];
  logic        [    ROB_SLOT_W-1:0]                    link_r        [ROB_SLOTS];
  logic        [     NUM_MSHRS-1:0]                    free_vec;
  logic        [     NUM_MSHRS-1:0]                    wait_vec;
  logic        [     NUM_MSHRS-1:0]                    expired;
  logic        [     NUM_MSHRS-1:0]                    restart;
  logic        [     NUM_MSHRS-1:0]                    claimed;

  // ---------------------------------------------------------------------------
  // Per-port signals

  logic        [         PORTS-1:0][       MSHR_W-1:0] r_mshr;
  logic        [         PORTS-1:0]                    r_match;
  logic        [         PORTS-1:0]                    r_claim;
  rd_err_e     [         PORTS-1:0]                    r_err;
  logic        [         PORTS-1:0]                    late_want;
  logic        [         PORTS-1:0]                    late_grant;
  logic        [         PORTS-1:0]                    timeout_push;
  logic        [         PORTS-1:0][       MSHR_W-1:0] timeout_mshr;
  logic        [         PORTS-1:0]                    timeout_found;
  logic        [         PORTS-1:0]                    head_valid;
  logic        [         PORTS-1:0][       MSHR_W-1:0] head_mshr;
  logic        [         PORTS-1:0]                    head_merged;
  logic        [         PORTS-1:0]                    head_landed;
  logic        [         PORTS-1:0]                    head_fixed;
  logic        [         PORTS-1:0]                    head_pop;
  logic        [         PORTS-1:0]                    head_done;
  logic        [         PORTS-1:0]                    head_to_land;
  rd_err_e     [         PORTS-1:0]                    head_err;
  logic        [         PORTS-1:0]                    rec_want;
  logic        [         PORTS-1:0]                    rec_grant;
  logic        [         PORTS-1:0][      INDEX_W-1:0] rec_index;
  logic        [         PORTS-1:0]                    rec_valid_r;
  logic        [         PORTS-1:0][       MSHR_W-1:0] rec_mshr_r;
  logic        [   CACHE_BANKS-1:0]                    tagop_valid_r;
  logic        [   CACHE_BANKS-1:0][       MSHR_W-1:0] tagop_mshr_r;
  logic        [   CACHE_BANKS-1:0]                    tagop_load;
  logic        [   CACHE_BANKS-1:0]                    tagop_found;
  logic        [   CACHE_BANKS-1:0][       MSHR_W-1:0] tagop_pick;
  logic        [         PORTS-1:0]                    rec_load;
  logic        [         PORTS-1:0]                    rec_found;
  logic        [         PORTS-1:0][       MSHR_W-1:0] rec_pick;
  logic        [         PORTS-1:0]                    ar_load;
  logic        [         PORTS-1:0]                    ar_free;
  logic        [         PORTS-1:0]                    direct_valid;
  logic        [         PORTS-1:0][       MSHR_W-1:0] direct_mshr;
  logic        [         PORTS-1:0][SECTOR_ADDR_W-1:0] direct_sector;
  logic        [   CACHE_BANKS-1:0]                    direct_go;
  logic        [         PORTS-1:0][       MSHR_W-1:0] ar_pick;
  logic        [         PORTS-1:0]                    ar_pick_found;
  logic        [         PORTS-1:0][       MSHR_W-1:0] ar_mshr_r;
  logic        [         PORTS-1:0]                    ar_accept;
  logic        [         PORTS-1:0][       MSHR_W-1:0] ar_ptr_r;
  logic        [         PORTS-1:0][OUTSTANDING_W-1:0] outstanding_r;

  // ---------------------------------------------------------------------------
  // Allocation candidates, taken in rotation from the free vector

  logic        [   CACHE_BANKS-1:0]                    cand_valid;
  logic        [   CACHE_BANKS-1:0][       MSHR_W-1:0] cand_idx;

  always_comb begin
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      free_vec[mshr] = state_r[mshr] == M_FREE && !reserved_r[mshr] && !on_ar_r[mshr];
    end
  end

  nh_mshr_candidates #(
      .NUM_MSHRS(NUM_MSHRS),
      .MSHR_W   (MSHR_W)
  ) u_candidates (
      .i_clk,
      .i_rst_n,
      .i_free (free_vec),
      .i_take (i_alloc_take),
      .o_valid(cand_valid),
      .o_idx  (cand_idx)
  );

  assign o_alloc_idx = cand_idx;

  // Port choice: fewer reads outstanding, ties to port 0, and two allocations
  // in one cycle take one port each. While one port alone is marked blocked,
  // every new read goes to the other.
  logic [CACHE_BANKS-1:0] alloc_port;
  logic                   fewer_port;
  logic [      PORTS-1:0] ar_blocked;
  logic                   steer;

  assign fewer_port = outstanding_r[1] < outstanding_r[0];
  assign steer = ar_blocked[0] != ar_blocked[1];
  assign alloc_port[0] = steer ? ar_blocked[0] : fewer_port;
  assign alloc_port[1] = steer ? ar_blocked[0] : (i_alloc_valid[0] ? !fewer_port : fewer_port);

  // Refetches loaded straight into AR, in their allocation cycle or a cycle
  // ahead of it
  logic [CACHE_BANKS-1:0] ahead_go;
  logic [CACHE_BANKS-1:0] ahead_on_ar;
  logic [CACHE_BANKS-1:0] ahead_port;

  nh_mshr_direct #(
      .MSHR_W(MSHR_W)
  ) u_direct (
      .i_clk,
      .i_rst_n,
      .i_alloc_valid         (i_alloc_valid),
      .i_alloc               (i_alloc),
      .i_refetch_ahead       (i_refetch_ahead),
      .i_refetch_ahead_sector(i_refetch_ahead_sector),
      .i_cand_idx            (cand_idx),
      .i_alloc_port          (alloc_port),
      .i_ar_free             (ar_free),
      .o_direct_valid        (direct_valid),
      .o_direct_mshr         (direct_mshr),
      .o_direct_sector       (direct_sector),
      .o_direct_go           (direct_go),
      .o_ahead_go            (ahead_go),
      .o_ahead_on_ar         (ahead_on_ar),
      .o_ahead_port          (ahead_port)
  );

  // AR queue room. Candidates are offered only while every port that can
  // get the next reads has fewer than AR_QUEUE_READS waiting for AR, so that
  // no read ages out in a queue that its AR drains at one read a cycle. A
  // refetch put on AR ahead is allocated in the next cycle whatever the room.
  logic [PORTS-1:0] ar_room_r;
  logic             ar_room;

  assign ar_room = steer ? ar_room_r[ar_blocked[0]] : &ar_room_r;

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_alloc_ok
    assign o_alloc_ok[bank] = cand_valid[bank] && (ar_room || ahead_on_ar[bank]);
  end

  // ---------------------------------------------------------------------------
  // Merges: accepted while the MSHR still waits for, or holds, its data and
  // still owns that set and way. A hint's MSHR takes merges only while it
  // waits for its answer. From the cycle after, a merge goes round again and
  // hits once the fill has landed, or misses after an error fill.

  logic [CACHE_BANKS-1:0] merge_accept;
  logic [CACHE_BANKS-1:0] merge_link;

  always_comb begin
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      logic [MSHR_W-1:0] mshr;
      logic              live;
      mshr = i_merge[bank].mshr;
      live = state_r[mshr] == M_WAIT || (!hint_r[mshr] && (state_r[mshr] == M_PEND
          || (state_r[mshr] == M_DONE && (err_r[mshr] == RD_OK || !tag_done_r[mshr]))));
      o_merge_ok[bank] = live && !bypass_r[mshr]
          && sector_r[mshr][SET_W-1:0] == {i_merge[bank].set, 1'(bank)}
          && way_r[mshr] == i_merge[bank].way && int'(count_r[mshr]) < MAX_WAITERS;
      merge_accept[bank] = i_merge_valid[bank] && o_merge_ok[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog: every waiting read ages, and all expired reads retire at once.
  // A read presented on AR, taken by AR or answered in the cycle it expires
  // stays, so that what the ports show decides its fate.

  always_comb begin
    restart = '0;
    claimed = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (ar_load[port]) begin
        restart[ar_pick[port]] = 1'b1;
      end
      if (ar_accept[port]) begin
        restart[ar_mshr_r[port]] = 1'b1;
      end
      if (r_claim[port]) begin
        claimed[r_mshr[port]] = 1'b1;
      end
    end
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      wait_vec[mshr] = state_r[mshr] == M_WAIT;
      expired[mshr]  = wait_vec[mshr] && age_r[mshr] >= i_wdog_read[port_r[mshr]];
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [    NUM_MSHRS-1:0] pend_vec;
    logic [    NUM_MSHRS-1:0] issue_vec;
    logic [    NUM_MSHRS-1:0] issue_upper;
    logic                     upper_found;
    logic [       MSHR_W-1:0] upper_idx;
    logic                     lower_found;
    logic [       MSHR_W-1:0] lower_idx;
    logic [    NUM_MSHRS-1:0] busy_vec;
    logic [OUTSTANDING_W-1:0] busy_count;
    logic [OUTSTANDING_W-1:0] issue_count;

    always_comb begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        pend_vec[mshr] = state_r[mshr] == M_PEND && port_r[mshr] == 1'(port);
        issue_vec[mshr] = issue_r[mshr] && port_r[mshr] == 1'(port);
        issue_upper[mshr] = issue_vec[mshr] && mshr >= int'(ar_ptr_r[port]);
        busy_vec[mshr] = state_r[mshr] != M_FREE && port_r[mshr] == 1'(port);
      end
    end

    // Retired reads wait here for their error record
    nh_find_first #(
        .N(NUM_MSHRS)
    ) u_timeout_pick (
        .i_vec   (pend_vec),
        .o_found (timeout_found[port]),
        .o_idx   (timeout_mshr[port]),
        .o_onehot()
    );

    // Next read for AR, in rotation
    nh_find_first #(
        .N(NUM_MSHRS)
    ) u_issue_upper (
        .i_vec   (issue_upper),
        .o_found (upper_found),
        .o_idx   (upper_idx),
        .o_onehot()
    );

    nh_find_first #(
        .N(NUM_MSHRS)
    ) u_issue_any (
        .i_vec   (issue_vec),
        .o_found (lower_found),
        .o_idx   (lower_idx),
        .o_onehot()
    );

    assign ar_pick_found[port] = upper_found || lower_found;
    assign ar_pick[port] = upper_found ? upper_idx : lower_idx;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ar_ptr_r[port] <= '0;
      end else if (ar_load[port]) begin
        ar_ptr_r[port] <= ar_pick[port] + 1'b1;
      end
    end

    // Reads outstanding on the port, one cycle old
    nh_popcount #(
        .N(NUM_MSHRS)
    ) u_outstanding (
        .i_vec  (busy_vec),
        .o_count(busy_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        outstanding_r[port] <= '0;
      end else begin
        outstanding_r[port] <= busy_count;
      end
    end

    // Reads waiting for AR, one cycle old
    nh_popcount #(
        .N(NUM_MSHRS)
    ) u_issue_count (
        .i_vec  (issue_vec),
        .o_count(issue_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ar_room_r[port] <= 1'b1;
      end else begin
        ar_room_r[port] <= int'(issue_count) < AR_QUEUE_READS;
      end
    end

    // Hint error records waiting on this port, one held for the error port
    logic [NUM_MSHRS-1:0] rec_vec;

    always_comb begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        rec_vec[mshr] = fix_rec_r[mshr] && port_r[mshr] == 1'(port);
      end
    end

    nh_find_first #(
        .N(NUM_MSHRS)
    ) u_rec_pick (
        .i_vec   (rec_vec),
        .o_found (rec_found[port]),
        .o_idx   (rec_pick[port]),
        .o_onehot()
    );

    assign rec_load[port] = !rec_valid_r[port] || rec_grant[port];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rec_valid_r[port] <= 1'b0;
      end else if (rec_load[port]) begin
        rec_valid_r[port] <= rec_found[port];
      end
    end

    always_ff @(posedge i_clk) begin
      if (rec_load[port]) begin
        rec_mshr_r[port] <= rec_pick[port];
      end
    end

    assign rec_want[port] = rec_valid_r[port];
    assign rec_index[port] = INDEX_W'({sector_r[rec_mshr_r[port]], SECTOR_OFFSET_W'(0)});

    // The head answer's MSHR, with merges, landings and tag updates of this
    // cycle
    always_comb begin
      head_merged[port] = 1'b0;
      for (int bank = 0; bank < CACHE_BANKS; bank++) begin
        if (merge_accept[bank] && i_merge[bank].mshr == head_mshr[port]) begin
          head_merged[port] = 1'b1;
        end
      end
      head_landed[port] = landed_r[head_mshr[port]];
      for (int lane = 0; lane < CACHE_BANKS * HALVES; lane++) begin
        if (i_landed_valid[lane] && i_landed_mshr[lane] == head_mshr[port]) begin
          head_landed[port] = 1'b1;
        end
      end
      head_fixed[port] = bypass_r[head_mshr[port]] || tag_done_r[head_mshr[port]];
      for (int bank = 0; bank < CACHE_BANKS; bank++) begin
        if (i_tagop_done[bank] && i_tagop_done_mshr[bank] == head_mshr[port]) begin
          head_fixed[port] = 1'b1;
        end
      end
    end

    // A beat answers a waiting read of this port under the read's generation.
    // Any other beat is a late response, on the other port too.
    assign r_mshr[port] = i_m_rd_rid[port][MSHR_W-1:0];
    assign r_match[port] = wait_vec[r_mshr[port]] && port_r[r_mshr[port]] == 1'(port)
        && gen_r[r_mshr[port]] == i_m_rd_rid[port][READ_ID_W-1:MSHR_W];
    assign r_claim[port] = i_m_rd_rvalid[port] && o_m_rd_rready[port] && r_match[port];

    nh_mshr_port u_port (
        .i_clk,
        .i_rst_n,
        .o_arvalid      (o_m_rd_arvalid[port]),
        .i_arready      (i_m_rd_arready[port]),
        .o_arid         (o_m_rd_arid[port]),
        .o_araddr       (o_m_rd_araddr[port]),
        .i_pick_found   (ar_pick_found[port]),
        .i_pick_mshr    (ar_pick[port]),
        .i_pick_id      ({gen_r[ar_pick[port]], ar_pick[port]}),
        .i_pick_addr    ({sector_r[ar_pick[port]], SECTOR_OFFSET_W'(0)}),
        .o_ar_load      (ar_load[port]),
        .o_ar_free      (ar_free[port]),
        .i_direct_valid (direct_valid[port]),
        .i_direct_mshr  (direct_mshr[port]),
        .i_direct_id    ({gen_r[direct_mshr[port]], direct_mshr[port]}),
        .i_direct_addr  ({direct_sector[port], SECTOR_OFFSET_W'(0)}),
        .o_ar_accept    (ar_accept[port]),
        .o_ar_mshr      (ar_mshr_r[port]),
        .o_ar_blocked   (ar_blocked[port]),
        .i_rvalid       (i_m_rd_rvalid[port]),
        .o_rready       (o_m_rd_rready[port]),
        .i_rmshr        (r_mshr[port]),
        .i_rdata        (i_m_rd_rdata[port]),
        .i_rresp        (i_m_rd_rresp[port]),
        .i_rlast        (i_m_rd_rlast[port]),
        .i_rmatch       (r_match[port]),
        .o_rerr         (r_err[port]),
        .i_timeout_found(timeout_found[port]),
        .i_timeout_mshr (timeout_mshr[port]),
        .o_timeout_push (timeout_push[port]),
        .o_late_want    (late_want[port]),
        .i_late_grant   (late_grant[port]),
        .o_head_valid   (head_valid[port]),
        .o_head_mshr    (head_mshr[port]),
        .o_head_err     (head_err[port]),
        .i_head_count   (count_r[head_mshr[port]]),
        .i_head_slot    (head_r[head_mshr[port]]),
        .i_head_bypass  (bypass_r[head_mshr[port]]),
        .i_head_set     (sector_r[head_mshr[port]][SET_W-1:0]),
        .i_head_way     (way_r[head_mshr[port]]),
        .i_head_landed  (head_landed[port]),
        .i_head_merged  (head_merged[port]),
        .o_head_pop     (head_pop[port]),
        .o_head_done    (head_done[port]),
        .o_head_to_land (head_to_land[port]),
        .o_fill_wr_valid(o_fill_wr_valid[port]),
        .i_fill_wr_ready(i_fill_wr_ready[port]),
        .o_fill_wr      (o_fill_wr[port]),
        .o_fill_valid   (o_fill_valid[port]),
        .i_fill_ready   (i_fill_ready[port]),
        .o_fill         (o_fill[port])
    );

`ifndef SYNTHESIS
    a_head_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_valid[port] |-> state_r[head_mshr[port]] == M_DONE)
    else $error("nh_mshr: replay record for an MSHR not answered");
`endif
  end

  // Tag updates of failed reads, one held for each bank. The pick is
  // registered and its flag cleared as it is loaded, so a held update is never
  // picked again.
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_tagop
    logic [NUM_MSHRS-1:0] fix_vec;

    always_comb begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        fix_vec[mshr] = fix_tag_r[mshr] && sector_r[mshr][0] == 1'(bank);
      end
    end

    nh_find_first #(
        .N(NUM_MSHRS)
    ) u_tagop_pick (
        .i_vec   (fix_vec),
        .o_found (tagop_found[bank]),
        .o_idx   (tagop_pick[bank]),
        .o_onehot()
    );

    assign tagop_load[bank] = !tagop_valid_r[bank] || i_tagop_ready[bank];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tagop_valid_r[bank] <= 1'b0;
      end else if (tagop_load[bank]) begin
        tagop_valid_r[bank] <= tagop_found[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      if (tagop_load[bank]) begin
        tagop_mshr_r[bank] <= tagop_pick[bank];
      end
    end

    assign o_tagop_valid[bank] = tagop_valid_r[bank];
    assign o_tagop[bank].mshr = tagop_mshr_r[bank];
    assign o_tagop[bank].set = sector_r[tagop_mshr_r[bank]][SET_W-1:1];
    assign o_tagop[bank].way = way_r[tagop_mshr_r[bank]];
  end

  // ---------------------------------------------------------------------------
  // Hint side: free count, end notices and the error port

  // Hint MSHRs freed: straight from their replay, when the fill lands after
  // it, or when the tag update of a failed read is done after it
  localparam int FREE_LANES = PORTS + CACHE_BANKS * HALVES + CACHE_BANKS;

  logic    [FREE_LANES-1:0] hint_free;
  rd_err_e [     PORTS-1:0] rec_err;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      rec_err[port] = err_r[rec_mshr_r[port]];
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      hint_free[port] = head_done[port] && !head_to_land[port] && hint_r[head_mshr[port]]
          && (head_err[port] == RD_OK || head_fixed[port]);
    end
    for (int lane = 0; lane < CACHE_BANKS * HALVES; lane++) begin
      hint_free[PORTS+lane] = i_landed_valid[lane] && state_r[i_landed_mshr[lane]] == M_LAND
          && hint_r[i_landed_mshr[lane]];
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      hint_free[PORTS+CACHE_BANKS*HALVES+bank] = i_tagop_done[bank]
          && state_r[i_tagop_done_mshr[bank]] == M_FIX && hint_r[i_tagop_done_mshr[bank]];
    end
  end

  nh_mshr_hint #(
      .NUM_MSHRS (NUM_MSHRS),
      .MSHR_W    (MSHR_W),
      .FREE_LANES(FREE_LANES)
  ) u_hint (
      .i_clk,
      .i_rst_n,
      .i_free      (free_vec),
      .o_free_count,
      .i_hint_free (hint_free),
      .o_hint_end,
      .i_late      (late_want),
      .o_late_grant(late_grant),
      .i_rec_want  (rec_want),
      .o_rec_grant (rec_grant),
      .i_rec_err   (rec_err),
      .i_rec_index (rec_index),
      .i_pf_ctx,
      .o_err_valid,
      .i_err_ready,
      .o_err_event
  );

  // ---------------------------------------------------------------------------
  // Next state of every MSHR

  always_comb begin
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      state_nxt[mshr] = state_r[mshr];
      gen_nxt[mshr] = gen_r[mshr];
      age_nxt[mshr] = age_r[mshr];
      port_nxt[mshr] = port_r[mshr];
      bypass_nxt[mshr] = bypass_r[mshr];
      sector_nxt[mshr] = sector_r[mshr];
      way_nxt[mshr] = way_r[mshr];
      err_nxt[mshr] = err_r[mshr];
      issue_nxt[mshr] = issue_r[mshr];
      on_ar_nxt[mshr] = on_ar_r[mshr];
      landed_nxt[mshr] = landed_r[mshr];
      tag_done_nxt[mshr] = tag_done_r[mshr];
      fix_rec_nxt[mshr] = fix_rec_r[mshr];
      fix_tag_nxt[mshr] = fix_tag_r[mshr];
      reserved_nxt[mshr] = reserved_r[mshr];
      hint_nxt[mshr] = hint_r[mshr];
      head_nxt[mshr] = head_r[mshr];
      tail_nxt[mshr] = tail_r[mshr];
      count_nxt[mshr] = count_r[mshr];

      // Aging saturates at the top
      if (restart[mshr]) begin
        age_nxt[mshr] = '0;
      end else if (wait_vec[mshr] && age_r[mshr] != '1) begin
        age_nxt[mshr] = age_r[mshr] + 1'b1;
      end

      // Retirement
      if (expired[mshr] && !restart[mshr] && !claimed[mshr]) begin
        state_nxt[mshr] = M_PEND;
        gen_nxt[mshr]   = gen_r[mshr] + 1'b1;
        issue_nxt[mshr] = 1'b0;
      end
    end

    // Candidates taken by a decision are reserved until their allocation
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (i_alloc_take[bank]) begin
        reserved_nxt[cand_idx[bank]] = 1'b1;
      end
    end

    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (i_alloc_valid[bank]) begin
        state_nxt[i_alloc[bank].mshr] = M_WAIT;
        age_nxt[i_alloc[bank].mshr] = '0;
        port_nxt[i_alloc[bank].mshr] = ahead_on_ar[bank] ? ahead_port[bank] : alloc_port[bank];
        bypass_nxt[i_alloc[bank].mshr] = i_alloc[bank].bypass;
        sector_nxt[i_alloc[bank].mshr] = i_alloc[bank].sector;
        way_nxt[i_alloc[bank].mshr] = i_alloc[bank].way;
        err_nxt[i_alloc[bank].mshr] = RD_OK;
        issue_nxt[i_alloc[bank].mshr] = !direct_go[bank] && !ahead_on_ar[bank];
        on_ar_nxt[i_alloc[bank].mshr] = direct_go[bank] || ahead_on_ar[bank];
        landed_nxt[i_alloc[bank].mshr] = 1'b0;
        tag_done_nxt[i_alloc[bank].mshr] = 1'b0;
        fix_rec_nxt[i_alloc[bank].mshr] = 1'b0;
        fix_tag_nxt[i_alloc[bank].mshr] = 1'b0;
        reserved_nxt[i_alloc[bank].mshr] = 1'b0;
        hint_nxt[i_alloc[bank].mshr] = i_alloc[bank].hint;
        head_nxt[i_alloc[bank].mshr] = i_alloc[bank].rob_slot;
        tail_nxt[i_alloc[bank].mshr] = i_alloc[bank].rob_slot;
        count_nxt[i_alloc[bank].mshr] = i_alloc[bank].hint ? '0 : WAITER_COUNT_W'(1);
      end
    end

    // A refetch put on AR ahead keeps its MSHR off the free vector until the
    // allocation
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (ahead_go[bank]) begin
        on_ar_nxt[cand_idx[bank]] = 1'b1;
      end
    end

    for (int port = 0; port < PORTS; port++) begin
      // AR
      if (ar_load[port]) begin
        issue_nxt[ar_pick[port]] = 1'b0;
        on_ar_nxt[ar_pick[port]] = 1'b1;
      end
      if (ar_accept[port] && !(ar_load[port] && ar_pick[port] == ar_mshr_r[port])) begin
        on_ar_nxt[ar_mshr_r[port]] = 1'b0;
      end

      // Answers. A failed one starts its hint record, or else its tag update.
      if (r_claim[port]) begin
        state_nxt[r_mshr[port]] = M_DONE;
        err_nxt[r_mshr[port]]   = r_err[port];
        issue_nxt[r_mshr[port]] = 1'b0;
        if (r_err[port] != RD_OK) begin
          fix_rec_nxt[r_mshr[port]] = hint_r[r_mshr[port]];
          fix_tag_nxt[r_mshr[port]] = !hint_r[r_mshr[port]] && !bypass_r[r_mshr[port]];
        end
      end
      if (timeout_push[port]) begin
        state_nxt[timeout_mshr[port]]   = M_DONE;
        err_nxt[timeout_mshr[port]]     = RD_TIMEOUT;
        fix_rec_nxt[timeout_mshr[port]] = hint_r[timeout_mshr[port]];
        fix_tag_nxt[timeout_mshr[port]] = !hint_r[timeout_mshr[port]]
            && !bypass_r[timeout_mshr[port]];
      end

      // The hint record goes out ahead of the tag update, so that the MSHR
      // ends, and its end notice leaves, after its record
      if (rec_load[port] && rec_found[port]) begin
        fix_rec_nxt[rec_pick[port]] = 1'b0;
      end
      if (rec_grant[port]) begin
        fix_tag_nxt[rec_mshr_r[port]] = !bypass_r[rec_mshr_r[port]];
      end
    end

    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (tagop_load[bank] && tagop_found[bank]) begin
        fix_tag_nxt[tagop_pick[bank]] = 1'b0;
      end
    end

    // Waiter lists: one pop per port, one append per bank
    for (int port = 0; port < PORTS; port++) begin
      if (head_pop[port]) begin
        head_nxt[head_mshr[port]]  = link_r[head_r[head_mshr[port]]];
        count_nxt[head_mshr[port]] = count_r[head_mshr[port]] - 1'b1;
      end
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      merge_link[bank] = merge_accept[bank] && count_nxt[i_merge[bank].mshr] != '0;
      if (merge_accept[bank]) begin
        if (count_nxt[i_merge[bank].mshr] == '0) begin
          head_nxt[i_merge[bank].mshr] = i_merge[bank].rob_slot;
        end
        tail_nxt[i_merge[bank].mshr]  = i_merge[bank].rob_slot;
        count_nxt[i_merge[bank].mshr] = count_nxt[i_merge[bank].mshr] + 1'b1;
      end
    end

    // Fills landed and tag updates done
    for (int lane = 0; lane < CACHE_BANKS * HALVES; lane++) begin
      if (i_landed_valid[lane]) begin
        landed_nxt[i_landed_mshr[lane]] = 1'b1;
        if (state_r[i_landed_mshr[lane]] == M_LAND) begin
          state_nxt[i_landed_mshr[lane]] = M_FREE;
        end
      end
    end
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (i_tagop_done[bank]) begin
        tag_done_nxt[i_tagop_done_mshr[bank]] = 1'b1;
        if (state_r[i_tagop_done_mshr[bank]] == M_FIX) begin
          state_nxt[i_tagop_done_mshr[bank]] = M_FREE;
        end
      end
    end

    // Replay finished. A failed read whose tag update is not yet done waits
    // for it in M_FIX, where it takes no merge.
    for (int port = 0; port < PORTS; port++) begin
      if (head_done[port]) begin
        if (head_to_land[port]) begin
          state_nxt[head_mshr[port]] = M_LAND;
        end else if (head_err[port] != RD_OK && !head_fixed[port]) begin
          state_nxt[head_mshr[port]] = M_FIX;
        end else begin
          state_nxt[head_mshr[port]] = M_FREE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        state_r[mshr] <= M_FREE;
        gen_r[mshr]   <= '0;
        age_r[mshr]   <= '0;
        err_r[mshr]   <= RD_OK;
        count_r[mshr] <= '0;
      end
      port_r <= '0;
      bypass_r <= '0;
      issue_r <= '0;
      on_ar_r <= '0;
      landed_r <= '0;
      tag_done_r <= '0;
      fix_rec_r <= '0;
      fix_tag_r <= '0;
      reserved_r <= '0;
      hint_r <= '0;
    end else begin
      for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
        state_r[mshr] <= state_nxt[mshr];
        gen_r[mshr]   <= gen_nxt[mshr];
        age_r[mshr]   <= age_nxt[mshr];
        err_r[mshr]   <= err_nxt[mshr];
        count_r[mshr] <= count_nxt[mshr];
      end
      port_r <= port_nxt;
      bypass_r <= bypass_nxt;
      issue_r <= issue_nxt;
      on_ar_r <= on_ar_nxt;
      landed_r <= landed_nxt;
      tag_done_r <= tag_done_nxt;
      fix_rec_r <= fix_rec_nxt;
      fix_tag_r <= fix_tag_nxt;
      reserved_r <= reserved_nxt;
      hint_r <= hint_nxt;
    end
  end

  // Line, address and list pointers mean nothing while an MSHR is free
  always_ff @(posedge i_clk) begin
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      sector_r[mshr] <= sector_nxt[mshr];
      way_r[mshr] <= way_nxt[mshr];
      head_r[mshr] <= head_nxt[mshr];
      tail_r[mshr] <= tail_nxt[mshr];
    end
  end

  // Links through the ROB slots: an append writes the old tail's link. An
  // empty list has no tail, and a hint's list starts empty with a tail that
  // names some other read's slot, so its first append must not write there.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (merge_link[bank]) begin
        link_r[tail_r[i_merge[bank].mshr]] <= i_merge[bank].rob_slot;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_bank_checks
    // A refetch takes its candidate and allocates it in one cycle
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[bank] |-> state_r[i_alloc[bank].mshr] == M_FREE
        && (reserved_r[i_alloc[bank].mshr] || (i_alloc[bank].refetch && i_alloc_take[bank]
        && i_alloc[bank].mshr == cand_idx[bank])))
    else $error("nh_mshr: allocation of an MSHR that was not reserved");

    a_take_then_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_take[bank] && !(i_alloc_valid[bank] && i_alloc[bank].refetch)
        |=> i_alloc_valid[bank] && i_alloc[bank].mshr == $past(
        cand_idx[bank]
    ))
    else $error("nh_mshr: a taken candidate was not allocated in the next cycle");

    a_no_read_to_blocked_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[bank] && steer |-> !ar_blocked[alloc_port[bank]])
    else $error("nh_mshr: new read given to a read port marked blocked");

    a_ahead_then_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_go[bank] |=> i_alloc_valid[bank] && i_alloc[bank].refetch && i_alloc_take[bank]
        && i_alloc[bank].mshr == $past(
        cand_idx[bank]
    ))
    else $error("nh_mshr: refetch put on AR ahead and not allocated in the next cycle");

    a_ahead_candidate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_refetch_ahead[bank] |-> cand_valid[bank] && !i_alloc_take[bank])
    else $error("nh_mshr: refetch put on AR ahead without a candidate to hold");

    a_landed_from_land :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tagop_done[bank] |-> state_r[i_tagop_done_mshr[bank]] inside {M_DONE, M_FIX})
    else $error("nh_mshr: tag update done for an MSHR not in its error fill");

    a_tagop_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tagop_valid[bank] && !i_tagop_ready[bank] |=> o_tagop_valid[bank] && $stable(
        o_tagop[bank]
    ))
    else $error("nh_mshr: tag update changed before it was taken");
  end

  a_waiters_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r[i_merge[0].mshr] <= WAITER_COUNT_W'(MAX_WAITERS)
      && count_r[i_merge[1].mshr] <= WAITER_COUNT_W'(MAX_WAITERS))
  else $error("nh_mshr: more than 16 waiters");

  // Hint MSHRs. A demand miss decided in the cycle of a hint may take the
  // reserve, so its allocation counts as free in the reserve check.
  int sva_hint_frees;
  int sva_hint_live;
  int sva_hint_allocs;
  int sva_demand_allocs;

  always_comb begin
    sva_hint_frees = 0;
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      sva_hint_frees += int'(hint_r[mshr] && state_r[mshr] != M_FREE && state_nxt[mshr] == M_FREE);
    end
    sva_hint_allocs   = 0;
    sva_demand_allocs = 0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      sva_hint_allocs += int'(i_alloc_valid[bank] && i_alloc[bank].hint);
      sva_demand_allocs += int'(i_alloc_valid[bank] && !i_alloc[bank].hint
          && !i_alloc[bank].refetch);
    end
  end

  // Hint MSHRs allocated and not yet reported ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_hint_live <= 0;
    end else begin
      sva_hint_live <= sva_hint_live + sva_hint_allocs - int'(o_hint_end);
    end
  end

  a_hint_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_hint_frees == $countones(hint_free))
  else $error("nh_mshr: hint MSHR freed without its end notice, or counted twice");

  a_hint_end_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_hint_live >= int'(o_hint_end))
  else $error("nh_mshr: more hint end notices than hint MSHRs");

  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_hint_checks
    a_hint_alloc_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[bank] && i_alloc[bank].hint |-> $countones(
        free_vec
    ) + sva_demand_allocs >= PF_RESERVE)
    else $error("nh_mshr: hint allocation left fewer than PF_RESERVE MSHRs free");

    a_hint_merge_waiting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_accept[bank] && hint_r[i_merge[bank].mshr] |-> state_r[i_merge[bank].mshr] == M_WAIT)
    else $error("nh_mshr: merge into a hint MSHR after its answer");

    a_hint_alloc_plain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[bank] && i_alloc[bank].hint |-> !i_alloc[bank].bypass
        && !i_alloc[bank].refetch)
    else $error("nh_mshr: hint allocation as a bypass or refetch");
  end
`endif

endmodule
