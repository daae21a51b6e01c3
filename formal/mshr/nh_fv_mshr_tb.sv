// Random traffic for the nh_mshr harness at the shipped sizes, with sectors
// from a small range so that lines collide, and a watchdog limit of 1 to 15.
module nh_fv_mshr_tb;
  import nh_pkg::*;
  import nh_cache_pkg::*;

  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 5000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam int PORTS = NUM_READ_PORTS;
  localparam int BANKS = CACHE_BANKS;

  logic                              clk = 1'b1;
  logic                              rst_n = 1'b0;
  int                                cycle = 0;
  logic        [ROB_SLOT_W-1:0]      track_slot = '0;
  logic        [     BANKS-1:0]      take_offer = '0;
  logic        [     BANKS-1:0]      refetch_offer = '0;
  mshr_alloc_t [     BANKS-1:0]      alloc_raw = '0;
  logic        [     BANKS-1:0]      merge_offer = '0;
  mshr_merge_t [     BANKS-1:0]      merge_raw = '0;
  logic        [     BANKS-1:0]      tagop_ready = '0;
  logic        [     BANKS-1:0]      tagop_done_offer = '0;
  logic        [     PORTS-1:0]      fill_wr_ready = '0;
  logic        [     PORTS-1:0]      landed_offer = '0;
  logic        [     PORTS-1:0]      landed_half = '0;
  logic        [     PORTS-1:0]      fill_ready = '0;
  logic                              err_ready = 1'b0;
  logic        [     PORTS-1:0]      arready = '0;
  logic        [     PORTS-1:0]      r_offer = '0;
  logic        [     PORTS-1:0][7:0] rdata_raw = '0;
  logic        [     PORTS-1:0][1:0] rresp = '0;
  logic        [     PORTS-1:0][3:0] wdog_raw = '1;
  int                                busy_chance = 50;
  int                                ready_chance = 70;
  int                                replays_ok = 0;
  int                                replays_timeout = 0;
  int                                late = 0;
  int                                merged = 0;
  int                                retired_on_ar = 0;
  int                                refetch_answered = 0;
  int                                refetch_retired = 0;

  always #1 clk = !clk;

  nh_fv_mshr #(
      .MSHRS      (NUM_MSHRS),
      .WAITERS    (MAX_WAITERS),
      .ROB_ENTRIES(ROB_SLOTS)
  ) u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_track_slot      (track_slot),
      .i_take_offer      (take_offer),
      .i_refetch_offer   (refetch_offer),
      .i_alloc_raw       (alloc_raw),
      .i_merge_offer     (merge_offer),
      .i_merge_raw       (merge_raw),
      .i_tagop_ready     (tagop_ready),
      .i_tagop_done_offer(tagop_done_offer),
      .i_fill_wr_ready   (fill_wr_ready),
      .i_landed_offer    (landed_offer),
      .i_landed_half     (landed_half),
      .i_fill_ready      (fill_ready),
      .i_err_ready       (err_ready),
      .i_arready         (arready),
      .i_r_offer         (r_offer),
      .i_rdata_raw       (rdata_raw),
      .i_rresp           (rresp),
      .i_wdog_raw        (wdog_raw),
      .i_free_rvalid     (1'b0),
      .i_free_rid        ('0),
      .i_free_rdata_raw  ('0),
      .i_free_rresp      ('0)
  );

  function automatic logic chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // A sector from a small range, in the bank's half of the sets
  function automatic logic [SECTOR_ADDR_W-1:0] small_sector(input int bank);
    logic [SECTOR_ADDR_W-1:0] sector;
    sector = SECTOR_ADDR_W'($urandom_range(0, 63));
    sector[0] = 1'(bank);
    return sector;
  endfunction

  function automatic logic line_free(input logic [SECTOR_ADDR_W-1:0] sector,
                                     input logic [WAY_W-1:0] way);
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      if (u_fv.owner_r[mshr] && (u_fv.owner_sector_r[mshr] == sector
          || (u_fv.owner_sector_r[mshr][SET_W-1:0] == sector[SET_W-1:0]
              && u_fv.owner_way_r[mshr] == way))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    logic [ROB_SLOTS-1:0] claimed;

    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      busy_chance  <= $urandom_range(0, 60);
      ready_chance <= $urandom_range(10, 100);
    end

    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      track_slot <= ROB_SLOT_W'($urandom_range(0, ROB_SLOTS - 1));
      for (int port = 0; port < PORTS; port++) begin
        wdog_raw[port] <= 4'($urandom_range(1, 15));
      end
      take_offer <= '0;
      refetch_offer <= '0;
      merge_offer <= '0;
      tagop_done_offer <= '0;
      landed_offer <= '0;
      arready <= '0;
      r_offer <= '0;
    end else begin
      rst_n <= 1'b1;

      // ROB slots for this cycle's allocations and merges, the followed one
      // among them now and then
      claimed = u_fv.slot_busy_r;
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [ROB_SLOT_W-1:0] slot;
        int tries;
        slot  = ROB_SLOT_W'($urandom_range(0, ROB_SLOTS - 1));
        tries = 0;
        if (!claimed[track_slot] && chance(20)) begin
          slot = track_slot;
        end
        while (claimed[slot] && tries < ROB_SLOTS) begin
          slot  = slot + 1'b1;
          tries = tries + 1;
        end
        claimed[slot] = 1'b1;
        alloc_raw[bank].rob_slot <= slot;
        begin
          logic [SECTOR_ADDR_W-1:0] sector;
          logic [        WAY_W-1:0] way;
          sector = small_sector(bank);
          way = WAY_W'($urandom);
          alloc_raw[bank].way <= way;
          alloc_raw[bank].sector <= sector;
          // A line still owned would be a merge, so the bank reads around it
          alloc_raw[bank].bypass <= chance(10) || !line_free(sector, way);
        end
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        logic [ROB_SLOT_W-1:0] slot;
        int tries;
        slot  = ROB_SLOT_W'($urandom_range(0, ROB_SLOTS - 1));
        tries = 0;
        if (!claimed[track_slot] && chance(20)) begin
          slot = track_slot;
        end
        while (claimed[slot] && tries < ROB_SLOTS) begin
          slot  = slot + 1'b1;
          tries = tries + 1;
        end
        claimed[slot] = 1'b1;
        merge_raw[bank].rob_slot <= slot;
        merge_raw[bank].mshr <= MSHR_W'($urandom_range(0, NUM_MSHRS - 1));
        for (int tries_owner = 0; tries_owner < 16; tries_owner++) begin
          logic [MSHR_W-1:0] mshr;
          mshr = MSHR_W'($urandom_range(0, NUM_MSHRS - 1));
          if (u_fv.owner_r[mshr] && u_fv.owner_sector_r[mshr][0] == 1'(bank)) begin
            merge_raw[bank].mshr <= mshr;
          end
        end
        merge_offer[bank] <= chance(60) && tries < ROB_SLOTS;
      end

      // A candidate is taken only with room in the ROB for its allocation
      for (int bank = 0; bank < BANKS; bank++) begin
        take_offer[bank] <= chance(ready_chance) && $countones(u_fv.slot_busy_r) < ROB_SLOTS - 8;
        refetch_offer[bank] <= chance(5) && $countones(u_fv.slot_busy_r) < ROB_SLOTS - 8;
      end

      tagop_ready      <= {chance(ready_chance), chance(ready_chance)};
      tagop_done_offer <= {chance(40), chance(40)};
      fill_wr_ready    <= {chance(ready_chance), chance(ready_chance)};
      landed_offer     <= {chance(40), chance(40)};
      landed_half      <= 2'($urandom);
      fill_ready       <= {chance(ready_chance), chance(ready_chance)};
      err_ready        <= chance(ready_chance);
      for (int port = 0; port < PORTS; port++) begin
        arready[port] <= chance(100 - busy_chance) && u_fv.mem_count_r[port] < 3'd4;
        r_offer[port] <= chance(100 - busy_chance);
        rdata_raw[port] <= 8'($urandom);
        rresp[port] <= chance(10) ? 2'($urandom) : AXI_RESP_OKAY;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (u_fv.track_replay[port]) begin
          if (u_fv.fill[port].err == RD_TIMEOUT) begin
            replays_timeout <= replays_timeout + 1;
          end else begin
            replays_ok <= replays_ok + 1;
          end
        end
        if (u_fv.u_dut.timeout_push[port] && u_fv.u_dut.on_ar_r[u_fv.u_dut.timeout_mshr[port]]) begin
          retired_on_ar <= retired_on_ar + 1;
        end
        if (u_fv.refetch_answered[port]) begin
          refetch_answered <= refetch_answered + 1;
        end
        if (u_fv.refetch_retired[port]) begin
          refetch_retired <= refetch_retired + 1;
        end
      end
      if (u_fv.err_valid && err_ready) begin
        late <= late + 1;
      end
      if ((u_fv.merge_valid & u_fv.merge_ok) != '0) begin
        merged <= merged + 1;
      end
    end
  end

  final begin
    if (replays_ok == 0 || replays_timeout == 0 || late == 0 || merged == 0 || retired_on_ar == 0
        || refetch_answered == 0 || refetch_retired == 0) begin
      $error(
          "nh_fv_mshr_tb: %0d followed replays with data, %0d timed out, %0d late, %0d merges, %0d retired on AR, %0d refetches answered, %0d retired",
          replays_ok, replays_timeout, late, merged, retired_on_ar, refetch_answered,
          refetch_retired);
    end else begin
      $display(
          "nh_fv_mshr_tb: finished %0d cycles, %0d followed replays with data, %0d timed out, %0d late answers, %0d retired on AR, %0d direct refetches answered, %0d retired",
          CYCLES, replays_ok, replays_timeout, late, retired_on_ar, refetch_answered,
          refetch_retired);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
