// Memory model of one row read port: one 64-byte sector per read
//
// The test answers every accepted read through i_answer with its data, its
// response and the cycle it is due, or drops it. We hold the answered reads
// here and present one that is due whenever the R channel is free, so the
// test does no work in the cycles between reads. A stray response (i_stray)
// belongs to no read of this port, so taking it frees no ID here.
module nh_tb_read_port
  import nh_pkg::*;
#(
    parameter string NAME = "read port"
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [63:0] i_cycle,

    // Read port of the engine
    input  logic                   i_arvalid,
    output logic                   o_arready,
    input  logic [  READ_ID_W-1:0] i_arid,
    input  logic [     ADDR_W-1:0] i_araddr,
    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic [  READ_ID_W-1:0] o_rid,
    output logic [READ_DATA_W-1:0] o_rdata,
    output logic [            1:0] o_rresp,
    output logic                   o_rlast,

    // Settings: chances out of 65,536 per cycle, the accepted count at which
    // ARREADY is held low, and a window of cycles in which it is held low
    input logic [16:0] i_ready_chance,
    input logic [16:0] i_valid_chance,
    input logic        i_block,
    input logic [31:0] i_block_at,
    input logic        i_hold,
    input logic [63:0] i_hold_from,
    input logic [31:0] i_hold_cycles,
    input logic        i_in_order,

    // {accepted count, id, address} of the last accepted read; the count
    // starts from zero at reset
    output logic [32+READ_ID_W+ADDR_W-1:0] o_accept,
    // {data, due, id, resp, drop, number}
    input  logic [ READ_DATA_W+64+READ_ID_W+2+1+32-1:0] i_answer,
    // {data, resp, id, number}: a response due at once, for no accepted read
    input  logic [       READ_DATA_W+2+READ_ID_W+32-1:0] i_stray,
    output logic [                                31:0] o_outstanding,
    // {count, id} of the last response taken; the count starts from zero at reset
    output logic [                     32+READ_ID_W-1:0] o_taken,
    // {count, id} of the last response first presented on R; the count
    // starts from zero at reset
    output logic [                     32+READ_ID_W-1:0] o_offered,
    output int                                          o_errors
);

  typedef struct packed {
    logic [READ_DATA_W-1:0] data;
    logic [63:0]            due;
    logic [READ_ID_W-1:0]   id;
    logic [1:0]             resp;
  } read_t;

  typedef struct packed {
    logic [READ_DATA_W-1:0] data;
    logic [1:0]             resp;
    logic [READ_ID_W-1:0]   id;
    logic [31:0]            number;
  } stray_t;

  typedef struct packed {
    read_t read;
    logic  stray;
  } pending_t;

  typedef struct packed {
    read_t       read;
    logic        drop;
    logic [31:0] number;
  } answer_t;

  answer_t answer;
  stray_t stray;
  pending_t pending[$];
  logic presented_stray;
  logic [31:0] strays_posted;
  bit busy[2**READ_ID_W];
  logic [31:0] accepted;
  logic [31:0] answered;
  logic [31:0] taken;
  logic [READ_ID_W-1:0] taken_id;
  logic [31:0] offered;
  logic [READ_ID_W-1:0] offered_id;
  logic held;
  logic [READ_ID_W-1:0] accept_id;
  logic [ADDR_W-1:0] accept_address;
  int errors;

  assign answer = i_answer;
  assign stray = i_stray;
  assign o_accept = {accepted, accept_id, accept_address};
  assign o_taken = {taken, taken_id};
  assign o_offered = {offered, offered_id};
  assign held = i_hold && i_cycle >= i_hold_from && i_cycle - i_hold_from < 64'(i_hold_cycles);
  assign o_rlast = 1'b1;
  assign o_errors = errors;

  function automatic bit chance(logic [16:0] out_of_65536);
    return ($urandom & 32'hFFFF) < 32'(out_of_65536);
  endfunction

  initial errors = 0;

  // The answer number runs on through resets, so it is followed at every edge
  // rather than reset.
  always @(posedge i_clk) begin
    answered <= answer.number;
    strays_posted <= stray.number;

    if (!i_rst_n) begin
      accepted <= '0;
      taken <= '0;
      accept_id <= '0;
      accept_address <= '0;
      taken_id <= '0;
      offered <= '0;
      offered_id <= '0;
      pending.delete();
      presented_stray <= 1'b0;
      foreach (busy[id]) busy[id] = 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_outstanding <= '0;
    end else begin
      automatic logic [31:0] accepted_next = accepted;
      automatic logic [31:0] outstanding = o_outstanding;
      automatic logic        holding = o_rvalid;

      // Address accepted at this edge
      if (i_arvalid && o_arready) begin
        if (busy[i_arid]) begin
          errors++;
          $display("PROTOCOL %s: read ID %h issued while a read with that ID is outstanding at %0t", NAME,
                   i_arid, $time);
        end
        busy[i_arid] = 1'b1;
        accepted_next++;
        outstanding++;
        accept_id <= i_arid;
        accept_address <= i_araddr;
      end
      accepted <= accepted_next;

      // Answer from the test
      if (answer.number != answered) begin
        if (answer.drop) begin
          busy[answer.read.id] = 1'b0;
          outstanding--;
        end else begin
          pending.push_back('{read: answer.read, stray: 1'b0});
        end
      end
      if (stray.number != strays_posted) begin
        pending.push_back('{read: '{data: stray.data, due: '0, id: stray.id, resp: stray.resp}, stray: 1'b1});
      end

      // Response taken at this edge
      if (o_rvalid && i_rready) begin
        taken <= taken + 1'b1;
        taken_id <= o_rid;
        if (!presented_stray) begin
          busy[o_rid] = 1'b0;
          outstanding--;
        end
        holding = 1'b0;
      end

      o_arready <= !(i_block && accepted_next >= i_block_at) && !held && chance(i_ready_chance);

      // Next response: the one presented holds, else a due one, the oldest or at random
      if (!holding && pending.size() != 0 && chance(i_valid_chance)) begin
        automatic int due = 0;
        foreach (pending[k]) begin
          if (pending[k].read.due <= i_cycle) due++;
        end
        if (due != 0) begin
          automatic int pick = i_in_order ? 0 : int'($urandom_range(due - 1));
          foreach (pending[k]) begin
            if (pending[k].read.due <= i_cycle) begin
              if (pick == 0) begin
                o_rid <= pending[k].read.id;
                o_rdata <= pending[k].read.data;
                o_rresp <= pending[k].read.resp;
                presented_stray <= pending[k].stray;
                if (!pending[k].stray) begin
                  offered <= offered + 1'b1;
                  offered_id <= pending[k].read.id;
                end
                pending.delete(k);
                holding = 1'b1;
                break;
              end
              pick--;
            end
          end
        end
      end
      o_rvalid <= holding;
      o_outstanding <= outstanding;
    end
  end

endmodule
