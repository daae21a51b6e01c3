// Row numbers of delta jobs. Tokens pass through one register stage here, in
// pick order. We keep a running row number per window slot, loaded from the
// bag's base at its first token, and add each delta token's sign-extended
// code to it, so a slot's next token sees the sum of its bag's codes so far.
// Tokens of absolute-index jobs, markers and poisoned tokens go through
// unchanged and leave the running value alone.
module nh_csr_decode
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tokens with their code in the low bits of the index
    input logic                   i_valid,
    input token_t                 i_token,
    input logic                   i_decode,
    input logic   [ROW_NUM_W-1:0] i_base,

    // Tokens with row numbers
    output logic   o_valid,
    output token_t o_token
);

  logic                                     valid_r;
  token_t                                   token_r;
  logic                                     decode_r;
  logic   [   ROW_NUM_W-1:0]                base_r;
  logic   [WINDOW_SLOTS-1:0][ROW_NUM_W-1:0] row_r;
  logic   [   ROW_NUM_W-1:0]                row_before;
  logic   [   ROW_NUM_W-1:0]                row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      token_r  <= '0;
      decode_r <= 1'b0;
      base_r   <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        token_r  <= i_token;
        decode_r <= i_decode;
        base_r   <= i_base;
      end
    end
  end

  // Running sum, modulo 2^32
  assign row_before = token_r.first ? base_r : row_r[token_r.win_slot];
  assign row = row_before + token_r.index[ROW_NUM_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else begin
      if (valid_r && decode_r) begin
        row_r[token_r.win_slot] <= row;
      end
    end
  end

  always_comb begin
    o_token = token_r;
    if (decode_r) begin
      o_token.index = INDEX_W'(row);
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  a_decode_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_decode |-> !i_token.no_row && !i_token.poison && !i_token.eoj)
  else $error("nh_csr_decode: delta code on a token without a row");

  a_code_sign_extended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_decode |-> i_token.index[INDEX_W-1:ROW_NUM_W-1] == '0
      || i_token.index[INDEX_W-1:ROW_NUM_W-1] == '1)
  else $error("nh_csr_decode: code not sign-extended");

  a_row_unsigned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && decode_r |-> o_token.index[INDEX_W-1:ROW_NUM_W] == '0)
  else $error("nh_csr_decode: row number not zero-extended");
`endif

endmodule
