// Hint rows of the running prefetch command. Each row is range-checked as it
// leaves the input buffer, and an in-range row goes through the same address
// steps as a demand token, on a multiplier of its own, before its sectors are
// offered one a cycle in address order. A sector goes to its bank only in a
// cycle in which that bank has no demand request waiting.
module nh_agen_hint
  import nh_pkg::*;
  import nh_agen_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Running command
    input logic    i_pf_running,
    input pf_ctx_t i_pf_ctx,
    input logic    i_flush,

    // Hint rows
    input  logic      i_row_valid,
    output logic      o_row_ready,
    input  hint_row_t i_row,

    // Hint sectors, one per cache bank
    input  logic      [CACHE_BANKS-1:0] i_demand_valid,
    output logic      [CACHE_BANKS-1:0] o_hint_valid,
    input  logic      [CACHE_BANKS-1:0] i_hint_ready,
    output hint_req_t [CACHE_BANKS-1:0] o_hint,

    // Accounting
    output hint_acct_t o_acct,
    output logic       o_busy,

    // INDEX_SKIPPED records
    output logic       o_err_valid,
    input  logic       i_err_ready,
    output err_event_t o_err_event
);

  localparam int ERR_DEPTH = 2;
  localparam int MAX_ROW_SECTORS = 33;

  // Input
  logic                                    skid_ready;
  logic                                    in_valid;
  logic                                    in_ready;
  hint_row_t                               in_row;
  logic                                    in_take;
  logic                                    in_out_of_range;

  // Address stages
  logic                                    h1_valid_r;
  row_partials_t                           h1_partials_r;
  logic                                    h2_valid_r;
  logic          [          PRODUCT_W-1:0] h2_product_r;
  logic                                    h3_valid_r;
  logic          [             ADDR_W-1:0] h3_addr_r;
  logic                                    h1_move;
  logic                                    h2_move;
  logic                                    h3_move;

  // Issue stage
  logic                                    iss_valid_r;
  logic          [      SECTOR_ADDR_W-1:0] iss_sector_r;
  logic          [      ROW_SECTORS_W-1:0] iss_left_r;
  logic                                    iss_bank;
  logic                                    iss_offer;
  logic                                    iss_send;
  logic                                    iss_done;

  // Flush
  logic                                    draining_r;
  logic                                    flushing;
  logic                                    held;

  // Records
  logic                                    err_push;
  logic                                    err_ready;
  logic                                    err_valid;
  err_event_t                              err_in;
  logic          [$clog2(ERR_DEPTH+1)-1:0] unused_err_count;
  logic                                    err_empty;
  logic                                    unused_err_full;

  // Rows in through a skid buffer, so the row ready leaves from a flop
  nh_skid #(
      .WIDTH($bits(hint_row_t))
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid && o_row_ready),
      .o_ready(skid_ready),
      .i_data (i_row),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_row)
  );

  assign o_row_ready = i_rst_n && i_pf_running && skid_ready;

  // Range check
  assign in_out_of_range = index_out_of_range(in_row.row, i_pf_ctx.tdesc.last_row);
  assign in_ready = in_out_of_range ? err_ready : (!h1_valid_r || h1_move);
  assign in_take = in_valid && in_ready;

  // Partial products, product, address
  assign h1_move = h1_valid_r && (!h2_valid_r || h2_move);
  assign h2_move = h2_valid_r && (!h3_valid_r || h3_move);
  assign h3_move = h3_valid_r && (!iss_valid_r || iss_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      h1_valid_r <= 1'b0;
      h2_valid_r <= 1'b0;
      h3_valid_r <= 1'b0;
    end else begin
      if (in_take && !in_out_of_range) begin
        h1_valid_r <= 1'b1;
      end else if (h1_move) begin
        h1_valid_r <= 1'b0;
      end
      if (h1_move) begin
        h2_valid_r <= 1'b1;
      end else if (h2_move) begin
        h2_valid_r <= 1'b0;
      end
      if (h2_move) begin
        h3_valid_r <= 1'b1;
      end else if (h3_move) begin
        h3_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && !in_out_of_range) begin
      h1_partials_r <= row_partials(in_row.row[ROW_NUM_W-1:0], i_pf_ctx.tdesc.stride);
    end
    if (h1_move) begin
      h2_product_r <= row_product(h1_partials_r);
    end
    if (h2_move) begin
      h3_addr_r <= row_address(i_pf_ctx.tdesc.base, h2_product_r);
    end
  end

  // Sectors one a cycle, in address order
  assign iss_bank  = iss_sector_r[0];
  assign iss_offer = iss_valid_r && !flushing && !i_demand_valid[iss_bank];
  assign iss_send  = iss_offer && i_hint_ready[iss_bank];
  assign iss_done  = iss_valid_r && (flushing || (iss_send && iss_left_r == ROW_SECTORS_W'(1)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_valid_r  <= 1'b0;
      iss_left_r   <= '0;
      iss_sector_r <= '0;
    end else begin
      if (h3_move) begin
        iss_valid_r <= 1'b1;
        iss_left_r <= row_sector_count(
            h3_addr_r[SECTOR_OFFSET_W-1:0], row_bytes(i_pf_ctx.tdesc.fmt, i_pf_ctx.tdesc.dim)
        );
        iss_sector_r <= h3_addr_r[ADDR_W-1:SECTOR_OFFSET_W];
      end else if (iss_done) begin
        iss_valid_r <= 1'b0;
        iss_left_r  <= '0;
      end else if (iss_send) begin
        iss_left_r   <= iss_left_r - 1'b1;
        iss_sector_r <= iss_sector_r + 1'b1;
      end
    end
  end

  always_comb begin
    o_hint_valid = '0;
    o_hint = '0;
    for (int bank = 0; bank < CACHE_BANKS; bank++) begin
      o_hint_valid[bank]  = i_rst_n && iss_offer && iss_bank == 1'(bank);
      o_hint[bank].sector = iss_sector_r;
      o_hint[bank].queue  = i_pf_ctx.queue;
      o_hint[bank].ways   = i_pf_ctx.cache_ways;
    end
  end

  // After a flush every row still held drains without offering a sector. Each
  // one is still range-checked and reported, and the issue stage reports its
  // unsent sectors as flushed. The command stays running until we are idle,
  // so no row of the next command can meet the drain.
  assign held = in_valid || h1_valid_r || h2_valid_r || h3_valid_r || iss_valid_r;
  assign flushing = i_flush || draining_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= 1'b0;
    end else if (i_flush) begin
      draining_r <= 1'b1;
    end else if (!held) begin
      draining_r <= 1'b0;
    end
  end

  // Accounting
  always_comb begin
    o_acct = '0;
    o_acct.looked_up = in_take && !in_out_of_range;
    o_acct.skipped = in_take && in_out_of_range;
    o_acct.sectors_sent = 2'(iss_send);
    o_acct.sectors_flushed = (iss_valid_r && flushing) ? iss_left_r : '0;
  end

  // A skipped row's record counts as held, so the command finishes only after
  // its last record has left.
  assign o_busy   = held || !err_empty;

  // INDEX_SKIPPED records
  assign err_push = in_take && in_out_of_range;

  always_comb begin
    err_in = '0;
    err_in.reason = ERR_INDEX_SKIPPED;
    err_in.queue = i_pf_ctx.queue;
    err_in.job_tag = i_pf_ctx.tag;
    err_in.table_id = i_pf_ctx.table_id;
    err_in.index = INDEX_W'(in_row.pos);
  end

  nh_fifo #(
      .WIDTH($bits(err_event_t)),
      .DEPTH(ERR_DEPTH)
  ) u_err (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(err_push),
      .o_push_ready(err_ready),
      .i_push_data (err_in),
      .o_pop_valid (err_valid),
      .i_pop_ready (i_err_ready && i_rst_n),
      .o_pop_data  (o_err_event),
      .o_count     (unused_err_count),
      .o_empty     (err_empty),
      .o_full      (unused_err_full)
  );

  assign o_err_valid = i_rst_n && err_valid;

`ifndef SYNTHESIS
  a_row_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_valid |-> i_pf_running)
  else $error("nh_agen_hint: hint row offered with no command running");

  a_held_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> i_pf_running)
  else $error("nh_agen_hint: hint row held after its command ended");

  a_ctx_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      o_busy || (i_row_valid && o_row_ready)
  ) |-> $stable(
      i_pf_ctx
  ))
  else $error("nh_agen_hint: command context changed under a held row");

  a_one_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_hint_valid))
  else $error("nh_agen_hint: more than one hint sector offered");

  a_demand_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_hint_valid & i_demand_valid) == '0)
  else $error("nh_agen_hint: hint sector offered to a bank with a demand request");

  a_quiet_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> o_hint_valid == '0)
  else $error("nh_agen_hint: hint sector offered in the cycle of a flush");

  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!o_hint_valid[0] || !o_hint[0].sector[0]) && (!o_hint_valid[1] || o_hint[1].sector[0]))
  else $error("nh_agen_hint: hint sector on the wrong bank");

  a_sector_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_valid_r && !iss_send && !iss_done |=> iss_valid_r && $stable(
      iss_sector_r
  ) && $stable(
      iss_left_r
  ))
  else $error("nh_agen_hint: unsent hint sector changed");

  a_row_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_valid_r |-> iss_left_r != '0 && int'(iss_left_r) <= MAX_ROW_SECTORS)
  else $error("nh_agen_hint: hint row of no sectors or more than 33");

  // Every sector of a row leaves once, as sent or as flushed
  a_row_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      iss_done |-> ROW_SECTORS_W'(o_acct.sectors_sent) + o_acct.sectors_flushed == iss_left_r)
  else $error("nh_agen_hint: hint row left with sectors unreported");

  a_err_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err_event
  ))
  else $error("nh_agen_hint: record changed before it was taken");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_row_ready && o_hint_valid == '0 && !o_err_valid)
  else $error("nh_agen_hint: ready or request during reset");
`endif

endmodule
