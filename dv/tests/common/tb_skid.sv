// nh_skid against an in-order channel model: random, streaming, reset
module tb_skid #(
    parameter int CYCLES = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int WIDTH = 24;

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  nh_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  int delivered;
  bit sent;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_skid: %s", what);
  endtask

  typedef struct {
    int cycles;
    int send;
    int take;
    bit reset_after;
  } phase_t;

  localparam int PHASES = 4;
  localparam int STREAM_CYCLES = 200;

  // The sender holds valid and data until taken, as AXI requires. Phases:
  // random with a reset, random again, streaming (one word a cycle once the
  // first is through), drain.
  initial begin
    phase_t phases[PHASES];
    int streamed;
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    delivered = 0;
    sent = 1'b0;
    streamed = 0;
    phases[0] = '{CYCLES, 60, 50, 1'b1};
    phases[1] = '{CYCLES, 50, 80, 1'b0};
    phases[2] = '{STREAM_CYCLES + 2, 100, 100, 1'b0};
    phases[3] = '{4, 0, 100, 1'b0};

    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      for (int cycle = 0; cycle < phases[phase].cycles; cycle++) begin
        @(negedge i_clk);
        if (model.size() > 2) fail($sformatf("%0d words inside a two-entry buffer", model.size()));
        if (out_valid && (model.size() == 0 || out_data !== model[0])) begin
          fail($sformatf(
               "output %h, model %s",
               out_data,
               (model.size() > 0) ? $sformatf(
                   "%h", model[0]
               ) : "empty"
               ));
        end
        if (phase == 2 && cycle == 2) streamed = delivered;
        if (!in_valid || sent) begin
          in_valid = tb_common_pkg::chance(phases[phase].send);
          in_data  = WIDTH'($urandom());
        end
        out_ready = tb_common_pkg::chance(phases[phase].take);
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          delivered++;
        end
        sent = in_valid && in_ready;
        if (sent) model.push_back(in_data);
        if (phase == 2 && cycle == STREAM_CYCLES + 1) streamed = delivered - streamed;
      end

      if (phases[phase].reset_after) begin
        @(negedge i_clk);
        rst_n = 1'b0;
        in_valid = 1'b0;
        out_ready = 1'b0;
        @(negedge i_clk);
        rst_n = 1'b1;
        sent  = 1'b0;
        model.delete();
      end
    end

    if (streamed != STREAM_CYCLES) begin
      fail($sformatf("%0d words in %0d streaming cycles", streamed, STREAM_CYCLES));
    end
    if (model.size() != 0) fail("words left after draining");
    o_done = 1'b1;
  end

endmodule
