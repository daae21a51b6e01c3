// Allocation candidates of nh_mshr, one per bank. Each is a free MSHR picked
// ahead of time, so a bank can name its MSHR in the cycle it decides on a
// miss. Picks go in rotation from the one after the last pick, so an index is
// used again only after every other free one, and the two banks never hold
// the same candidate.
module nh_mshr_candidates
  import nh_pkg::*;
#(
    // The names hide the package's on purpose, as in nh_mshr
    /* verilator lint_off VARHIDDEN */
    parameter int NUM_MSHRS = nh_pkg::NUM_MSHRS,
    parameter int MSHR_W = $clog2(NUM_MSHRS)
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // MSHRs that can be picked, and the candidates the banks take
    input logic [  NUM_MSHRS-1:0] i_free,
    input logic [CACHE_BANKS-1:0] i_take,

    // Candidates
    output logic [CACHE_BANKS-1:0] o_valid,
    output logic [CACHE_BANKS-1:0][MSHR_W-1:0] o_idx
);

  logic [CACHE_BANKS-1:0]             cand_valid_r;
  logic [CACHE_BANKS-1:0][MSHR_W-1:0] cand_idx_r;
  logic [     MSHR_W-1:0]             alloc_ptr_r;
  logic [  NUM_MSHRS-1:0]             cand_mask;
  logic [  NUM_MSHRS-1:0]             upper_mask;
  logic [  NUM_MSHRS-1:0]             pick_upper_vec;
  logic [  NUM_MSHRS-1:0]             pick_lower_vec;
  logic                               upper_first_found;
  logic [     MSHR_W-1:0]             upper_first;
  logic                               upper_second_found;
  logic [     MSHR_W-1:0]             upper_second;
  logic                               lower_first_found;
  logic [     MSHR_W-1:0]             lower_first;
  logic                               lower_second_found;
  logic [     MSHR_W-1:0]             lower_second;
  logic                               pick_first_found;
  logic [     MSHR_W-1:0]             pick_first;
  logic                               pick_second_found;
  logic [     MSHR_W-1:0]             pick_second;

  // Free MSHRs above and below the pointer, the current candidates left out
  always_comb begin
    cand_mask = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      if (cand_valid_r[bank]) begin
        cand_mask[cand_idx_r[bank]] = 1'b1;
      end
    end
    for (int mshr = 0; mshr < NUM_MSHRS; mshr++) begin
      upper_mask[mshr] = mshr >= int'(alloc_ptr_r);
    end
  end

  assign pick_upper_vec = i_free & ~cand_mask & upper_mask;
  assign pick_lower_vec = i_free & ~cand_mask & ~upper_mask;

  nh_find_first2 #(
      .N(NUM_MSHRS)
  ) u_pick_upper (
      .i_vec          (pick_upper_vec),
      .o_first_found  (upper_first_found),
      .o_first_idx    (upper_first),
      .o_first_onehot (),
      .o_second_found (upper_second_found),
      .o_second_idx   (upper_second),
      .o_second_onehot()
  );

  nh_find_first2 #(
      .N(NUM_MSHRS)
  ) u_pick_lower (
      .i_vec          (pick_lower_vec),
      .o_first_found  (lower_first_found),
      .o_first_idx    (lower_first),
      .o_first_onehot (),
      .o_second_found (lower_second_found),
      .o_second_idx   (lower_second),
      .o_second_onehot()
  );

  // First two in rotation order
  always_comb begin
    pick_first_found = upper_first_found || lower_first_found;
    pick_first = upper_first_found ? upper_first : lower_first;
    if (upper_second_found) begin
      pick_second_found = 1'b1;
      pick_second = upper_second;
    end else if (upper_first_found) begin
      pick_second_found = lower_first_found;
      pick_second = lower_first;
    end else begin
      pick_second_found = lower_second_found;
      pick_second = lower_second;
    end
  end

  assign o_valid = cand_valid_r;
  assign o_idx   = cand_idx_r;

  // Refill every empty or taken candidate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
      cand_idx_r   <= '0;
      alloc_ptr_r  <= '0;
    end else begin
      logic need_first;
      logic need_second;
      need_first  = !cand_valid_r[0] || i_take[0];
      need_second = !cand_valid_r[1] || i_take[1];
      if (need_first && need_second) begin
        cand_valid_r <= {pick_second_found, pick_first_found};
        cand_idx_r   <= {pick_second, pick_first};
        if (pick_second_found) begin
          alloc_ptr_r <= pick_second + 1'b1;
        end else if (pick_first_found) begin
          alloc_ptr_r <= pick_first + 1'b1;
        end
      end else if (need_first) begin
        cand_valid_r[0] <= pick_first_found;
        cand_idx_r[0]   <= pick_first;
        if (pick_first_found) begin
          alloc_ptr_r <= pick_first + 1'b1;
        end
      end else if (need_second) begin
        cand_valid_r[1] <= pick_first_found;
        cand_idx_r[1]   <= pick_first;
        if (pick_first_found) begin
          alloc_ptr_r <= pick_first + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < CACHE_BANKS; bank++) begin : g_bank_checks
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take[bank] |-> cand_valid_r[bank])
    else $error("nh_mshr: candidate taken while there was none");
  end

  a_candidates_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &cand_valid_r |-> cand_idx_r[0] != cand_idx_r[1])
  else $error("nh_mshr: both banks hold the same candidate");
`endif

endmodule
