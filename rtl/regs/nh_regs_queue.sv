// Queue register file: the 64-byte block of each of the eight queues
//
// nh_regs decodes the AXI4-Lite write and hands over the queue, the offset and
// the data in the cycle the write takes effect. Reads are decoded from the
// accepted read address and return a value that nh_regs registers. When a
// queue reset ends we clear the tail, head, pause and interrupt bits we own,
// while the engine clears its own counts.
module nh_regs_queue
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register write
    input  logic               i_write,
    input  logic [QUEUE_W-1:0] i_write_queue,
    input  logic [        5:0] i_write_offset,
    input  logic [       31:0] i_write_data,
    output logic               o_write_hit,

    // Register read
    input  logic [QUEUE_W-1:0] i_read_queue,
    input  logic [        5:0] i_read_offset,
    output logic               o_read_hit,
    output logic [       31:0] o_read_value,

    // Engine side
    output queue_cfg_t    [NUM_QUEUES-1:0] o_queue_cfg,
    output logic          [NUM_QUEUES-1:0] o_queue_abort,
    output logic          [NUM_QUEUES-1:0] o_queue_reset,
    output logic          [NUM_QUEUES-1:0] o_ways_write,
    input  queue_status_t [NUM_QUEUES-1:0] i_queue_status,
    input  logic          [NUM_QUEUES-1:0] i_cpl_event,
    output logic          [NUM_QUEUES-1:0] o_irq
);

  // Offsets within a queue's 64 bytes
  localparam logic [5:0] Q_RING_BASE_LO = 6'h00;
  localparam logic [5:0] Q_RING_BASE_HI = 6'h04;
  localparam logic [5:0] Q_RING_SIZE = 6'h08;
  localparam logic [5:0] Q_RING_TAIL = 6'h0C;
  localparam logic [5:0] Q_RING_HEAD = 6'h10;
  localparam logic [5:0] Q_CPL_BASE_LO = 6'h14;
  localparam logic [5:0] Q_CPL_BASE_HI = 6'h18;
  localparam logic [5:0] Q_CPL_SIZE = 6'h1C;
  localparam logic [5:0] Q_CPL_HEAD = 6'h20;
  localparam logic [5:0] Q_CPL_TAIL = 6'h24;
  localparam logic [5:0] Q_WEIGHT = 6'h28;
  localparam logic [5:0] Q_QCTRL = 6'h2C;
  localparam logic [5:0] Q_QSTATUS = 6'h30;
  localparam logic [5:0] Q_IRQ_EN = 6'h34;
  localparam logic [5:0] Q_IRQ_STATUS = 6'h38;
  localparam logic [5:0] Q_CACHE_WAYS = 6'h3C;

  logic [NUM_QUEUES-1:0][ADDR_W-1:0] ring_base_r;
  logic [NUM_QUEUES-1:0][RING_SIZE_W-1:0] ring_size_r;
  logic [NUM_QUEUES-1:0][RING_PTR_W-1:0] ring_tail_r;
  logic [NUM_QUEUES-1:0][ADDR_W-1:0] cpl_base_r;
  logic [NUM_QUEUES-1:0][RING_SIZE_W-1:0] cpl_size_r;
  logic [NUM_QUEUES-1:0][RING_PTR_W-1:0] cpl_head_r;
  logic [NUM_QUEUES-1:0][WRR_WEIGHT_W-1:0] weight_r;
  logic [NUM_QUEUES-1:0] enable_r;
  logic [NUM_QUEUES-1:0] pause_r;
  logic [NUM_QUEUES-1:0] irq_en_r;
  logic [NUM_QUEUES-1:0] irq_status_r;
  logic [NUM_QUEUES-1:0] abort_r;
  logic [NUM_QUEUES-1:0] reset_r;
  logic [NUM_QUEUES-1:0] resetting_prev_r;
  logic [NUM_QUEUES-1:0][CACHE_WAYS-1:0] cache_ways_r;
  logic [NUM_QUEUES-1:0] ways_write_r;

  logic [QUEUE_W-1:0] wq;
  logic [31:0] wdata;
  logic [QUEUE_W-1:0] rq;

  assign wq = i_write_queue;
  assign wdata = i_write_data;
  assign rq = i_read_queue;
  assign o_write_hit = (i_write_offset <= Q_CACHE_WAYS);

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_r <= '0;
      ring_size_r <= '0;
      ring_tail_r <= '0;
      cpl_base_r <= '0;
      cpl_size_r <= '0;
      cpl_head_r <= '0;
      weight_r <= {NUM_QUEUES{WRR_WEIGHT_W'(1)}};
      enable_r <= '0;
      pause_r <= '0;
      irq_en_r <= '0;
      irq_status_r <= '0;
      abort_r <= '0;
      reset_r <= '0;
      resetting_prev_r <= '0;
      cache_ways_r <= {NUM_QUEUES{CACHE_WAYS'('1)}};
      ways_write_r <= '0;
    end else begin
      abort_r <= '0;
      reset_r <= '0;
      ways_write_r <= '0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        resetting_prev_r[queue] <= i_queue_status[queue].resetting;
        if (i_cpl_event[queue]) begin
          irq_status_r[queue] <= 1'b1;
        end
        if (resetting_prev_r[queue] && !i_queue_status[queue].resetting) begin
          ring_tail_r[queue] <= '0;
          cpl_head_r[queue] <= '0;
          pause_r[queue] <= 1'b0;
          irq_status_r[queue] <= 1'b0;
        end
      end
      if (i_write) begin
        unique case (i_write_offset)
          Q_RING_BASE_LO: ring_base_r[wq][31:6] <= wdata[31:6];
          Q_RING_BASE_HI: ring_base_r[wq][47:32] <= wdata[15:0];
          Q_RING_SIZE: ring_size_r[wq] <= wdata[RING_SIZE_W-1:0];
          Q_RING_TAIL: ring_tail_r[wq] <= wdata[RING_PTR_W-1:0];
          Q_CPL_BASE_LO: cpl_base_r[wq][31:5] <= wdata[31:5];
          Q_CPL_BASE_HI: cpl_base_r[wq][47:32] <= wdata[15:0];
          Q_CPL_SIZE: cpl_size_r[wq] <= wdata[RING_SIZE_W-1:0];
          Q_CPL_HEAD: cpl_head_r[wq] <= wdata[RING_PTR_W-1:0];
          Q_WEIGHT: weight_r[wq] <= wdata[WRR_WEIGHT_W-1:0];
          Q_QCTRL: begin
            enable_r[wq] <= wdata[0];
            pause_r[wq]  <= wdata[1] || wdata[2] || wdata[3];
            abort_r[wq]  <= wdata[2] || wdata[3];
            reset_r[wq]  <= wdata[3];
          end
          Q_IRQ_EN: irq_en_r[wq] <= wdata[0];
          Q_CACHE_WAYS: begin
            cache_ways_r[wq] <= wdata[CACHE_WAYS-1:0];
            ways_write_r[wq] <= 1'b1;
          end
          Q_IRQ_STATUS: begin
            if (wdata[0] && !i_cpl_event[wq]) begin
              irq_status_r[wq] <= 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Configuration to the queue manager
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      o_queue_cfg[queue].ring_base = ring_base_r[queue];
      o_queue_cfg[queue].ring_size_log2 = ring_size_r[queue];
      o_queue_cfg[queue].ring_tail = ring_tail_r[queue];
      o_queue_cfg[queue].cpl_base = cpl_base_r[queue];
      o_queue_cfg[queue].cpl_size_log2 = cpl_size_r[queue];
      o_queue_cfg[queue].cpl_head = cpl_head_r[queue];
      o_queue_cfg[queue].weight = weight_r[queue];
      o_queue_cfg[queue].enable = enable_r[queue];
      o_queue_cfg[queue].pause = pause_r[queue];
      o_queue_cfg[queue].cache_ways = cache_ways_r[queue];
    end
  end

  // The pulse comes with the new value and with the write response
  assign o_ways_write = ways_write_r;
  assign o_queue_abort = abort_r;
  assign o_queue_reset = reset_r;
  assign o_irq = irq_status_r & irq_en_r;

  // Register reads
  always_comb begin
    o_read_hit   = 1'b1;
    o_read_value = '0;
    unique case (i_read_offset)
      Q_RING_BASE_LO: o_read_value = ring_base_r[rq][31:0];
      Q_RING_BASE_HI: o_read_value = 32'(ring_base_r[rq][47:32]);
      Q_RING_SIZE: o_read_value = 32'(ring_size_r[rq]);
      Q_RING_TAIL: o_read_value = 32'(ring_tail_r[rq]);
      Q_RING_HEAD: o_read_value = 32'(i_queue_status[rq].ring_head);
      Q_CPL_BASE_LO: o_read_value = cpl_base_r[rq][31:0];
      Q_CPL_BASE_HI: o_read_value = 32'(cpl_base_r[rq][47:32]);
      Q_CPL_SIZE: o_read_value = 32'(cpl_size_r[rq]);
      Q_CPL_HEAD: o_read_value = 32'(cpl_head_r[rq]);
      Q_CPL_TAIL: o_read_value = 32'(i_queue_status[rq].cpl_tail);
      Q_WEIGHT: o_read_value = 32'(weight_r[rq]);
      Q_QCTRL: o_read_value = {30'b0, pause_r[rq], enable_r[rq]};
      Q_QSTATUS:
      o_read_value = {
        25'b0,
        i_queue_status[rq].jobs_in_flight,
        i_queue_status[rq].busy,
        i_queue_status[rq].resetting,
        i_queue_status[rq].paused,
        enable_r[rq]
      };
      Q_IRQ_EN: o_read_value = {31'b0, irq_en_r[rq]};
      Q_IRQ_STATUS: o_read_value = {31'b0, irq_status_r[rq]};
      Q_CACHE_WAYS: o_read_value = 32'(cache_ways_r[rq]);
      default: o_read_hit = 1'b0;
    endcase
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(i_write && i_write_offset == Q_CACHE_WAYS) |=> $stable(
      cache_ways_r
  ))
  else $error("CACHE_WAYS changed without a write to it");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> o_write_hit)
  else $error("queue register write past the last register");
`endif

endmodule
