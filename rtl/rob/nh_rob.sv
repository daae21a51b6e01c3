// Gather buffer of 512 sector slots in four one-read one-write banks, picked by
// slot bits [1:0]. Slots are allocated and released in order and filled in any
// order. Each bank takes one write a cycle, with rotating priority among the
// four write ports. A read covers one slot or two consecutive ones and returns
// two cycles later: the RAM read, then the SECDED decode.
module nh_rob
  import nh_pkg::*;
  import nh_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, in order
    input  logic [           1:0] i_alloc_count,
    output logic [ROB_SLOT_W-1:0] o_alloc_slot,
    output logic [  ROB_SLOT_W:0] o_free_count,

    // Writes: cache bank 0, cache bank 1, fill port 0, fill port 1
    input  logic       [3:0] i_wr_valid,
    output logic       [3:0] o_wr_ready,
    input  rob_write_t [3:0] i_wr,

    // Slot state
    output logic [ROB_SLOTS-1:0] o_slot_filled,

    // Reads of two consecutive slots, fixed latency; i_rd_pair low reads the first only
    input  logic                                   i_rd_valid,
    input  logic                                   i_rd_pair,
    input  logic    [ROB_SLOT_W-1:0]               i_rd_slot,
    output logic                                   o_rd_valid,
    output logic    [           1:0][SECTOR_W-1:0] o_rd_data,
    output rd_err_e [           1:0]               o_rd_err,
    output logic    [           1:0]               o_rd_ecc_double,

    // Release, in order
    input logic [1:0] i_release_count,

    // ECC
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int WR_PORTS = 4;
  localparam int RD_LANES = 2;
  localparam int BANK_W = $clog2(ROB_BANKS);
  localparam int BANK_DEPTH = ROB_SLOTS / ROB_BANKS;
  localparam int BANK_ADDR_W = ROB_SLOT_W - BANK_W;
  localparam int GRANULE_W = 64;
  localparam int CODE_W = SECTOR_W + nh_secded_wide_check_w(SECTOR_W, GRANULE_W);
  localparam int GRANULES = nh_secded_granules(SECTOR_W, GRANULE_W);
  localparam int GRANULE_COUNT_W = $clog2(GRANULES + 1);

  logic running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
    end else begin
      running_r <= 1'b1;
    end
  end

  // Allocation and release pointers
  logic [ROB_SLOT_W-1:0] alloc_slot_r;
  logic [ROB_SLOT_W-1:0] alloc_slot_nxt;
  logic [ROB_SLOT_W-1:0] release_slot_r;
  logic [ROB_SLOT_W-1:0] release_slot_nxt;
  logic [  ROB_SLOT_W:0] free_count_r;
  logic [  ROB_SLOT_W:0] free_count_nxt;

  always_comb begin
    alloc_slot_nxt = alloc_slot_r + ROB_SLOT_W'(i_alloc_count);
    release_slot_nxt = release_slot_r + ROB_SLOT_W'(i_release_count);
    free_count_nxt = free_count_r - (ROB_SLOT_W + 1)'(i_alloc_count)
        + (ROB_SLOT_W + 1)'(i_release_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_slot_r   <= '0;
      release_slot_r <= '0;
      free_count_r   <= (ROB_SLOT_W + 1)'(ROB_SLOTS);
    end else begin
      alloc_slot_r   <= alloc_slot_nxt;
      release_slot_r <= release_slot_nxt;
      free_count_r   <= free_count_nxt;
    end
  end

  assign o_alloc_slot = alloc_slot_r;
  assign o_free_count = free_count_r;

  // Write arbitration per bank
  logic    [ROB_BANKS-1:0][   WR_PORTS-1:0] bank_req;
  logic    [ROB_BANKS-1:0][   WR_PORTS-1:0] bank_grant;
  logic    [ROB_BANKS-1:0][            1:0] bank_grant_idx;
  logic    [ROB_BANKS-1:0]                  bank_we;
  logic    [ROB_BANKS-1:0][BANK_ADDR_W-1:0] bank_waddr;
  logic    [ROB_BANKS-1:0][   SECTOR_W-1:0] bank_wdata;
  rd_err_e [ROB_BANKS-1:0]                  bank_werr;

  always_comb begin
    for (int bank = 0; bank < ROB_BANKS; bank++) begin
      for (int port = 0; port < WR_PORTS; port++) begin
        bank_req[bank][port] = i_rst_n && running_r && i_wr_valid[port]
            && (int'(i_wr[port].slot[BANK_W-1:0]) == bank);
      end
    end
  end

  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_wr_arb
    nh_rr_arb #(
        .N(WR_PORTS)
    ) u_arb (
        .i_clk,
        .i_rst_n,
        .i_req      (bank_req[bank]),
        .i_take     (bank_we[bank]),
        .o_grant    (bank_grant[bank]),
        .o_grant_idx(bank_grant_idx[bank]),
        .o_any      (bank_we[bank])
    );
  end

  always_comb begin
    o_wr_ready = '0;
    for (int bank = 0; bank < ROB_BANKS; bank++) begin
      o_wr_ready |= bank_grant[bank];
      bank_waddr[bank] = i_wr[bank_grant_idx[bank]].slot[ROB_SLOT_W-1:BANK_W];
      bank_wdata[bank] = i_wr[bank_grant_idx[bank]].data;
      bank_werr[bank]  = i_wr[bank_grant_idx[bank]].err;
    end
  end

  // Error injection goes to the lowest bank written in the cycle
  logic                 any_we;
  logic [ROB_BANKS-1:0] inject_bank;
  logic [   BANK_W-1:0] inject_bank_idx;
  logic [   CODE_W-1:0] inject_flip;

  nh_find_first #(
      .N(ROB_BANKS)
  ) u_inject_bank (
      .i_vec   (bank_we),
      .o_found (any_we),
      .o_idx   (inject_bank_idx),
      .o_onehot(inject_bank)
  );

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_inject (
      .i_clk,
      .i_rst_n,
      .i_arm   (i_ecc_inject.arm[RAM_ROB]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (any_we),
      .o_flip  (inject_flip),
      .o_done  (o_ecc_inject_done)
  );

  // Read addresses. RAM enables see the reset too, so they stay low in reset.
  logic [ROB_SLOT_W-1:0]                  rd_slot_second;
  logic [    BANK_W-1:0]                  rd_bank_first;
  logic [    BANK_W-1:0]                  rd_bank_second;
  logic [ ROB_BANKS-1:0]                  bank_re;
  logic [ ROB_BANKS-1:0][BANK_ADDR_W-1:0] bank_raddr;
  logic [ ROB_BANKS-1:0][     CODE_W-1:0] bank_rdata;

  always_comb begin
    rd_slot_second = i_rd_slot + 1'b1;
    rd_bank_first  = i_rd_slot[BANK_W-1:0];
    rd_bank_second = rd_slot_second[BANK_W-1:0];
    for (int bank = 0; bank < ROB_BANKS; bank++) begin
      bank_re[bank] = i_rst_n && i_rd_valid && ((int'(rd_bank_first) == bank)
          || (i_rd_pair && int'(rd_bank_second) == bank));
      bank_raddr[bank] = (int'(rd_bank_first) == bank) ? i_rd_slot[ROB_SLOT_W-1:BANK_W]
          : rd_slot_second[ROB_SLOT_W-1:BANK_W];
    end
  end

  // Banks
  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_bank
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] write_code;

    nh_secded_enc_wide #(
        .DATA_W   (SECTOR_W),
        .GRANULE_W(GRANULE_W)
    ) u_enc (
        .i_data(bank_wdata[bank]),
        .o_code(code)
    );

    assign write_code = code ^ (inject_bank[bank] ? inject_flip : '0);

    nh_ram_1r1w #(
        .DEPTH     (BANK_DEPTH),
        .WIDTH     (CODE_W),
        .HOLD_RDATA(1'b0)
    ) u_ram (
        .i_clk,
        .i_re   (bank_re[bank]),
        .i_raddr(bank_raddr[bank]),
        .o_rdata(bank_rdata[bank]),
        .i_we   (bank_we[bank]),
        .i_waddr(bank_waddr[bank]),
        .i_wdata(write_code)
    );
  end

  // Slot state
  logic [ROB_SLOTS-1:0] filled_r;
  logic [ROB_SLOTS-1:0] filled_nxt;
  logic [ROB_SLOTS-1:0] slot_written;
  logic [ROB_SLOTS-1:0] slot_released;
  rd_err_e [ROB_SLOTS-1:0] err_r;
  logic [ROB_SLOT_W-1:0] release_slot_second;

  always_comb begin
    release_slot_second = release_slot_r + 1'b1;
    for (int slot = 0; slot < ROB_SLOTS; slot++) begin
      slot_written[slot] = bank_we[slot&(ROB_BANKS-1)]
          && (int'(bank_waddr[slot&(ROB_BANKS-1)]) == slot >> BANK_W);
      slot_released[slot] = (i_release_count != 2'd0 && int'(release_slot_r) == slot)
          || (i_release_count == 2'd2 && int'(release_slot_second) == slot);
      filled_nxt[slot] = (filled_r[slot] || slot_written[slot]) && !slot_released[slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= '0;
    end else begin
      filled_r <= filled_nxt;
    end
  end

  // The read outcome is only looked at while the slot is filled, so it needs no reset
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < ROB_SLOTS; slot++) begin
      if (slot_written[slot]) begin
        err_r[slot] <= bank_werr[slot&(ROB_BANKS-1)];
      end
    end
  end

  assign o_slot_filled = filled_r;

  // Read stage 1: RAM read
  logic    [RD_LANES-1:0]             rd_valid_s1_r;
  logic    [  BANK_W-1:0]             rd_bank_s1_r;
  rd_err_e [RD_LANES-1:0]             rd_err_s1_r;
  logic    [RD_LANES-1:0][CODE_W-1:0] rd_code_s1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_s1_r <= '0;
    end else begin
      rd_valid_s1_r <= {i_rd_valid && i_rd_pair, i_rd_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    rd_bank_s1_r   <= rd_bank_first;
    rd_err_s1_r[0] <= err_r[i_rd_slot];
    rd_err_s1_r[1] <= err_r[rd_slot_second];
  end

  always_comb begin
    rd_code_s1[0] = bank_rdata[rd_bank_s1_r];
    rd_code_s1[1] = bank_rdata[rd_bank_s1_r+1'b1];
  end

  // Read stage 2: decode
  logic    [RD_LANES-1:0]                      rd_valid_s2_r;
  rd_err_e [RD_LANES-1:0]                      rd_err_s2_r;
  logic    [RD_LANES-1:0][         CODE_W-1:0] rd_code_s2_r;
  logic    [RD_LANES-1:0]                      dec_single;
  logic    [RD_LANES-1:0]                      dec_double;
  logic    [RD_LANES-1:0][GRANULE_COUNT_W-1:0] dec_single_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_s2_r <= '0;
    end else begin
      rd_valid_s2_r <= rd_valid_s1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_err_s2_r  <= rd_err_s1_r;
    rd_code_s2_r <= rd_code_s1;
  end

  for (genvar lane = 0; lane < RD_LANES; lane++) begin : g_dec
    nh_secded_dec_wide #(
        .DATA_W   (SECTOR_W),
        .GRANULE_W(GRANULE_W)
    ) u_dec (
        .i_code        (rd_code_s2_r[lane]),
        .o_data        (o_rd_data[lane]),
        .o_single      (dec_single[lane]),
        .o_double      (dec_double[lane]),
        .o_single_count(dec_single_count[lane])
    );
  end

  // A word with a double error counts as uncorrectable only, whatever its other granules show
  always_comb begin
    o_rd_valid = rd_valid_s2_r[0];
    o_rd_err = rd_err_s2_r;
    o_rd_ecc_double = rd_valid_s2_r & dec_double;
    o_ecc_count.single = 2'(rd_valid_s2_r[0] && dec_single[0] && !dec_double[0])
        + 2'(rd_valid_s2_r[1] && dec_single[1] && !dec_double[1]);
    o_ecc_count.double = 2'(o_rd_ecc_double[0]) + 2'(o_rd_ecc_double[1]);
  end

  // The injection bank is used one-hot and the ECC counts are per word
  logic unused_rob;
  assign unused_rob = ^{inject_bank_idx, dec_single_count};

`ifndef SYNTHESIS
  // Slot s is allocated when it lies in [release_slot_r, alloc_slot_r) of the ring
  function automatic logic slot_allocated(input logic [ROB_SLOT_W-1:0] slot);
    logic [ROB_SLOT_W-1:0] distance;
    distance = slot - release_slot_r;
    return (ROB_SLOT_W + 1)'(distance) < (ROB_SLOT_W + 1)'(ROB_SLOTS) - free_count_r;
  endfunction

  a_free_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_count_r) <= ROB_SLOTS)
  else $error("nh_rob: free count %0d above the slot count", free_count_r);

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_slot_r - release_slot_r == ROB_SLOT_W'(ROB_SLOTS - int'(free_count_r)))
  else $error("nh_rob: pointers disagree with the free count");

  a_alloc_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_count != 2'd3 && (ROB_SLOT_W + 1)'(i_alloc_count) <= free_count_r)
  else $error("nh_rob: allocating %0d with %0d free", i_alloc_count, free_count_r);

  a_release_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_count != 2'd3)
  else $error("nh_rob: release count 3");

  a_release_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release_count != 2'd0 |-> filled_r[release_slot_r])
      and (i_release_count == 2'd2 |-> filled_r[release_slot_second]))
  else $error("nh_rob: release of an unfilled slot at %0d", release_slot_r);

  a_read_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid |-> filled_r[i_rd_slot])
      and (i_rd_valid && i_rd_pair |-> filled_r[rd_slot_second]))
  else $error("nh_rob: read of an unfilled slot at %0d", i_rd_slot);

  a_rd_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rd_valid))
  else $error("nh_rob: read valid unknown");

  // Reset edges gone by, so the check skips the flops' power-up values. Two are
  // counted because a simulator may see an edge as the clock takes its first value.
  logic [1:0] reset_edges;
  initial reset_edges = '0;
  always @(posedge i_clk) reset_edges <= !i_rst_n ? reset_edges + {1'b0, reset_edges != 2'd3} : '0;

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_edges >= 2'd2 |-> o_wr_ready == '0 && !o_rd_valid)
  else $error("nh_rob: ready or valid high in reset");

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wr_check
    logic fire;
    assign fire = i_wr_valid[port] && o_wr_ready[port];

    a_write_allocated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> slot_allocated(
        i_wr[port].slot
    ))
    else $error("nh_rob: write port %0d to unallocated slot %0d", port, i_wr[port].slot);

    a_write_unfilled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !filled_r[i_wr[port].slot])
    else $error("nh_rob: write port %0d to filled slot %0d", port, i_wr[port].slot);

    a_write_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !o_wr_ready[port] |=> i_wr_valid[port] && $stable(
        i_wr[port]
    ))
    else $error("nh_rob: write port %0d dropped or changed a waiting write", port);

    a_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_ready[port] |-> i_wr_valid[port])
    else $error("nh_rob: write port %0d ready without a write", port);
  end

  // Two ports never land on one slot, since a slot belongs to one bank
  a_one_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_wr_valid & o_wr_ready
  ) == $countones(
      bank_we
  ))
  else $error("nh_rob: accepted writes disagree with bank writes");
`endif

endmodule
