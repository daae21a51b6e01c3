// Two-entry skid buffer. Both o_ready and the output are flop outputs, which
// cuts the ready and valid paths, and the second entry catches the word that
// arrives in the cycle the downstream stalls, so a stream runs at full rate.
module nh_skid #(
    parameter int WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;
  logic             take_in;
  logic             take_out;

  assign o_ready  = !skid_valid_r;
  assign take_in  = i_valid && o_ready;
  assign take_out = out_valid_r && i_ready;

  // Output stage refills from the skid entry first, then from the input
  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;
    if (!out_valid_r || take_out) begin
      if (skid_valid_r) begin
        out_valid_nxt  = 1'b1;
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end else begin
        out_valid_nxt = take_in;
        out_data_nxt  = i_data;
      end
    end else if (take_in) begin
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  a_skid_needs_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r)
  else $error("nh_skid: skid entry full with the output empty");

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("nh_skid: output changed before it was taken");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_in |-> !skid_valid_r)
  else $error("nh_skid: input taken with both entries full");
`endif

endmodule
