// Cover points of delta jobs, raised by the bench once the job has matched the model
module nh_tb_delta_cover (
    input logic        i_clk,
    input logic [15:0] i_events
);

  // Code width by index width, each a delta job that ran to its end
  cp_delta_code8_idx32 :
  cover property (@(posedge i_clk) i_events[0]);

  cp_delta_code8_idx64 :
  cover property (@(posedge i_clk) i_events[1]);

  cp_delta_code16_idx32 :
  cover property (@(posedge i_clk) i_events[2]);

  cp_delta_code16_idx64 :
  cover property (@(posedge i_clk) i_events[3]);

  cp_delta_code32_idx32 :
  cover property (@(posedge i_clk) i_events[4]);

  cp_delta_code32_idx64 :
  cover property (@(posedge i_clk) i_events[5]);

  // Decoded rows
  cp_delta_row_skipped :
  cover property (@(posedge i_clk) i_events[6]);

  cp_delta_row_poisoned :
  cover property (@(posedge i_clk) i_events[7]);

  cp_delta_wrap :
  cover property (@(posedge i_clk) i_events[8]);

  // Base faults, each ending its job early
  cp_delta_base_slverr :
  cover property (@(posedge i_clk) i_events[9]);

  cp_delta_base_decerr :
  cover property (@(posedge i_clk) i_events[10]);

  cp_delta_base_timeout :
  cover property (@(posedge i_clk) i_events[11]);

  cp_delta_base_double :
  cover property (@(posedge i_clk) i_events[12]);

endmodule
