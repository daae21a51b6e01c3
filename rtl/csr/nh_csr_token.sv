// Buffer read and decode for picked tokens. The index and weight words are
// read in the pick cycle, registered, and decoded in the next stage, where
// the lane is selected and an uncorrectable word turns the token into a
// poisoned marker, as does a failed short-bag beat. A third stage
// (nh_csr_decode) turns delta codes into row numbers. Tokens then wait in a five-entry queue, and the pick is held back
// while that queue and the three stages could not take one more.
module nh_csr_token
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Picked tokens
    input  logic                      i_pick_valid,
    input  pick_t                     i_pick,
    input  logic  [   BUF_ADDR_W-1:0] i_idx_addr,
    input  logic  [   BUF_ADDR_W-1:0] i_wgt_addr,
    output logic                      o_credit,
    output logic  [NUM_JOB_SLOTS-1:0] o_reading,

    // Landed beats
    input logic                  i_land_idx,
    input logic                  i_land_wgt,
    input logic                  i_land_short,
    input logic [BUF_ADDR_W-1:0] i_land_addr,
    input logic [    CODE_W-1:0] i_land_code,

    // Tokens
    output logic   o_token_valid,
    input  logic   i_token_ready,
    output token_t o_token,

    // Uncorrectable word, and corrected and uncorrectable reads
    output end_req_t       o_end,
    output logic     [1:0] o_ecc_single,
    output logic     [1:0] o_ecc_double
);

  localparam int TOKEN_DEPTH = 5;
  localparam int TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam int KILL_STAGES = 2;

  logic                                            read_idx;
  logic                                            read_wgt;
  logic        [       CODE_W-1:0]                 idx_code;
  logic        [       CODE_W-1:0]                 wgt_code;
  logic        [       CODE_W-1:0]                 slot_idx_code;
  logic        [       CODE_W-1:0]                 slot_wgt_code;
  logic        [       CODE_W-1:0]                 short_idx_code;
  logic        [       CODE_W-1:0]                 short_wgt_code;
  logic                                            idx_bad;
  logic                                            wgt_bad;
  err_reason_e                                     bad_reason;
  logic                                            t1_valid_r;
  pick_t                                           t1_r;
  logic                                            t2_valid_r;
  pick_t                                           t2_r;
  logic        [       CODE_W-1:0]                 t2_idx_code_r;
  logic        [       CODE_W-1:0]                 t2_wgt_code_r;
  logic        [       WORD_W-1:0]                 idx_word;
  logic        [       WORD_W-1:0]                 wgt_word;
  logic                                            idx_single;
  logic                                            idx_double;
  logic                                            wgt_single;
  logic                                            wgt_double;
  logic        [              2:0]                 unused_idx_single_count;
  logic        [              2:0]                 unused_wgt_single_count;
  logic                                            token_bad;
  logic        [  KILL_STAGES-1:0]                 kill_valid_r;
  logic        [  KILL_STAGES-1:0][JOB_SLOT_W-1:0] kill_job_r;
  err_reason_e [  KILL_STAGES-1:0]                 kill_reason_r;
  logic                                            token_killed;
  err_reason_e                                     kill_reason;
  token_t                                          token_out;
  logic        [             63:0]                 lane_value;
  logic                                            decode;
  logic                                            t3_valid;
  token_t                                          t3_token;
  logic                                            token_push_ready;
  logic        [TOKEN_COUNT_W-1:0]                 token_count;
  logic                                            unused_token_empty;
  logic                                            unused_token_full;

  // Reads held off in reset, when the pick may still be unknown
  assign read_idx = i_rst_n && i_pick_valid && i_pick.read_idx;
  assign read_wgt = i_rst_n && i_pick_valid && i_pick.read_wgt;

  // Slot rings
  nh_ram_1r1w #(
      .DEPTH     (BUF_DEPTH),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_idx_ram (
      .i_clk  (i_clk),
      .i_re   (read_idx && !i_pick.short_bag),
      .i_raddr(i_idx_addr),
      .o_rdata(slot_idx_code),
      .i_we   (i_land_idx && !i_land_short),
      .i_waddr(i_land_addr),
      .i_wdata(i_land_code)
  );

  nh_ram_1r1w #(
      .DEPTH     (BUF_DEPTH),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_wgt_ram (
      .i_clk  (i_clk),
      .i_re   (read_wgt && !i_pick.short_bag),
      .i_raddr(i_wgt_addr),
      .o_rdata(slot_wgt_code),
      .i_we   (i_land_wgt && !i_land_short),
      .i_waddr(i_land_addr),
      .i_wdata(i_land_code)
  );

  // Short-bag rings
  nh_ram_1r1w #(
      .DEPTH     (SHORT_BEATS),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_short_idx_ram (
      .i_clk  (i_clk),
      .i_re   (read_idx && i_pick.short_bag),
      .i_raddr(i_idx_addr[SHORT_ENTRY_W-1:0]),
      .o_rdata(short_idx_code),
      .i_we   (i_land_idx && i_land_short),
      .i_waddr(i_land_addr[SHORT_ENTRY_W-1:0]),
      .i_wdata(i_land_code)
  );

  nh_ram_1r1w #(
      .DEPTH     (SHORT_BEATS),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_short_wgt_ram (
      .i_clk  (i_clk),
      .i_re   (read_wgt && i_pick.short_bag),
      .i_raddr(i_wgt_addr[SHORT_ENTRY_W-1:0]),
      .o_rdata(short_wgt_code),
      .i_we   (i_land_wgt && i_land_short),
      .i_waddr(i_land_addr[SHORT_ENTRY_W-1:0]),
      .i_wdata(i_land_code)
  );

  assign idx_code = t1_r.short_bag ? short_idx_code : slot_idx_code;
  assign wgt_code = t1_r.short_bag ? short_wgt_code : slot_wgt_code;

  // Read, then decode in the next stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
      t1_r <= '0;
      t2_valid_r <= 1'b0;
      t2_r <= '0;
    end else begin
      t1_valid_r <= i_pick_valid;
      t1_r <= i_pick;
      t2_valid_r <= t1_valid_r;
      t2_r <= t1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r && t1_r.read_idx) begin
      t2_idx_code_r <= idx_code;
    end
    if (t1_valid_r && t1_r.read_wgt) begin
      t2_wgt_code_r <= wgt_code;
    end
  end

  nh_secded_dec_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_idx_dec (
      .i_code        (t2_idx_code_r),
      .o_data        (idx_word),
      .o_single      (idx_single),
      .o_double      (idx_double),
      .o_single_count(unused_idx_single_count)
  );

  nh_secded_dec_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_wgt_dec (
      .i_code        (t2_wgt_code_r),
      .o_data        (wgt_word),
      .o_single      (wgt_single),
      .o_double      (wgt_double),
      .o_single_count(unused_wgt_single_count)
  );

  // A token read from an uncorrectable word or a failed short-bag beat carries
  // no row and poisons its bag. The index's cause comes before the weight's.
  assign idx_bad   = t2_r.read_idx && (t2_r.idx_fail || idx_double);
  assign wgt_bad   = t2_r.read_wgt && (t2_r.wgt_fail || wgt_double);
  assign token_bad = t2_valid_r && (idx_bad || wgt_bad);

  always_comb begin
    if (idx_bad && t2_r.idx_fail) begin
      bad_reason = t2_r.idx_timeout ? ERR_CSR_TIMEOUT : ERR_CSR_READ;
    end else if (!idx_bad && t2_r.wgt_fail) begin
      bad_reason = t2_r.wgt_timeout ? ERR_CSR_TIMEOUT : ERR_CSR_READ;
    end else begin
      bad_reason = ERR_CSR_ECC;
    end
  end

  // The job's end takes effect three cycles after the bad token was picked, and
  // the two tokens of the job picked in between are poisoned as well, with the
  // older bad token's cause. A bag that closes behind the bad token is then
  // poisoned like every bag still open at the end. An UPDATE's row bag among
  // them carries the cause to the update unit as its entry's.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r  <= '0;
      kill_job_r    <= '0;
      kill_reason_r <= {KILL_STAGES{ERR_NONE}};
    end else begin
      kill_valid_r  <= {kill_valid_r[0], token_bad};
      kill_job_r    <= {kill_job_r[0], t2_r.token.job_slot};
      kill_reason_r <= {kill_reason_r[0], bad_reason};
    end
  end

  always_comb begin
    token_killed = 1'b0;
    kill_reason  = ERR_CSR_ECC;
    for (int stage = 0; stage < KILL_STAGES; stage++) begin
      if (kill_valid_r[stage] && kill_job_r[stage] == t2_r.token.job_slot) begin
        token_killed = 1'b1;
        kill_reason  = kill_reason_r[stage];
      end
    end
    token_killed = token_killed && t2_valid_r && !t2_r.token.eoj;
  end

  // Index or code of the lane, sign-extended
  always_comb begin
    logic [2:0] lane_32;
    lane_32 = t2_r.idx_lane[2:0];
    if (t2_r.delta && t2_r.code_w == CODE_8) begin
      lane_value = 64'(signed'(idx_word[t2_r.idx_lane*8+:8]));
    end else if (t2_r.delta && t2_r.code_w == CODE_16) begin
      lane_value = 64'(signed'(idx_word[t2_r.idx_lane[3:0]*16+:16]));
    end else if (!t2_r.delta && t2_r.idx64) begin
      lane_value = idx_word[t2_r.idx_lane[1:0]*64+:64];
    end else begin
      lane_value = 64'(signed'(idx_word[lane_32*32+:32]));
    end
  end

  always_comb begin
    token_out = t2_r.token;
    if (t2_r.read_idx) begin
      token_out.index = lane_value;
    end
    if (t2_r.read_wgt) begin
      token_out.weight = wgt_word[t2_r.wgt_lane*32+:32];
    end
    if (token_bad || token_killed) begin
      token_out.index  = '0;
      token_out.weight = '0;
      token_out.no_row = 1'b1;
      token_out.poison = 1'b1;
      token_out.reason = token_bad ? bad_reason : kill_reason;
    end
  end

  always_comb begin
    o_end = '0;
    o_end.valid = token_bad;
    o_end.job = t2_r.token.job_slot;
    o_end.reason = bad_reason;
    o_end.pos = t2_r.pos;
  end

  // Each buffer word is counted once, at its first read, and a failed beat never
  assign o_ecc_single = 2'(t2_valid_r && t2_r.read_idx && t2_r.idx_first_use && !t2_r.idx_fail
      && idx_single) + 2'(t2_valid_r && t2_r.read_wgt && t2_r.wgt_first_use && !t2_r.wgt_fail
      && wgt_single);
  assign o_ecc_double = 2'(t2_valid_r && t2_r.read_idx && t2_r.idx_first_use && !t2_r.idx_fail
      && idx_double) + 2'(t2_valid_r && t2_r.read_wgt && t2_r.wgt_first_use && !t2_r.wgt_fail
      && wgt_double);

  // Row numbers of delta tokens
  assign decode = t2_r.delta && t2_r.read_idx && !token_bad && !token_killed;

  nh_csr_decode u_decode (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (t2_valid_r),
      .i_token (token_out),
      .i_decode(decode),
      .i_base  (t2_r.base),
      .o_valid (t3_valid),
      .o_token (t3_token)
  );

  nh_fifo #(
      .WIDTH($bits(token_t)),
      .DEPTH(TOKEN_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(t3_valid),
      .o_push_ready(token_push_ready),
      .i_push_data (t3_token),
      .o_pop_valid (o_token_valid),
      .i_pop_ready (i_token_ready),
      .o_pop_data  (o_token),
      .o_count     (token_count),
      .o_empty     (unused_token_empty),
      .o_full      (unused_token_full)
  );

  assign o_credit = (token_count + TOKEN_COUNT_W'(t1_valid_r) + TOKEN_COUNT_W'(t2_valid_r)
      + TOKEN_COUNT_W'(t3_valid)) < TOKEN_COUNT_W'(TOKEN_DEPTH);

  // Which ring a token came from matters only in the read stage
  logic unused_bits;
  assign unused_bits = t2_r.short_bag;

  // Jobs with a token still being read, so that their end waits for a late
  // uncorrectable word
  always_comb begin
    o_reading = '0;
    if (t1_valid_r && (t1_r.read_idx || t1_r.read_wgt)) begin
      o_reading[t1_r.token.job_slot] = 1'b1;
    end
    if (t2_valid_r && (t2_r.read_idx || t2_r.read_wgt)) begin
      o_reading[t2_r.token.job_slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_pick_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> o_credit)
  else $error("nh_csr_token: token picked without room");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t3_valid |-> token_push_ready)
  else $error("nh_csr_token: token queue overflow");

  a_token_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_token_valid && !i_token_ready |=> o_token_valid && $stable(
      o_token
  ))
  else $error("nh_csr_token: token changed before it was taken");
`endif

endmodule
