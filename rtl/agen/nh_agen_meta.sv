// Row metadata queue, 128 rows deep. The fields that steer the ROB and name
// the bag (job, window slot, bag, sector count, start offset and flags) stay
// in a flop FIFO, and index, weight and poison go through a SECDED RAM that is
// read ahead into a four-entry queue. An uncorrectable RAM word therefore
// only poisons its own row, and nh_deq still walks and frees the right ROB
// slots.
// ROB slots are allocated in metadata order, so each row's first slot is
// counted here instead of stored.
module nh_agen_meta
  import nh_pkg::*;
  import nh_agen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input job_ctx_t [NUM_JOB_SLOTS-1:0] i_job_ctx,

    // Metadata in and out
    input  logic      i_push_valid,
    output logic      o_push_ready,
    input  row_meta_t i_push,
    output logic      o_pop_valid,
    input  logic      i_pop_ready,
    output row_meta_t o_pop,

    // Uncorrectable words and ECC
    output logic        o_err_valid,
    input  logic        i_err_ready,
    output err_event_t  o_err_event,
    output ecc_count_t  o_ecc_count,
    input  ecc_inject_t i_ecc_inject,
    output logic        o_ecc_inject_done
);

  localparam int DATA_W = $bits(meta_data_t);
  localparam int CODE_W = DATA_W + nh_secded_pkg::nh_secded_check_w(DATA_W);
  localparam int PTR_W = $clog2(META_DEPTH);
  localparam int AHEAD_DEPTH = 4;
  localparam int AHEAD_COUNT_W = $clog2(AHEAD_DEPTH + 1);
  localparam int ERR_DEPTH = 2;

  // Read-ahead entry
  typedef struct packed {
    meta_data_t data;
    logic bad;
  } ahead_t;

  meta_ctrl_t                            push_ctrl;
  meta_data_t                            push_data;
  logic                                  ctrl_valid;
  logic                                  ctrl_pop;
  meta_ctrl_t                            head_ctrl;
  logic       [$clog2(META_DEPTH+1)-1:0] unused_ctrl_count;
  logic                                  unused_ctrl_empty;
  logic                                  unused_ctrl_full;
  logic                                  push;

  logic       [                 PTR_W:0] write_ptr_r;
  logic       [                 PTR_W:0] read_ptr_r;
  logic       [              CODE_W-1:0] write_code;
  logic       [              CODE_W-1:0] inject_flip;
  logic                                  read;
  logic       [              CODE_W-1:0] read_code;
  logic                                  t1_valid_r;
  logic                                  t2_valid_r;
  logic       [              CODE_W-1:0] t2_code_r;
  meta_data_t                            decoded;
  logic                                  corrected;
  logic                                  uncorrectable;

  logic                                  ahead_push_ready;
  ahead_t                                ahead_in;
  logic                                  ahead_valid;
  ahead_t                                ahead_head;
  logic       [       AHEAD_COUNT_W-1:0] ahead_count;
  logic                                  unused_ahead_empty;
  logic                                  unused_ahead_full;

  logic       [          ROB_SLOT_W-1:0] slot_r;
  logic                                  pop;
  logic                                  bad_row;
  logic                                  err_ready;
  err_event_t                            err_in;
  logic       [ $clog2(ERR_DEPTH+1)-1:0] unused_err_count;
  logic                                  unused_err_empty;
  logic                                  unused_err_full;

  // Split on the way in
  always_comb begin
    push_ctrl = '0;
    push_ctrl.job_slot = i_push.job_slot;
    push_ctrl.win_slot = i_push.win_slot;
    push_ctrl.bag = i_push.bag;
    push_ctrl.sectors = i_push.sectors;
    push_ctrl.start = i_push.start;
    push_ctrl.first = i_push.first;
    push_ctrl.last = i_push.last;
    push_ctrl.no_row = i_push.no_row;
    push_ctrl.eoj = i_push.eoj;
    push_ctrl.row_bag = i_push.row_bag;
    push_data = '0;
    push_data.index_low = i_push.index[HALF_INDEX_W-1:0];
    push_data.shared = i_push.no_row ? i_push.index[INDEX_W-1:HALF_INDEX_W] : i_push.weight;
    push_data.poison = i_push.poison;
    push_data.reason = i_push.reason;
  end

  assign push = i_push_valid && o_push_ready;

  nh_fifo #(
      .WIDTH($bits(meta_ctrl_t)),
      .DEPTH(META_DEPTH)
  ) u_ctrl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (push_ctrl),
      .o_pop_valid (ctrl_valid),
      .i_pop_ready (ctrl_pop),
      .o_pop_data  (head_ctrl),
      .o_count     (unused_ctrl_count),
      .o_empty     (unused_ctrl_empty),
      .o_full      (unused_ctrl_full)
  );

  // RAM write with SECDED
  nh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(push_data),
      .o_code(write_code)
  );

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_inject (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_arm   (i_ecc_inject.arm[RAM_META]),
      .i_double(i_ecc_inject.double),
      .i_bit   (i_ecc_inject.bit_pos),
      .i_we    (push),
      .o_flip  (inject_flip),
      .o_done  (o_ecc_inject_done)
  );

  // A word is read from the cycle after its write, and only while the
  // read-ahead queue has room for it and the two in flight.
  assign read = write_ptr_r != read_ptr_r
      && (ahead_count + AHEAD_COUNT_W'(t1_valid_r) + AHEAD_COUNT_W'(t2_valid_r))
      < AHEAD_COUNT_W'(AHEAD_DEPTH);

  nh_ram_1r1w #(
      .DEPTH     (META_DEPTH),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(read_ptr_r[PTR_W-1:0]),
      .o_rdata(read_code),
      .i_we   (push),
      .i_waddr(write_ptr_r[PTR_W-1:0]),
      .i_wdata(write_code ^ inject_flip)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      t1_valid_r  <= 1'b0;
      t2_valid_r  <= 1'b0;
    end else begin
      write_ptr_r <= write_ptr_r + (PTR_W + 1)'(push);
      read_ptr_r  <= read_ptr_r + (PTR_W + 1)'(read);
      t1_valid_r  <= read;
      t2_valid_r  <= t1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      t2_code_r <= read_code;
    end
  end

  // Decode in its own stage
  nh_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (t2_code_r),
      .o_data  (decoded),
      .o_single(corrected),
      .o_double(uncorrectable)
  );

  always_comb begin
    ahead_in = '0;
    ahead_in.data = decoded;
    ahead_in.bad = uncorrectable;
  end

  nh_fifo #(
      .WIDTH($bits(ahead_t)),
      .DEPTH(AHEAD_DEPTH)
  ) u_ahead (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(t2_valid_r),
      .o_push_ready(ahead_push_ready),
      .i_push_data (ahead_in),
      .o_pop_valid (ahead_valid),
      .i_pop_ready (pop),
      .o_pop_data  (ahead_head),
      .o_count     (ahead_count),
      .o_empty     (unused_ahead_empty),
      .o_full      (unused_ahead_full)
  );

  always_comb begin
    o_ecc_count = '0;
    o_ecc_count.single = 2'(t2_valid_r && corrected);
    o_ecc_count.double = 2'(t2_valid_r && uncorrectable);
  end

  // Join the halves. A row from an uncorrectable word leaves poisoned, and
  // waits until its record can be queued. The end-of-job word carries no row,
  // so its decode is not used at all.
  assign bad_row = ahead_head.bad && !head_ctrl.eoj;
  assign o_pop_valid = ctrl_valid && ahead_valid && (!bad_row || err_ready);
  assign pop = o_pop_valid && i_pop_ready;
  assign ctrl_pop = pop;

  always_comb begin
    o_pop = '0;
    o_pop.job_slot = head_ctrl.job_slot;
    o_pop.win_slot = head_ctrl.win_slot;
    o_pop.bag = head_ctrl.bag;
    o_pop.first = head_ctrl.first;
    o_pop.last = head_ctrl.last;
    o_pop.no_row = head_ctrl.no_row;
    o_pop.eoj = head_ctrl.eoj;
    o_pop.row_bag = head_ctrl.row_bag;
    if (!head_ctrl.no_row) begin
      o_pop.rob_slot = slot_r;
      o_pop.sectors  = head_ctrl.sectors;
      o_pop.start    = head_ctrl.start;
    end
    if (head_ctrl.eoj) begin
      o_pop.poison = 1'b0;
    end else if (ahead_head.bad) begin
      o_pop.poison = 1'b1;
      o_pop.reason = ERR_META_ECC;
    end else begin
      o_pop.poison = ahead_head.data.poison;
      o_pop.reason = ahead_head.data.reason;
      if (head_ctrl.no_row) begin
        o_pop.index = {ahead_head.data.shared, ahead_head.data.index_low};
      end else begin
        o_pop.index  = INDEX_W'(ahead_head.data.index_low);
        o_pop.weight = ahead_head.data.shared;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (pop && !head_ctrl.no_row) begin
      slot_r <= slot_r + ROB_SLOT_W'(head_ctrl.sectors);
    end
  end

  // One record per poisoned row
  always_comb begin
    err_in = '0;
    err_in.reason = ERR_META_ECC;
    err_in.queue = i_job_ctx[head_ctrl.job_slot].queue;
    err_in.job_tag = i_job_ctx[head_ctrl.job_slot].tag;
    err_in.bag = head_ctrl.bag;
    err_in.table_id = i_job_ctx[head_ctrl.job_slot].table_id;
    err_in.row_bag = head_ctrl.row_bag;
  end

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(pop && bad_row),
      .o_push_ready(err_ready),
      .i_push_data (err_in),
      .o_pop_valid (o_err_valid),
      .i_pop_ready (i_err_ready),
      .o_pop_data  (o_err_event),
      .o_count     (unused_err_count),
      .o_empty     (unused_err_empty),
      .o_full      (unused_err_full)
  );

`ifndef SYNTHESIS
  logic [ROB_SLOT_W-1:0] push_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_slot_r <= '0;
    end else if (push && !i_push.no_row) begin
      push_slot_r <= push_slot_r + ROB_SLOT_W'(i_push.sectors);
    end
  end

  a_slot_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && !i_push.no_row |-> i_push.rob_slot == push_slot_r)
  else $error("nh_agen_meta: row at ROB slot %0d, counted %0d", i_push.rob_slot, push_slot_r);

  a_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_ptr_r - read_ptr_r <= (PTR_W + 1)'(META_DEPTH))
  else $error("nh_agen_meta: RAM overrun");

  a_ahead_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t2_valid_r |-> ahead_push_ready)
  else $error("nh_agen_meta: read-ahead queue overflow");

  a_ahead_behind_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_valid |-> ctrl_valid)
  else $error("nh_agen_meta: RAM half ahead of the flop half");

  a_pop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
      o_pop
  ))
  else $error("nh_agen_meta: metadata changed before it was taken");
`endif

endmodule
