// Formal harness for nh_csr_decode against a running row number per window
// slot, as Delta-encoded indices defines it
module nh_fv_decode
  import nh_pkg::*;
  import nh_csr_pkg::*;
#(
    parameter bit HELPERS = 1'b1
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_valid,
    input token_t                 i_token,
    input logic                   i_decode,
    input logic   [ROW_NUM_W-1:0] i_base
);

  logic   out_valid;
  token_t out_token;

  nh_csr_decode u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_token (i_token),
      .i_decode(i_decode),
      .i_base  (i_base),
      .o_valid (out_valid),
      .o_token (out_token)
  );

  // Token of the last cycle
  logic                   sent_r;
  token_t                 sent_token_r;
  logic                   sent_decode_r;
  logic   [ROW_NUM_W-1:0] sent_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= 1'b0;
    end else begin
      sent_r <= i_valid;
    end
    sent_token_r  <= i_token;
    sent_decode_r <= i_decode;
    sent_base_r   <= i_base;
  end

  // Running row number of each slot, over the tokens that have left. A slot
  // is known once a decoded token has opened a bag in it since reset.
  logic   [WINDOW_SLOTS-1:0][ROW_NUM_W-1:0] row_r;
  logic   [WINDOW_SLOTS-1:0]                known_r;
  logic   [    WINDOW_W-1:0]                slot;
  logic                                     decoded;
  logic                                     checked;
  logic   [   ROW_NUM_W-1:0]                row_expected;
  token_t                                   token_expected;

  assign slot = sent_token_r.win_slot;
  assign decoded = sent_r && sent_decode_r;
  assign checked = decoded && (sent_token_r.first || known_r[slot]);
  assign row_expected = (sent_token_r.first ? sent_base_r : row_r[slot])
      + sent_token_r.index[ROW_NUM_W-1:0];

  always_comb begin
    token_expected = sent_token_r;
    if (decoded) begin
      token_expected.index = INDEX_W'(row_expected);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (checked) begin
      known_r[slot] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (checked) begin
      row_r[slot] <= row_expected;
    end
  end

  // Fields other than the index
  token_t out_fields;
  token_t expected_fields;

  always_comb begin
    out_fields = out_token;
    out_fields.index = '0;
    expected_fields = sent_token_r;
    expected_fields.index = '0;
  end

  // Bags decoded per slot, for the covers
  logic [WINDOW_SLOTS-1:0][1:0] bags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bags_r <= '0;
    end else if (decoded && sent_token_r.first && bags_r[slot] != 2'd3) begin
      bags_r[slot] <= bags_r[slot] + 2'd1;
    end
  end

`ifdef FORMAL
  // Reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end
  end

  // nh_csr_token asks for no decode of a poisoned token: it clears the flag
  // for a bad or killed token, and a poisoned close reads no index
  always_comb begin
    if (i_valid) begin
      m_decode_clean : assume (!i_decode || !i_token.poison);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      a_valid : assert (out_valid == sent_r);
      if (out_valid) begin
        a_fields : assert (out_fields == expected_fields);
      end
      if (out_valid && !decoded) begin
        a_index_kept : assert (out_token.index == sent_token_r.index);
      end
      if (out_valid && checked) begin
        a_row : assert (out_token.index == INDEX_W'(row_expected));
      end
    end
  end

  // The running value of each known slot, which lets k-induction close
  if (HELPERS) begin : g_helpers
    for (genvar index = 0; index < WINDOW_SLOTS; index++) begin : g_slot
      always_comb begin
        if (i_rst_n && known_r[index]) begin
          h_row : assert (u_dut.row_r[index] == row_r[index]);
        end
      end
    end
  end

  always_comb begin
    c_third_bag :
    cover (i_rst_n && checked && sent_token_r.first && bags_r[slot] == 2'd2
        && row_r[slot] != sent_base_r);
    c_running : cover (i_rst_n && checked && !sent_token_r.first && bags_r[slot] == 2'd2);
    c_wrap :
    cover (i_rst_n && checked && !sent_token_r.first
        && row_expected < row_r[slot] && !sent_token_r.index[ROW_NUM_W-1]);
    c_poison_kept :
    cover (i_rst_n && sent_r && sent_token_r.poison && known_r[slot]
        && bags_r[slot] == 2'd1 && u_dut.row_r[slot] != '0);
  end
`else
  m_decode_clean :
  assume property (@(posedge i_clk) i_valid && i_decode |-> !i_token.poison)
  else $error("nh_fv_decode: decode asked for a poisoned token");

  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid == sent_r)
  else $error("nh_fv_decode: valid %b where %b was sent", $sampled(out_valid), $sampled(sent_r));

  a_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> out_fields == expected_fields)
  else $error("nh_fv_decode: token of slot %0d changed on its way", $sampled(slot));

  a_index_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && !decoded |-> out_token.index == sent_token_r.index)
  else $error("nh_fv_decode: undecoded index changed to %h", $sampled(out_token.index));

  a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && checked |-> out_token.index == INDEX_W'(row_expected))
  else
    $error("nh_fv_decode: row %h, expected %h", $sampled(out_token.index), $sampled(row_expected));
`endif

endmodule
