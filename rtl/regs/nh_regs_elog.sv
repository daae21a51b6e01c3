// Error log, per-reason counters and per-RAM SECDED counters
//
// Error events from every unit are taken one per cycle in round-robin order.
// Each one counts against its reason and, unless it is a late response, is
// written into a 32-record SECDED log. The oldest record is read ahead into
// flops so the register block can show it at once; popping it starts the next
// read.
module nh_regs_elog
  import nh_pkg::*;
  import nh_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events from the units
    input  logic       [NUM_ERR_SRCS-1:0] i_err_valid,
    output logic       [NUM_ERR_SRCS-1:0] o_err_ready,
    input  err_event_t [NUM_ERR_SRCS-1:0] i_err_event,

    // Per-RAM outcomes
    input ecc_count_t [NUM_RAMS-1:0] i_ecc_count,

    // Register access
    input  logic                               i_pop,
    input  logic                               i_clear_overflow,
    input  logic       [NUM_REASONS-1:0]       i_clear_err_count,
    input  logic       [   NUM_RAMS-1:0]       i_clear_ecc_single,
    input  logic       [   NUM_RAMS-1:0]       i_clear_ecc_double,
    output logic       [            5:0]       o_count,
    output logic       [           31:0]       o_overflow,
    output logic                               o_head_valid,
    output logic                               o_head_pending,
    output err_event_t                         o_head,
    output logic                               o_head_ecc,
    output logic       [NUM_REASONS-1:0][31:0] o_err_count,
    output logic       [   NUM_RAMS-1:0][31:0] o_ecc_single,
    output logic       [   NUM_RAMS-1:0][31:0] o_ecc_double,

    // Own RAM
    output ecc_count_t        o_ecc_count,
    input  logic              i_inject_arm,
    input  logic              i_inject_double,
    input  logic       [10:0] i_inject_bit,
    output logic              o_inject_done
);

  localparam int LOG_DEPTH = 32;
  localparam int PTR_W = 5;
  localparam int REC_W = $bits(err_event_t);
  localparam int CODE_W = REC_W + nh_secded_check_w(REC_W);

  logic [NUM_ERR_SRCS-1:0] grant;
  logic grant_any;
  err_event_t event_taken;
  logic take;
  logic log_write;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [5:0] count_r;
  logic [31:0] overflow_r;
  logic head_valid_r;
  logic read_s1_r;
  logic read_s2_r;
  logic [CODE_W-1:0] read_code_r;
  err_event_t head_r;
  logic head_ecc_r;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] flip;
  logic [CODE_W-1:0] ram_rdata;
  err_event_t dec_event;
  logic dec_single;
  logic dec_double;
  logic read_start;
  logic pop_fire;

  logic [NUM_REASONS-1:0][31:0] err_count_r;
  logic [NUM_RAMS-1:0][31:0] ecc_single_r;
  logic [NUM_RAMS-1:0][31:0] ecc_double_r;
  ecc_count_t own_count;

  // Event arbitration
  nh_rr_arb #(
      .N(NUM_ERR_SRCS)
  ) u_arb (
      .i_clk,
      .i_rst_n,
      .i_req(i_err_valid),
      .i_take(take),
      .o_grant(grant),
      .o_grant_idx(),
      .o_any(grant_any)
  );

  assign take = grant_any;
  assign o_err_ready = grant;

  // The grant is one-hot, and selecting with it keeps the read inside the nine
  // sources, which the index alone, at four bits, does not
  always_comb begin
    event_taken = '0;
    for (int source = 0; source < NUM_ERR_SRCS; source++) begin
      if (grant[source]) begin
        event_taken = event_taken | i_err_event[source];
      end
    end
  end

  assign log_write = i_rst_n && take && (event_taken.reason != ERR_LATE_RESPONSE)
      && (count_r != 6'(LOG_DEPTH) || pop_fire);

  // Log pointers
  assign pop_fire = i_pop && head_valid_r;
  assign read_start = i_rst_n && !head_valid_r && !read_s1_r && !read_s2_r && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      overflow_r <= '0;
      head_valid_r <= 1'b0;
      read_s1_r <= 1'b0;
      read_s2_r <= 1'b0;
    end else begin
      if (log_write) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + 6'(log_write) - 6'(pop_fire);
      if (i_clear_overflow) begin
        overflow_r <= '0;
      end else if (take && (event_taken.reason != ERR_LATE_RESPONSE) && !log_write) begin
        overflow_r <= overflow_r + 1'b1;
      end
      read_s1_r <= read_start;
      read_s2_r <= read_s1_r;
      if (pop_fire) begin
        head_valid_r <= 1'b0;
      end else if (read_s2_r) begin
        head_valid_r <= 1'b1;
      end
    end
  end

  // Log RAM
  nh_secded_enc #(
      .DATA_W(REC_W)
  ) u_enc (
      .i_data(event_taken),
      .o_code(enc_code)
  );

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_inject (
      .i_clk,
      .i_rst_n,
      .i_arm(i_inject_arm),
      .i_double(i_inject_double),
      .i_bit(i_inject_bit),
      .i_we(log_write),
      .o_flip(flip),
      .o_done(o_inject_done)
  );

  nh_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk,
      .i_re(read_start),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_rdata),
      .i_we(log_write),
      .i_waddr(wr_ptr_r),
      .i_wdata(enc_code ^ flip)
  );

  always_ff @(posedge i_clk) begin
    if (read_s1_r) begin
      read_code_r <= ram_rdata;
    end
  end

  nh_secded_dec #(
      .DATA_W(REC_W)
  ) u_dec (
      .i_code  (read_code_r),
      .o_data  (dec_event),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  always_ff @(posedge i_clk) begin
    if (read_s2_r) begin
      head_r <= dec_event;
      head_ecc_r <= dec_double;
    end
  end

  assign own_count.single = {1'b0, read_s2_r && dec_single};
  assign own_count.double = {1'b0, read_s2_r && dec_double};
  assign o_ecc_count = own_count;

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_count_r  <= '0;
      ecc_single_r <= '0;
      ecc_double_r <= '0;
    end else begin
      for (int reason = 0; reason < NUM_REASONS; reason++) begin
        if (i_clear_err_count[reason]) begin
          err_count_r[reason] <= '0;
        end else if (take && (event_taken.reason == err_reason_e'(reason))) begin
          err_count_r[reason] <= err_count_r[reason] + 1'b1;
        end
      end
      for (int ram = 0; ram < NUM_RAMS; ram++) begin
        if (i_clear_ecc_single[ram]) begin
          ecc_single_r[ram] <= '0;
        end else begin
          ecc_single_r[ram] <= ecc_single_r[ram] + 32'(i_ecc_count[ram].single);
        end
        if (i_clear_ecc_double[ram]) begin
          ecc_double_r[ram] <= '0;
        end else begin
          ecc_double_r[ram] <= ecc_double_r[ram] + 32'(i_ecc_count[ram].double);
        end
      end
    end
  end

  assign o_count = count_r;
  assign o_overflow = overflow_r;
  assign o_head_valid = head_valid_r;
  assign o_head_pending = !head_valid_r && (count_r != '0);
  assign o_head = head_r;
  assign o_head_ecc = head_ecc_r;
  assign o_err_count = err_count_r;
  assign o_ecc_single = ecc_single_r;
  assign o_ecc_double = ecc_double_r;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 6'(LOG_DEPTH))
  else $error("error log count past its depth");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_err_ready))
  else $error("two error sources taken at once");
  for (genvar source = 0; source < NUM_ERR_SRCS; source++) begin : g_hold
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_err_valid[source] && !o_err_ready[source]
                     |=> i_err_valid[source] && $stable(
        i_err_event[source]
    ))
    else $error("error event dropped or changed while waiting");
  end
`endif

endmodule
