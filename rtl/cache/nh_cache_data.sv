// Data RAM of a cache bank in two halves by set bit 1, each with a fill write
// buffer. A hit read from the write stage has the half for its cycle and a
// buffered fill takes any cycle the half is free, so the bank's decide stage
// sends hits round again while a half's buffer is full.
module nh_cache_data
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Fill data from the two read ports
    input  logic        [NUM_READ_PORTS-1:0]                 i_fill_valid,
    output logic        [NUM_READ_PORTS-1:0]                 o_fill_ready,
    input  fill_write_t [NUM_READ_PORTS-1:0]                 i_fill,
    output logic        [        HALVES-1:0]                 o_fill_full,
    output logic        [        HALVES-1:0]                 o_landed_valid,
    output logic        [        HALVES-1:0][    MSHR_W-1:0] o_landed_mshr,
    output logic        [        HALVES-1:0][BANK_SET_W-1:0] o_landed_set,
    output logic        [        HALVES-1:0][     WAY_W-1:0] o_landed_way,

    // Hit read, and its decoded word two cycles later
    input  logic                     i_read_valid,
    input  logic [   BANK_SET_W-1:0] i_read_set,
    input  logic [        WAY_W-1:0] i_read_way,
    input  logic [SECTOR_ADDR_W-1:0] i_read_sector,
    input  logic [   ROB_SLOT_W-1:0] i_read_slot,
    output logic                     o_read_valid,
    output logic [     SECTOR_W-1:0] o_read_data,
    output logic                     o_read_single,
    output logic                     o_read_double,
    output logic [SECTOR_ADDR_W-1:0] o_read_sector,
    output logic [   ROB_SLOT_W-1:0] o_read_slot,

    // Double error of the hit read's word as it leaves the RAM, a cycle
    // before the decoded word
    output logic                     o_early_valid,
    output logic                     o_early_double,
    output logic [SECTOR_ADDR_W-1:0] o_early_sector,
    output logic [   ROB_SLOT_W-1:0] o_early_slot,

    // Error injection
    output logic                   o_data_we,
    input  logic [DATA_CODE_W-1:0] i_data_flip
);

  localparam int FILL_DEPTH = 2;
  localparam int FILL_COUNT_W = $clog2(FILL_DEPTH + 1);

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [BANK_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [DATA_CODE_W-1:0] code;
  } fill_entry_t;

  // Line address within a half: the set bits above the half bit, then the way
  function automatic logic [HALF_ADDR_W-1:0] line_addr(input logic [BANK_SET_W-2:0] set_upper,
                                                       input logic [WAY_W-1:0] way);
    return {set_upper, way};
  endfunction

  logic        [NUM_READ_PORTS-1:0][DATA_CODE_W-1:0] fill_code;
  logic        [        HALVES-1:0][DATA_CODE_W-1:0] half_rdata;
  logic        [        HALVES-1:0]                  fill_head_valid;
  fill_entry_t [        HALVES-1:0]                  fill_head;
  logic        [        HALVES-1:0]                  fill_write;
  logic        [        HALVES-1:0]                  hit_read;
  logic        [        HALVES-1:0]                  fill_push;
  fill_entry_t [        HALVES-1:0]                  fill_push_data;
  logic        [        HALVES-1:0]                  fill_push_ready;
  logic        [        HALVES-1:0]                  port_turn_r;
  logic        [        HALVES-1:0]                  half_pick;
  logic        [        HALVES-1:0]                  inject_half;

  for (genvar port = 0; port < NUM_READ_PORTS; port++) begin : g_fill_enc
    nh_secded_enc_wide #(
        .DATA_W   (SECTOR_W),
        .GRANULE_W(DATA_GRANULE_W)
    ) u_enc (
        .i_data(i_fill[port].data),
        .o_code(fill_code[port])
    );
  end

  // The flip goes to the first half written in the cycle
  assign o_data_we = |fill_write;
  assign inject_half[0] = fill_write[0];
  assign inject_half[1] = fill_write[1] && !fill_write[0];

  for (genvar half = 0; half < HALVES; half++) begin : g_half
    logic [NUM_READ_PORTS-1:0] port_want;
    logic [  FILL_COUNT_W-1:0] count;

    // The two ports share the half's buffer and take turns
    always_comb begin
      for (int port = 0; port < NUM_READ_PORTS; port++) begin
        port_want[port] = i_fill_valid[port] && i_fill[port].set[1] == 1'(half);
      end
    end

    assign half_pick[half] = port_want[1] && (!port_want[0] || port_turn_r[half]);
    assign fill_push[half] = |port_want && fill_push_ready[half];
    assign fill_push_data[half].mshr = i_fill[half_pick[half]].mshr;
    assign fill_push_data[half].set = i_fill[half_pick[half]].set[SET_W-1:1];
    assign fill_push_data[half].way = i_fill[half_pick[half]].way;
    assign fill_push_data[half].code = fill_code[half_pick[half]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_turn_r[half] <= 1'b0;
      end else if (fill_push[half] && &port_want) begin
        port_turn_r[half] <= !half_pick[half];
      end
    end

    nh_fifo #(
        .WIDTH($bits(fill_entry_t)),
        .DEPTH(FILL_DEPTH)
    ) u_fill (
        .i_clk,
        .i_rst_n,
        .i_push_valid(fill_push[half]),
        .o_push_ready(fill_push_ready[half]),
        .i_push_data (fill_push_data[half]),
        .o_pop_valid (fill_head_valid[half]),
        .i_pop_ready (fill_write[half]),
        .o_pop_data  (fill_head[half]),
        .o_count     (count),
        .o_empty     (),
        .o_full      (o_fill_full[half])
    );

    // A hit read wins the half, a buffered fill takes the free cycle
    assign hit_read[half]   = i_read_valid && i_read_set[0] == 1'(half);
    assign fill_write[half] = fill_head_valid[half] && !hit_read[half];

    nh_ram_1rw #(
        .DEPTH     (HALF_LINES),
        .WIDTH     (DATA_CODE_W),
        .HOLD_RDATA(1'b0)
    ) u_ram (
        .i_clk,
        .i_en(hit_read[half] || fill_write[half]),
        .i_we(fill_write[half]),
        .i_addr(fill_write[half] ? line_addr(
            fill_head[half].set[BANK_SET_W-1:1], fill_head[half].way
        ) : line_addr(
            i_read_set[BANK_SET_W-1:1], i_read_way
        )),
        .i_wdata(fill_head[half].code ^ (inject_half[half] ? i_data_flip : '0)),
        .o_rdata(half_rdata[half])
    );

    assign o_landed_valid[half] = fill_write[half];
    assign o_landed_mshr[half]  = fill_head[half].mshr;
    assign o_landed_set[half]   = fill_head[half].set;
    assign o_landed_way[half]   = fill_head[half].way;

    logic [FILL_COUNT_W-1:0] unused_count;
    assign unused_count = count;
  end

  always_comb begin
    for (int port = 0; port < NUM_READ_PORTS; port++) begin
      o_fill_ready[port] = i_fill_valid[port] && fill_push[i_fill[port].set[1]]
          && (half_pick[i_fill[port].set[1]] == 1'(port));
    end
  end

  // RAM output, decoded in its own cycle and then registered. The double
  // error flag leaves at once as well, so that a refetch can be on AR as soon
  // as a miss of the same lookup would be.
  logic                     read_valid_r;
  logic                     read_half_r;
  logic [SECTOR_ADDR_W-1:0] read_sector_r;
  logic [   ROB_SLOT_W-1:0] read_slot_r;
  logic [     SECTOR_W-1:0] read_data;
  logic                     read_single;
  logic                     read_double;
  logic                     decoded_valid_r;
  logic [     SECTOR_W-1:0] data_r;
  logic                     single_r;
  logic                     double_r;

  nh_secded_dec_wide #(
      .DATA_W   (SECTOR_W),
      .GRANULE_W(DATA_GRANULE_W)
  ) u_dec (
      .i_code        (half_rdata[read_half_r]),
      .o_data        (read_data),
      .o_single      (read_single),
      .o_double      (read_double),
      .o_single_count()
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      decoded_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_read_valid;
      decoded_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_half_r   <= i_read_set[0];
    read_sector_r <= i_read_sector;
    read_slot_r   <= i_read_slot;
    if (read_valid_r) begin
      data_r   <= read_data;
      single_r <= read_single;
      double_r <= read_double;
    end
    o_read_sector <= read_sector_r;
    o_read_slot   <= read_slot_r;
  end

  assign o_read_valid   = decoded_valid_r;
  assign o_read_data    = data_r;
  assign o_read_single  = single_r;
  assign o_read_double  = double_r;

  assign o_early_valid  = read_valid_r;
  assign o_early_double = read_double;
  assign o_early_sector = read_sector_r;
  assign o_early_slot   = read_slot_r;

`ifndef SYNTHESIS
  for (genvar half = 0; half < HALVES; half++) begin : g_checks
    a_fill_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_push[half] |-> fill_push_ready[half])
    else $error("nh_cache_data: fill pushed into a full buffer");

    a_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hit_read[half] && fill_write[half]))
    else $error("nh_cache_data: hit read and fill write in one cycle");
  end

  a_fill_ready_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_fill_ready[0] && o_fill_ready[1] && i_fill[0].set[1] == i_fill[1].set[1]))
  else $error("nh_cache_data: two fills taken into one half buffer");
`endif

endmodule
