// Testbench top: a driver that streams operands into the square root and
// division and writes every result to a file, and the whole update unit
// driven from Python
module tb_upd
  import nh_fp_pkg::*;
  import nh_pkg::job_ctx_t;
  import nh_pkg::final_beat_t;
  import nh_pkg::err_event_t;
  import nh_pkg::ecc_count_t;
  import nh_pkg::ecc_inject_t;
  import nh_pkg::NUM_JOB_SLOTS;
#(
    parameter int      LANES       = 8,
    parameter int      DEPTH       = 1 << 19,
    parameter int      WATCHDOG    = 1000,
    parameter realtime HALF_PERIOD = 1.25ns
) (
    input logic i_rst_n,

    // A run starts when i_start rises and ends with o_done, which falls with i_start
    input logic        i_start,
    input logic [ 1:0] i_mode,
    input logic [31:0] i_base,
    input logic [31:0] i_stride,
    input logic [31:0] i_count,
    input logic        i_gaps,

    output logic        o_clk,
    output logic        o_done,
    output logic        o_stalled,
    output logic [31:0] o_sent,
    output logic [31:0] o_received,
    output logic [31:0] o_first_latency,
    output logic [31:0] o_input_cycles,
    output logic [31:0] o_output_cycles,
    output logic [31:0] o_sqrt_latency,
    output logic [31:0] o_div_latency,
    output logic [31:0] o_lanes,
    output logic        o_sqrt_valid,
    output logic        o_div_valid,

    // Update unit
    input  job_ctx_t    [NUM_JOB_SLOTS-1:0] i_upd_job_ctx,
    input  logic                            i_upd_in_valid,
    output logic                            o_upd_in_ready,
    input  final_beat_t                     i_upd_in,
    output logic                            o_upd_out_valid,
    input  logic                            i_upd_out_ready,
    output final_beat_t                     o_upd_out,
    output logic                            o_upd_err_valid,
    input  logic                            i_upd_err_ready,
    output err_event_t                      o_upd_err,
    output ecc_count_t                      o_upd_ecc_count,
    input  ecc_inject_t                     i_upd_ecc_inject,
    output logic                            o_upd_inject_done,
    output logic                            o_upd_chain_issue
);

  localparam int SQRT_LATENCY = 14;
  localparam int DIV_LATENCY = 16;

  // Operands come from a walk over the codes or from the operand file
  typedef enum logic [1:0] {
    MODE_SQRT_WALK = 2'd0,
    MODE_SQRT_LIST = 2'd1,
    MODE_DIV_LIST  = 2'd2
  } mode_t;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_DONE
  } state_t;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  assign o_clk = clk;

  // Units
  logic [ LANES-1:0] sqrt_valid;
  logic [FP32_W-1:0] sqrt_operand   [LANES];
  logic [ LANES-1:0] sqrt_out_valid;
  logic [FP32_W-1:0] sqrt_result    [LANES];
  logic              div_valid;
  logic [FP32_W-1:0] div_a;
  logic [FP32_W-1:0] div_b;
  logic              div_out_valid;
  logic [FP32_W-1:0] div_result;

  // A walk feeds every lane, a list only lane 0
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nh_upd_sqrt #(
        .LATENCY(SQRT_LATENCY)
    ) u_sqrt (
        .i_clk    (clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (sqrt_valid[lane]),
        .i_operand(sqrt_operand[lane]),
        .o_valid  (sqrt_out_valid[lane]),
        .o_result (sqrt_result[lane])
    );
  end

  nh_upd_div #(
      .LATENCY(DIV_LATENCY)
  ) u_div (
      .i_clk   (clk),
      .i_rst_n (i_rst_n),
      .i_valid (div_valid),
      .i_a     (div_a),
      .i_b     (div_b),
      .o_valid (div_out_valid),
      .o_result(div_result)
  );

  nh_upd u_upd (
      .i_clk            (clk),
      .i_rst_n          (i_rst_n),
      .i_job_ctx        (i_upd_job_ctx),
      .i_final_valid    (i_upd_in_valid),
      .o_final_ready    (o_upd_in_ready),
      .i_final          (i_upd_in),
      .o_final_valid    (o_upd_out_valid),
      .i_final_ready    (i_upd_out_ready),
      .o_final          (o_upd_out),
      .o_err_valid      (o_upd_err_valid),
      .i_err_ready      (i_upd_err_ready),
      .o_err_event      (o_upd_err),
      .o_ecc_count      (o_upd_ecc_count),
      .i_ecc_inject     (i_upd_ecc_inject),
      .o_ecc_inject_done(o_upd_inject_done)
  );

  // The scalar chain's issue, for its rate
  assign o_upd_chain_issue = u_upd.chain_issue;

  assign o_sqrt_latency    = SQRT_LATENCY;
  assign o_div_latency     = DIV_LATENCY;
  assign o_lanes           = LANES;
  assign o_sqrt_valid      = |sqrt_out_valid;
  assign o_div_valid       = div_out_valid;

  // Files named by +upd_dir
  string        folder;
  logic  [31:0] operands     [DEPTH];
  int           results_file;

  initial begin
    if (!$value$plusargs("upd_dir=%s", folder)) $fatal(1, "tb_upd: +upd_dir=FOLDER is missing");
  end

  task automatic load_operands(input int words);
    int operands_file;
    int bytes;
    operands_file = $fopen({folder, "/operands.bin"}, "rb");
    if (operands_file == 0) $fatal(1, "tb_upd: %s/operands.bin can't be opened", folder);
    bytes = $fread(operands, operands_file, 0, words);
    $fclose(operands_file);
    if (bytes != 4 * words)
      $fatal(1, "tb_upd: read %0d bytes of operands, want %0d", bytes, 4 * words);
  endtask

  // Driver and collector
  state_t        state;
  mode_t         mode;
  logic          start_seen;
  logic          out_valid;
  logic   [31:0] out_result;
  logic          send;
  logic          gap_r;
  logic   [31:0] step;
  logic   [31:0] base;
  logic   [31:0] stride;
  logic   [31:0] count;
  logic          gaps;
  int            idle;
  int            cycle;
  int            first_in;
  int            last_in;
  int            first_out;
  int            last_out;

  assign out_valid  = (mode == MODE_DIV_LIST) ? div_out_valid : sqrt_out_valid[0];
  assign out_result = (mode == MODE_DIV_LIST) ? div_result : sqrt_result[0];

  always_comb begin
    send = (state == STATE_RUN) && (o_sent < count) && !gap_r;

    step = (mode == MODE_SQRT_WALK) ? LANES : 1;
    div_valid = send && (mode == MODE_DIV_LIST);
    for (int lane = 0; lane < LANES; lane++) begin
      sqrt_valid[lane] = send && (mode == MODE_SQRT_WALK || (mode == MODE_SQRT_LIST && lane == 0));
      sqrt_operand[lane] = (mode == MODE_SQRT_WALK) ? base + (o_sent + lane) * stride : operands[o_sent[18:0]];
    end
    div_a = operands[{o_sent[17:0], 1'b0}];
    div_b = operands[{o_sent[17:0], 1'b1}];
  end

  // The tasks and file handles of the driver need a plain always block
  always @(posedge clk) begin
    start_seen <= i_start;
    gap_r <= gaps && ($urandom_range(3) == 0);
    cycle <= cycle + 1;

    case (state)
      STATE_IDLE: begin
        // The run's settings are taken at its start
        if (i_start && !start_seen) begin
          mode   <= mode_t'(i_mode);
          base   <= i_base;
          stride <= i_stride;
          count  <= i_count;
          gaps   <= i_gaps;
          if (i_count > ((i_mode == MODE_DIV_LIST) ? DEPTH / 2 : DEPTH) && i_mode != MODE_SQRT_WALK) begin
            $fatal(1, "tb_upd: %0d operands do not fit", i_count);
          end
          if (i_mode == MODE_SQRT_WALK && i_count % LANES != 0) begin
            $fatal(1, "tb_upd: a walk of %0d operands is no multiple of %0d lanes", i_count, LANES);
          end
          if (i_mode != MODE_SQRT_WALK) begin
            load_operands((i_mode == MODE_DIV_LIST) ? 2 * i_count : i_count);
          end
          results_file = $fopen({folder, "/results.bin"}, "wb");
          if (results_file == 0) $fatal(1, "tb_upd: %s/results.bin can't be opened", folder);
          o_sent <= '0;
          o_received <= '0;
          o_stalled <= 1'b0;
          idle <= 0;
          state <= (i_count == 0) ? STATE_DONE : STATE_RUN;
        end
      end

      STATE_RUN: begin
        if (send) begin
          o_sent <= o_sent + step;
          if (o_sent == 0) first_in <= cycle;
          last_in <= cycle;
        end
        if (out_valid) begin
          if (mode == MODE_SQRT_WALK) begin
            for (int lane = 0; lane < LANES; lane++) $fwrite(results_file, "%u", sqrt_result[lane]);
          end else begin
            $fwrite(results_file, "%u", out_result);
          end
          o_received <= o_received + step;
          if (o_received == 0) first_out <= cycle;
          last_out <= cycle;
        end

        // Cycle watchdog: a result owed and none for WATCHDOG cycles ends the run
        idle <= (out_valid || o_sent == o_received) ? 0 : idle + 1;
        if (idle >= WATCHDOG) o_stalled <= 1'b1;
        if ((out_valid && o_received + step == count) || idle >= WATCHDOG) state <= STATE_DONE;
      end

      default: begin
        if (results_file != 0) begin
          $fclose(results_file);
          results_file = 0;
        end
        if (!i_start) state <= STATE_IDLE;
      end
    endcase

    if (!i_rst_n) begin
      state <= STATE_IDLE;
      o_sent <= '0;
      o_received <= '0;
      o_stalled <= 1'b0;
      cycle <= 0;
    end
  end

  assign o_done          = (state == STATE_DONE) && (results_file == 0);
  assign o_first_latency = first_out - first_in;
  assign o_input_cycles  = last_in - first_in + 1;
  assign o_output_cycles = last_out - first_out + 1;

  // A result never comes without an operand owed
  a_no_extra_result :
  assert property (@(posedge clk) disable iff (!i_rst_n) out_valid |-> (o_received < o_sent));

endmodule
