// Invalidate commands. A command is taken only once its queue has no job in
// flight, needs no job slot, and sends one range or whole-cache invalidate to
// nh_cache. When the cache reports the invalidate done, the command hands its
// completion record to nh_qmgr_cpl and ends when that record retires.
module nh_qmgr_cmd
  import nh_pkg::*;
  import nh_qmgr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command taken from its holding register
    input  logic                       i_take_cmd,
    input  logic      [   QUEUE_W-1:0] i_grant_queue,
    input  job_desc_t [NUM_QUEUES-1:0] i_hold_desc,
    output logic                       o_idle,

    // Cache invalidate
    output logic     o_inv_valid,
    input  logic     i_inv_ready,
    output inv_req_t o_inv,
    input  logic     i_inv_done,

    // Completion record
    output logic                 o_cmd_valid,
    input  logic                 i_cmd_ready,
    output logic [  QUEUE_W-1:0] o_cmd_queue,
    output logic [          3:0] o_cmd_opcode,
    output logic [JOB_TAG_W-1:0] o_cmd_tag,
    input  logic                 i_cmd_retire
);

  inv_state_e                   inv_state_r;
  logic       [    QUEUE_W-1:0] inv_queue_r;
  logic       [            3:0] inv_opcode_r;
  logic       [  JOB_TAG_W-1:0] inv_tag_r;
  logic       [     ADDR_W-1:0] inv_end_r;
  logic       [     ADDR_W-1:0] inv_begin_r;
  logic                         inv_wraps;
  logic                         inv_empty;
  logic                         inv_covers;
  logic       [SECTOR_ADDR_W:0] inv_limit;
  inv_req_t                     inv_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inv_state_r <= INV_IDLE;
    end else begin
      unique case (inv_state_r)
        INV_IDLE: begin
          if (i_take_cmd) begin
            inv_state_r <= INV_PREP;
          end
        end
        INV_PREP: inv_state_r <= INV_SEND;
        INV_SEND: begin
          if (i_inv_ready) begin
            inv_state_r <= i_inv_done ? INV_RECORD : INV_WAIT;
          end
        end
        INV_WAIT: begin
          if (i_inv_done) begin
            inv_state_r <= INV_RECORD;
          end
        end
        INV_RECORD: begin
          if (i_cmd_ready) begin
            inv_state_r <= INV_WRITTEN;
          end
        end
        INV_WRITTEN: begin
          if (i_cmd_retire) begin
            inv_state_r <= INV_IDLE;
          end
        end
        default:  inv_state_r <= INV_IDLE;
      endcase
    end
  end

  // The limit is exclusive, so it rounds the end byte up to a sector, and the
  // cache counts it modulo the sector space. An end below the start wraps
  // round the top, and a range that reaches every sector goes as all.
  assign inv_limit = (SECTOR_ADDR_W + 1)'(inv_end_r[ADDR_W-1:SECTOR_OFFSET_W])
      + (SECTOR_ADDR_W + 1)'(inv_end_r[SECTOR_OFFSET_W-1:0] != '0);
  assign inv_wraps = inv_end_r < inv_begin_r;
  assign inv_empty = inv_end_r == inv_begin_r;
  assign inv_covers = inv_wraps ? inv_limit >= (SECTOR_ADDR_W + 1)'(inv_r.start)
      : inv_limit[SECTOR_ADDR_W] && inv_r.start == '0;

  always_ff @(posedge i_clk) begin
    if (i_take_cmd) begin
      inv_queue_r  <= i_grant_queue;
      inv_opcode_r <= i_hold_desc[i_grant_queue].opcode;
      inv_tag_r    <= i_hold_desc[i_grant_queue].tag;
      inv_r.all    <= i_hold_desc[i_grant_queue].opcode == OP_INV_ALL;
      inv_r.start  <= i_hold_desc[i_grant_queue].offsets_addr[ADDR_W-1:SECTOR_OFFSET_W];
      inv_end_r    <= i_hold_desc[i_grant_queue].indices_addr;
      inv_begin_r  <= i_hold_desc[i_grant_queue].offsets_addr;
    end
    if (inv_state_r == INV_PREP) begin
      inv_r.limit <= inv_empty ? inv_r.start : inv_limit[SECTOR_ADDR_W-1:0];
      if (!inv_empty && inv_covers) begin
        inv_r.all <= 1'b1;
      end
    end
  end

  assign o_idle = inv_state_r == INV_IDLE;
  assign o_inv_valid = inv_state_r == INV_SEND;
  assign o_inv = inv_r;
  assign o_cmd_valid = inv_state_r == INV_RECORD;
  assign o_cmd_queue = inv_queue_r;
  assign o_cmd_opcode = inv_opcode_r;
  assign o_cmd_tag = inv_tag_r;

`ifndef SYNTHESIS
  // A simulator may see a clock edge before reset is applied, so the checks
  // start with the first reset edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  a_inv_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_inv_valid && !i_inv_ready |=> o_inv_valid && $stable(
      o_inv
  ))
  else $error("nh_qmgr_cmd: invalidate changed before it was accepted");

  a_inv_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_inv_done |-> inv_state_r == INV_WAIT || inv_state_r == INV_SEND && i_inv_ready)
  else $error("nh_qmgr_cmd: invalidate done without an invalidate");

  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_take_cmd |-> o_idle)
  else $error("nh_qmgr_cmd: command taken while another is under way");

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      {o_cmd_queue, o_cmd_opcode, o_cmd_tag}
  ))
  else $error("nh_qmgr_cmd: completion record changed before it was taken");
`endif

endmodule
