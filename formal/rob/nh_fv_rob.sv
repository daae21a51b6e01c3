// Formal harness for nh_rob at full size. It follows one slot (i_track_slot)
// through allocation, its one write, reads and release, and checks the free
// count, the allocation order, the filled flag, the RAM writes to that slot,
// the data and outcome a read returns, and that a waiting write is taken.
module nh_fv_rob
  import nh_pkg::*;
  import nh_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ROB_SLOT_W-1:0] i_track_slot,

    input logic       [           1:0] i_alloc_count,
    input logic       [           3:0] i_wr_valid,
    input rob_write_t [           3:0] i_wr,
    input logic                        i_rd_valid,
    input logic                        i_rd_pair,
    input logic       [ROB_SLOT_W-1:0] i_rd_slot,
    input logic       [           1:0] i_release_count
);

  localparam int WR_PORTS = 4;
  localparam int BANK_W = $clog2(ROB_BANKS);
  localparam int WAIT_LIMIT = 4;
  localparam int GRANULE_W = 64;
  localparam int CODE_W = SECTOR_W + nh_secded_wide_check_w(SECTOR_W, GRANULE_W);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_ALLOCATED,
    SLOT_FILLED
  } slot_state_e;

  logic        [ROB_SLOT_W-1:0]               alloc_slot;
  logic        [  ROB_SLOT_W:0]               free_count;
  logic        [           3:0]               wr_ready;
  logic        [ ROB_SLOTS-1:0]               slot_filled;
  logic                                       rd_valid;
  logic        [           1:0][SECTOR_W-1:0] rd_data;
  rd_err_e     [           1:0]               rd_err;
  logic        [           1:0]               rd_ecc_double;
  ecc_count_t                                 ecc_count;
  ecc_inject_t                                ecc_inject;
  logic                                       ecc_inject_done;

  // Error injection stays off, so every read must come back clean
  assign ecc_inject = '0;

  nh_rob u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_alloc_count    (i_alloc_count),
      .o_alloc_slot     (alloc_slot),
      .o_free_count     (free_count),
      .i_wr_valid       (i_wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr             (i_wr),
      .o_slot_filled    (slot_filled),
      .i_rd_valid       (i_rd_valid),
      .i_rd_pair        (i_rd_pair),
      .i_rd_slot        (i_rd_slot),
      .o_rd_valid       (rd_valid),
      .o_rd_data        (rd_data),
      .o_rd_err         (rd_err),
      .o_rd_ecc_double  (rd_ecc_double),
      .i_release_count  (i_release_count),
      .o_ecc_count      (ecc_count),
      .i_ecc_inject     (ecc_inject),
      .o_ecc_inject_done(ecc_inject_done)
  );

  // Allocation ring as the users see it
  logic [ROB_SLOT_W-1:0] alloc_next_r;
  logic [ROB_SLOT_W-1:0] release_next_r;
  logic [  ROB_SLOT_W:0] held_r;
  logic [ROB_SLOT_W-1:0] rd_slot_second;

  assign rd_slot_second = i_rd_slot + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_next_r   <= '0;
      release_next_r <= '0;
      held_r         <= '0;
    end else begin
      alloc_next_r <= alloc_next_r + ROB_SLOT_W'(i_alloc_count);
      release_next_r <= release_next_r + ROB_SLOT_W'(i_release_count);
      held_r <= held_r + (ROB_SLOT_W + 1)'(i_alloc_count) - (ROB_SLOT_W + 1)'(i_release_count);
    end
  end

  function automatic logic held(input logic [ROB_SLOT_W-1:0] slot);
    logic [ROB_SLOT_W-1:0] distance;
    distance = slot - release_next_r;
    return (ROB_SLOT_W + 1)'(distance) < held_r;
  endfunction

  // Tracked slot
  slot_state_e                state_r;
  logic                       alloc_hit;
  logic                       release_hit;
  logic        [WR_PORTS-1:0] wr_fire;
  logic        [WR_PORTS-1:0] wr_hit;
  logic                       track_write;
  logic        [SECTOR_W-1:0] track_wdata;
  rd_err_e                    track_werr;
  logic        [SECTOR_W-1:0] track_data_r;
  rd_err_e                    track_err_r;
  logic        [         1:0] rd_hit;
  logic                       ram_write_hit;

  assign alloc_hit = (i_alloc_count != 2'd0 && i_track_slot == alloc_next_r)
      || (i_alloc_count == 2'd2 && i_track_slot == alloc_next_r + 1'b1);
  assign release_hit = (i_release_count != 2'd0 && i_track_slot == release_next_r)
      || (i_release_count == 2'd2 && i_track_slot == release_next_r + 1'b1);

  always_comb begin
    track_wdata = '0;
    track_werr  = RD_OK;
    for (int port = 0; port < WR_PORTS; port++) begin
      wr_fire[port] = i_wr_valid[port] && wr_ready[port];
      wr_hit[port]  = wr_fire[port] && i_wr[port].slot == i_track_slot;
      if (wr_hit[port]) begin
        track_wdata = i_wr[port].data;
        track_werr  = i_wr[port].err;
      end
    end
  end

  assign track_write = wr_hit != '0;
  assign rd_hit[0]   = i_rd_valid && i_rd_slot == i_track_slot;
  assign rd_hit[1]   = i_rd_valid && i_rd_pair && rd_slot_second == i_track_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SLOT_FREE;
    end else if (release_hit) begin
      state_r <= SLOT_FREE;
    end else if (alloc_hit) begin
      state_r <= SLOT_ALLOCATED;
    end else if (track_write) begin
      state_r <= SLOT_FILLED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_write) begin
      track_data_r <= track_wdata;
      track_err_r  <= track_werr;
    end
  end

  // RAM writes to the tracked slot's bank and word, and the code word written
  logic [ROB_BANKS-1:0][CODE_W-1:0] ram_wdata;
  logic [ SECTOR_W-1:0]             bank_wdata;
  logic [   CODE_W-1:0]             track_code_r;

  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_ram
    assign ram_wdata[bank] = u_dut.g_bank[bank].u_ram.i_wdata;
  end

  always_comb begin
    ram_write_hit = 1'b0;
    bank_wdata = '0;
    for (int bank = 0; bank < ROB_BANKS; bank++) begin
      if (int'(i_track_slot[BANK_W-1:0]) == bank) begin
        bank_wdata = u_dut.bank_wdata[bank];
        ram_write_hit = u_dut.bank_we[bank]
            && u_dut.bank_waddr[bank] == i_track_slot[ROB_SLOT_W-1:BANK_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_write_hit) begin
      track_code_r <= ram_wdata[i_track_slot[BANK_W-1:0]];
    end
  end

  // Expected read results, two cycles on
  logic    [       1:0] rd_hit_s1_r;
  logic    [       1:0] rd_hit_s2_r;
  logic    [CODE_W-1:0] rd_code_s1_r;
  logic    [CODE_W-1:0] rd_code_s2_r;
  rd_err_e              rd_expect_err_s1_r;
  rd_err_e              rd_expect_err_s2_r;
  logic                 rd_lane_s2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hit_s1_r <= '0;
      rd_hit_s2_r <= '0;
    end else begin
      rd_hit_s1_r <= rd_hit;
      rd_hit_s2_r <= rd_hit_s1_r;
    end
    rd_code_s1_r       <= track_code_r;
    rd_code_s2_r       <= rd_code_s1_r;
    rd_expect_err_s1_r <= track_err_r;
    rd_expect_err_s2_r <= rd_expect_err_s1_r;
  end

  assign rd_lane_s2 = rd_hit_s2_r[1];

  // Cycles each write has waited
  logic [WR_PORTS-1:0][2:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int port = 0; port < WR_PORTS; port++) begin
        if (!i_wr_valid[port] || wr_ready[port]) begin
          wait_r[port] <= '0;
        end else if (wait_r[port] != '1) begin
          wait_r[port] <= wait_r[port] + 1'b1;
        end
      end
    end
  end

  // Write ports as they stood in the last cycle
  logic       [WR_PORTS-1:0] wr_waiting_r;
  rob_write_t [WR_PORTS-1:0] wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_waiting_r <= '0;
    end else begin
      wr_waiting_r <= i_wr_valid & ~wr_ready;
    end
    wr_r <= i_wr;
  end

  logic unused_outputs;
  assign unused_outputs = ^{ecc_count, ecc_inject_done, rd_ecc_double[1]};

`ifdef FORMAL
  logic                  first_r = 1'b1;
  logic [ROB_SLOT_W-1:0] track_slot_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    track_slot_r <= i_track_slot;
  end

  // The RAM stand-in of the tracked slot's bank keeps that slot's word
  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_track
    always_comb begin
      if (int'(i_track_slot[BANK_W-1:0]) == bank) begin
        m_ram_track :
        assume (u_dut.g_bank[bank].u_ram.track_addr_r == i_track_slot[ROB_SLOT_W-1:BANK_W]);
      end
    end
  end

  // Interface contract of the users
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_track_fixed : assume (i_track_slot == track_slot_r);
    end
    if (i_rst_n) begin
      m_alloc :
      assume (i_alloc_count != 2'd3
          && (ROB_SLOT_W + 1)'(i_alloc_count) <= (ROB_SLOT_W + 1)'(ROB_SLOTS) - held_r);
      m_release :
      assume (i_release_count != 2'd3
          && (ROB_SLOT_W + 1)'(i_release_count) <= held_r
          && (i_release_count == 2'd0 || slot_filled[release_next_r])
          && (i_release_count != 2'd2 || slot_filled[release_next_r+1'b1]));
      m_read :
      assume (!i_rd_valid
          || (slot_filled[i_rd_slot] && (!i_rd_pair || slot_filled[rd_slot_second])));
    end
  end

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_port
    always_comb begin
      if (i_rst_n && i_wr_valid[port]) begin
        m_write_slot : assume (held(i_wr[port].slot) && !slot_filled[i_wr[port].slot]);
      end
      if (i_rst_n && wr_waiting_r[port]) begin
        m_write_hold : assume (i_wr_valid[port] && i_wr[port] == wr_r[port]);
      end
    end

    for (genvar other = port + 1; other < WR_PORTS; other++) begin : g_other
      always_comb begin
        if (i_rst_n && i_wr_valid[port] && i_wr_valid[other]) begin
          m_write_distinct : assume (i_wr[port].slot != i_wr[other].slot);
        end
      end
    end

    always_comb begin
      if (i_rst_n) begin
        a_write_progress : assert (int'(wait_r[port]) < WAIT_LIMIT);
      end
    end
  end

  // Properties. The read is checked on the code word that enters the decoder,
  // because the solver cannot get through the decoder in useful time. The
  // SECDED proof shows that this word decodes to the data written.
  always_comb begin
    if (i_rst_n) begin
      a_alloc_order : assert (alloc_slot == alloc_next_r);
      a_free_count : assert (free_count == (ROB_SLOT_W + 1)'(ROB_SLOTS) - held_r);
      a_filled : assert (slot_filled[i_track_slot] == (state_r == SLOT_FILLED));
      if (ram_write_hit) begin
        a_ram_write : assert (track_write && state_r == SLOT_ALLOCATED);
      end
      if (track_write) begin
        a_write_data : assert (ram_write_hit && bank_wdata == track_wdata);
      end
      if (rd_hit_s2_r != '0) begin
        a_read_code :
        assert (rd_valid && u_dut.rd_valid_s2_r[rd_lane_s2]
            && u_dut.rd_code_s2_r[rd_lane_s2] == rd_code_s2_r
            && rd_err[rd_lane_s2] == rd_expect_err_s2_r);
      end
    end
  end

  // Helpers for induction: the release pointer, the tracked slot's RAM word and
  // outcome, and its reads in flight agree with our own record
  always_comb begin
    if (i_rst_n) begin
      h_ring :
      assert (u_dut.release_slot_r == release_next_r
          && alloc_next_r - release_next_r == ROB_SLOT_W'(held_r) && int'(held_r) <= ROB_SLOTS
          && (state_r != SLOT_FREE) == held(
          i_track_slot
      ) && state_r <= SLOT_FILLED);
      if (state_r == SLOT_FILLED) begin
        h_err : assert (u_dut.err_r[i_track_slot] == track_err_r);
      end
    end
  end

  for (genvar bank = 0; bank < ROB_BANKS; bank++) begin : g_helper
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      always_comb begin
        if (i_rst_n && int'(i_track_slot[BANK_W-1:0]) == bank && rd_hit_s1_r[lane]) begin
          h_read_s1 :
          assert (u_dut.rd_valid_s1_r[lane]
              && int'(u_dut.rd_bank_s1_r) == (bank - lane + ROB_BANKS) % ROB_BANKS
              && u_dut.g_bank[bank].u_ram.read_r
              && u_dut.g_bank[bank].u_ram.rdata_r == rd_code_s1_r
              && u_dut.rd_err_s1_r[lane] == rd_expect_err_s1_r);
        end
      end
    end

    always_comb begin
      if (i_rst_n && int'(i_track_slot[BANK_W-1:0]) == bank && state_r == SLOT_FILLED) begin
        h_word : assert (u_dut.g_bank[bank].u_ram.word_r == track_code_r);
      end
    end
  end

  always_comb begin
    c_read_second : cover (i_rst_n && rd_hit_s2_r[1] && rd_valid && track_err_r == RD_TIMEOUT);
    c_release : cover (i_rst_n && release_hit && i_release_count == 2'd2);
  end
`else
  a_alloc_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> alloc_slot == $past(
      alloc_slot
  ) + ROB_SLOT_W'($past(
      i_alloc_count
  )))
  else $error("nh_fv_rob: allocation at %0d out of order", alloc_slot);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count == (ROB_SLOT_W + 1)'(ROB_SLOTS) - held_r)
  else $error("nh_fv_rob: free count %0d with %0d slots held", free_count, held_r);

  a_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (track_write |=> slot_filled[i_track_slot])
      and (release_hit |=> !slot_filled[i_track_slot])
      and (!track_write && !release_hit |=> $stable(
      slot_filled[i_track_slot]
  )))
  else $error("nh_fv_rob: filled flag of slot %0d wrong", i_track_slot);

  a_ram_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_write_hit |-> track_write && state_r == SLOT_ALLOCATED)
  else $error("nh_fv_rob: RAM write to slot %0d without its own write", i_track_slot);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_read_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rd_hit[lane] |-> ##2 rd_valid && rd_data[lane] == $past(
        track_data_r, 2
    ) && rd_err[lane] == $past(
        track_err_r, 2
    ) && !rd_ecc_double[lane])
    else $error("nh_fv_rob: read of slot %0d on lane %0d returned other data", i_track_slot, lane);
  end

  for (genvar port = 0; port < WR_PORTS; port++) begin : g_port
    m_write_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] && !wr_ready[port] |=> i_wr_valid[port] && $stable(
        i_wr[port]
    ))
    else $error("nh_fv_rob: write port %0d dropped a waiting write", port);

    a_write_progress :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wr_valid[port] |-> ##[0:WAIT_LIMIT-1] wr_ready[port])
    else $error("nh_fv_rob: write port %0d waited %0d cycles", port, WAIT_LIMIT);
  end
`endif

endmodule
