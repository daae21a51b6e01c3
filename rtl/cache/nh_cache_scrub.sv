// Scrub of data RAM words with an error in a cache bank. The first read of a
// sector that finds a corrected or an uncorrectable word takes a slot and
// sends an op down the lookup pipeline that drops the line, so the sector is
// read again from memory. Reads of a sector that holds a slot are not
// counted, and the slot is held until every hit decided before the drop has
// read the RAM, so one bad word counts once.
module nh_cache_scrub
  import nh_pkg::*;
  import nh_cache_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded data RAM reads
    input  logic                     i_read_valid,
    input  logic                     i_read_single,
    input  logic                     i_read_double,
    input  logic [SECTOR_ADDR_W-1:0] i_read_sector,
    output logic                     o_count_single,
    output logic                     o_count_double,

    // Drop op into the lookup pipeline
    output logic                     o_op_valid,
    output logic [SECTOR_ADDR_W-1:0] o_op_sector,
    input  logic                     i_op_taken
);

  // The drop is decided three cycles after its op is taken, and a hit decided
  // up to then reads the RAM three cycles later
  localparam int SLOTS = 2;
  localparam int SETTLE = 6;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int TIMER_W = $clog2(SETTLE + 1);

  logic [        SLOTS-1:0] valid_r;
  logic [        SLOTS-1:0] send_r;
  logic [SECTOR_ADDR_W-1:0] sector_r   [SLOTS];
  logic [      TIMER_W-1:0] timer_r    [SLOTS];
  logic [        SLOTS-1:0] match;
  logic                     free_found;
  logic [       SLOT_W-1:0] free_slot;
  logic [       SLOT_W-1:0] send_slot;
  logic                     counted;
  logic                     start;

  // Count unless the sector already holds a slot
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      match[slot] = valid_r[slot] && sector_r[slot] == i_read_sector;
    end
  end

  assign counted = i_read_valid && (i_read_single || i_read_double) && !(|match);
  assign o_count_single = counted && !i_read_double;
  assign o_count_double = counted && i_read_double;

  // A slot for a newly counted sector; with none free the sector is counted
  // again on its next read and takes a slot then
  nh_find_first #(
      .N(SLOTS)
  ) u_free (
      .i_vec   (~valid_r),
      .o_found (free_found),
      .o_idx   (free_slot),
      .o_onehot()
  );

  assign start = counted && free_found;

  // Ops waiting to go in
  nh_find_first #(
      .N(SLOTS)
  ) u_send (
      .i_vec   (send_r),
      .o_found (o_op_valid),
      .o_idx   (send_slot),
      .o_onehot()
  );

  assign o_op_sector = sector_r[send_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      send_r  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        timer_r[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (start && free_slot == SLOT_W'(slot)) begin
          valid_r[slot] <= 1'b1;
          send_r[slot]  <= 1'b1;
        end else if (i_op_taken && send_slot == SLOT_W'(slot)) begin
          send_r[slot]  <= 1'b0;
          timer_r[slot] <= TIMER_W'(SETTLE);
        end else if (valid_r[slot] && !send_r[slot]) begin
          if (timer_r[slot] == '0) begin
            valid_r[slot] <= 1'b0;
          end else begin
            timer_r[slot] <= timer_r[slot] - 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (start && free_slot == SLOT_W'(slot)) begin
        sector_r[slot] <= i_read_sector;
      end
    end
  end

`ifndef SYNTHESIS
  a_taken_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_taken |-> o_op_valid)
  else $error("nh_cache_scrub: drop op taken while none was offered");

  a_one_slot_per_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("nh_cache_scrub: one sector holds two slots");

  a_send_in_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send_r & ~valid_r) == '0)
  else $error("nh_cache_scrub: op waiting in a free slot");
`endif

endmodule
