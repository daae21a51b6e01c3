// nh_fifo against a queue model: random, streaming, fill and drain, reset
module tb_fifo #(
    parameter int DEPTH  = 4,
    parameter int CYCLES = 3000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int WIDTH = 16;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;
  logic               empty;
  logic               full;

  nh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count),
      .o_empty     (empty),
      .o_full      (full)
  );

  logic [WIDTH-1:0] model[$];
  int pops;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_fifo DEPTH=%0d: %s", DEPTH, what);
  endtask

  // Phases: push and pop chances in percent, and whether a reset follows
  typedef struct {
    int cycles;
    int push;
    int pop;
    bit reset_after;
  } phase_t;

  localparam int PHASES = 12;
  localparam int STREAM_CYCLES = 200;

  initial begin
    phase_t phases[PHASES];
    int streamed;
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_data = '0;
    pop_ready = 1'b0;
    pops = 0;
    streamed = 0;

    // Random with a reset in the middle of traffic, fill and drain four
    // times, then streaming, which must move one word a cycle
    phases[0] = '{CYCLES, 50, 50, 1'b0};
    phases[1] = '{DEPTH, 90, 10, 1'b1};
    phases[2] = '{CYCLES, 70, 40, 1'b0};
    for (int round = 0; round < 4; round++) begin
      phases[3+2*round] = '{2 * DEPTH, 100, 0, 1'b0};
      phases[4+2*round] = '{2 * DEPTH, 0, 100, 1'b0};
    end
    phases[11] = '{STREAM_CYCLES + 1, 100, 100, 1'b0};

    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      for (int cycle = 0; cycle < phases[phase].cycles; cycle++) begin
        @(negedge i_clk);
        if (int'(count) != model.size())
          fail($sformatf("count %0d, model %0d", count, model.size()));
        if (empty != (model.size() == 0) || full != (model.size() == DEPTH)) begin
          fail($sformatf("empty %b full %b with %0d words", empty, full, model.size()));
        end
        if (push_ready != (model.size() < DEPTH)) fail("push ready wrong");
        if (pop_valid != (model.size() > 0)) fail("pop valid wrong");
        if (pop_valid && pop_data !== model[0]) begin
          fail($sformatf("head %h, model %h", pop_data, model[0]));
        end
        if (phase == PHASES - 1 && cycle == 1) streamed = pops;
        push_valid = tb_common_pkg::chance(phases[phase].push);
        push_data  = WIDTH'($urandom());
        pop_ready  = tb_common_pkg::chance(phases[phase].pop);
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) model.push_back(push_data);
      end

      if (phases[phase].reset_after) begin
        @(negedge i_clk);
        rst_n = 1'b0;
        push_valid = 1'b0;
        pop_ready = 1'b0;
        @(negedge i_clk);
        rst_n = 1'b1;
        model.delete();
      end
    end

    if (pops - streamed != STREAM_CYCLES) begin
      fail($sformatf("%0d words in %0d streaming cycles", pops - streamed, STREAM_CYCLES));
    end
    o_done = 1'b1;
  end

endmodule
