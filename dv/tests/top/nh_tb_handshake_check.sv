// Handshake rule of one channel: valid stays up and the payload holds until ready
module nh_tb_handshake_check #(
    parameter int    PAYLOAD_W = 1,
    parameter string NAME      = "channel"
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic                 i_ready,
    input  logic [PAYLOAD_W-1:0] i_payload,
    output int                   o_errors
);

  int errors;

  initial errors = 0;
  assign o_errors = errors;

  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid && $stable(
      i_payload
  ))
  else begin
    errors++;
    $display("PROTOCOL %s: valid dropped or payload changed before ready at %0t", NAME, $time);
  end

endmodule
