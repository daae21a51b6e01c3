// Random traffic for the nh_csr window harness at the shipped 8 slots. Landed
// beats carry real code words, about one in 200 with two flipped bits.
module nh_fv_csr_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 5000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                            clk = 1'b1;
  logic                            rst_n = 1'b0;
  int                              cycle = 0;
  logic                            item_offer = 1'b0;
  open_item_t                      item_raw = '0;
  logic        [NUM_JOB_SLOTS-1:0] end_set = '0;
  err_reason_e [NUM_JOB_SLOTS-1:0] end_reason;
  logic        [NUM_JOB_SLOTS-1:0] quiet_offer = '0;
  logic                            take_offer = 1'b0;
  logic                            land_offer = 1'b0;
  logic        [       WORD_W-1:0] land_word = '0;
  logic        [       CODE_W-1:0] land_code;
  logic        [       CODE_W-1:0] land_flip = '0;
  logic                            token_ready = 1'b0;
  int                              item_chance = 50;
  int                              eoj_chance = 10;
  int                              end_chance = 1;
  int                              take_chance = 50;
  int                              land_chance = 50;
  int                              ready_chance = 70;
  int                              bags_closed = 0;
  int                              poisoned = 0;
  int                              job_ends = 0;
  int                              weighted = 0;
  int                              delta_rows = 0;
  int                              later_bases = 0;

  always #1 clk = !clk;

  assign end_reason = '{default: ERR_ABORTED};

  nh_secded_enc_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_enc (
      .i_data(land_word),
      .o_code(land_code)
  );

  nh_fv_csr #(
      .SLOTS(WINDOW_SLOTS)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_item_offer (item_offer),
      .i_item_raw   (item_raw),
      .i_end_set    (end_set),
      .i_end_reason (end_reason),
      .i_quiet_offer(quiet_offer),
      .i_take_offer (take_offer),
      .i_land_offer (land_offer),
      .i_land_code  (land_code ^ land_flip),
      .i_token_ready(token_ready)
  );

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      item_chance  <= $urandom_range(10, 100);
      eoj_chance   <= $urandom_range(2, 30);
      end_chance   <= $urandom_range(0, 2);
      take_chance  <= $urandom_range(10, 100);
      land_chance  <= $urandom_range(10, 100);
      ready_chance <= $urandom_range(10, 100);
    end

    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      item_offer <= 1'b0;
      end_set <= '0;
      quiet_offer <= '0;
      take_offer <= 1'b0;
      land_offer <= 1'b0;
      token_ready <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      item_offer <= $urandom_range(0, 99) < item_chance;
      item_raw.eoj <= $urandom_range(0, 99) < eoj_chance;
      item_raw.bag.job <= JOB_SLOT_W'($urandom);
      item_raw.bag.len <= BAG_LEN_W'($urandom);
      item_raw.bag.pos <= $urandom;
      item_raw.bag.idx64 <= 1'($urandom);
      item_raw.bag.wsum <= 1'($urandom);
      item_raw.bag.idx_addr <= BEAT_ADDR_W'($urandom);
      item_raw.bag.idx_lane <= IDX_LANE_W'($urandom);
      item_raw.bag.delta <= 1'($urandom);
      item_raw.bag.code_w <= code_w_e'($urandom);
      item_raw.bag.base <= $urandom;
      item_raw.bag.wgt_addr <= BEAT_ADDR_W'($urandom);
      item_raw.bag.wgt_lane <= LANE_W'($urandom);
      for (int job = 0; job < NUM_JOB_SLOTS; job++) begin
        end_set[job] <= $urandom_range(0, 999) < end_chance;
        quiet_offer[job] <= $urandom_range(0, 3) != 0;
      end
      take_offer <= $urandom_range(0, 99) < take_chance;
      land_offer <= $urandom_range(0, 99) < land_chance;
      for (int word = 0; word < WORD_W / 32; word++) begin
        land_word[word*32+:32] <= $urandom;
      end
      land_flip <= '0;
      if ($urandom_range(0, 199) == 0) begin
        int bit_at;
        bit_at = $urandom_range(0, GRANULE_W - 2);
        land_flip[bit_at]   <= 1'b1;
        land_flip[bit_at+1] <= 1'b1;
      end
      token_ready <= $urandom_range(0, 99) < ready_chance;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
        if (u_fv.hit_last[slot]) begin
          bags_closed <= bags_closed + 1;
        end
        if (u_fv.hit_poison[slot]) begin
          poisoned <= poisoned + 1;
        end
        if (u_fv.hit_row[slot] && u_fv.head[slot].wsum && u_fv.head[slot].len != '0) begin
          weighted <= weighted + 1;
        end
      end
      if (u_fv.eoj) begin
        job_ends <= job_ends + 1;
      end
      if (u_fv.decode_valid && !u_fv.decode_in.first) begin
        delta_rows <= delta_rows + 1;
      end
      if (u_fv.decode_valid && u_fv.decode_in.first
          && u_fv.row_r[u_fv.decode_in.win_slot[u_fv.SLOT_W-1:0]] != '0) begin
        later_bases <= later_bases + 1;
      end
    end
  end

  final begin
    if (bags_closed == 0 || poisoned == 0 || job_ends == 0 || weighted == 0 || delta_rows == 0
        || later_bases == 0) begin
      $error(
          "nh_fv_csr_tb: %0d bags closed, %0d early, %0d job ends, %0d weighted tokens, %0d delta rows after the first, %0d first rows after another bag",
          bags_closed, poisoned, job_ends, weighted, delta_rows, later_bases);
    end else begin
      $display(
          "nh_fv_csr_tb: finished %0d cycles, %0d bags closed, %0d early, %0d job ends, %0d delta rows after a bag's first, %0d first rows of a bag after another in its slot",
          CYCLES, bags_closed, poisoned, job_ends, delta_rows, later_bases);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
