// Macro model checks held off until reset is released in a gate-level run
module nh_gates_reset_window (
    input logic i_rst_n
);

  // The flops of the netlist are unknown until the first clock edge under
  // reset, so the RAM enables that they drive are unknown at that edge and
  // the checks of the macro models would fire before reset could act. We
  // turn the checks inside nh_top off until reset is released.
  initial begin
    $assertoff(0, nh_top);
  end

  always @(posedge i_rst_n) begin
    $asserton(0, nh_top);
  end

endmodule

bind nh_top nh_gates_reset_window u_reset_window (.i_rst_n(i_rst_n));
