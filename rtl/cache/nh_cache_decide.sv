// Decide stage of a cache bank. The set's contents are the newest of the last
// four decisions to that set, which the stage keeps, else the decoded RAM
// words. A lookup hits, merges into the MSHR of a filling line, allocates a
// victim way among the ways its queue may use, bypasses, or goes round again.
// A hint is present, fetched into a victim way or dropped, all in one pass.
// Error-fill tag updates and invalidate ops rewrite the set.
module nh_cache_decide
  import nh_pkg::*;
  import nh_cache_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Op and the words it read
    input logic                      i_valid,
    input op_t                       i_op,
    input tag_set_t                  i_tags,
    input logic     [CACHE_WAYS-1:0] i_tag_single,
    input logic     [CACHE_WAYS-1:0] i_tag_double,
    input logic     [     LRU_W-1:0] i_ages,
    input logic                      i_lru_single,
    input logic                      i_lru_double,
    input logic     [CACHE_WAYS-1:0] i_filling,
    input inv_req_t                  i_inv,

    // What the lookup may use
    input logic              i_alloc_ok,
    input logic [MSHR_W-1:0] i_alloc_idx,
    input logic              i_hit_credit,
    input logic              i_fill_full,
    input logic              i_hint_room,

    // Decision
    output dec_kind_e                  o_kind,
    output logic      [     WAY_W-1:0] o_way,
    output logic      [    MSHR_W-1:0] o_mshr,
    output tag_set_t                   o_write_tags,
    output logic      [     LRU_W-1:0] o_write_ages,
    output logic                       o_write_tag,
    output logic                       o_write_lru,
    output logic      [CACHE_WAYS-1:0] o_filling_add,
    output logic                       o_alloc_take,
    output logic                       o_tag_single,
    output logic                       o_tag_double,
    output logic                       o_lru_single,
    output logic                       o_lru_double
);

  logic                      fwd_found;
  tag_set_t                  view_tags;
  logic     [     LRU_W-1:0] view_ages;
  logic     [     LRU_W-1:0] base_ages;
  logic     [     TAG_W-1:0] tag;
  logic     [CACHE_WAYS-1:0] match;
  logic     [CACHE_WAYS-1:0] kept_valid;
  logic     [CACHE_WAYS-1:0] victim_onehot;
  logic                      victim_found;
  logic     [     WAY_W-1:0] victim;
  logic                      hit_found;
  logic     [     WAY_W-1:0] hit_way;
  logic                      hit_settled;
  logic     [CACHE_WAYS-1:0] inv_match;
  logic                      unused_op;
  tag_set_t                  new_tags;
  logic     [     LRU_W-1:0] new_ages;
  logic     [ FWD_DEPTH-1:0] fwd_valid_r;
  fwd_t     [ FWD_DEPTH-1:0] fwd_data_r;
  fwd_t     [ FWD_DEPTH-1:0] fwd;

  assign unused_op = ^{i_op.rob_slot, i_op.last, i_op.queue, victim_onehot};

  // Newest forwarded decision for this set, else the RAM words
  always_comb begin
    fwd_found = 1'b0;
    view_tags = i_tags;
    view_ages = i_ages;
    for (int entry = FWD_DEPTH - 1; entry >= 0; entry--) begin
      if (fwd[entry].valid && fwd[entry].set == i_op.set) begin
        fwd_found = 1'b1;
        view_tags = fwd[entry].tags;
        view_ages = fwd[entry].ages;
      end
    end
  end

  // A forwarded set supersedes whatever the RAM read returned
  assign o_tag_double = i_valid && !fwd_found && |i_tag_double;
  assign o_tag_single = i_valid && !fwd_found && |i_tag_single;
  assign o_lru_double = i_valid && !fwd_found && i_lru_double;
  assign o_lru_single = i_valid && !fwd_found && i_lru_single;
  assign base_ages = o_lru_double ? '0 : view_ages;

  // Tag compare
  assign tag = i_op.sector[SECTOR_ADDR_W-1:SET_W];

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      match[way] = view_tags[way].valid && view_tags[way].tag == tag
          && !(o_tag_double && i_tag_double[way]);
      kept_valid[way] = view_tags[way].valid && !(o_tag_double && i_tag_double[way]);
    end
  end

  nh_find_first #(
      .N(CACHE_WAYS)
  ) u_hit_way (
      .i_vec   (match),
      .o_found (hit_found),
      .o_idx   (hit_way),
      .o_onehot()
  );

  assign hit_settled = hit_found && !i_filling[hit_way];

  // Victim among the ways the lookup may allocate. A way with a tag double
  // error counts as empty, since it is written back invalid. Only a hint can
  // allocate with a tag double error, a demand lookup bypasses.
  nh_cache_victim u_victim (
      .i_allowed(i_op.ways),
      .i_valid  (kept_valid),
      .i_filling(i_filling),
      .i_ages   (base_ages),
      .o_found  (victim_found),
      .o_way    (victim),
      .o_onehot (victim_onehot)
  );

  // Invalidate range in sectors from start up to limit, exclusive. A limit
  // below start wraps past the top of the address space, and a limit equal to
  // start is empty. The whole space comes as all, since a range of
  // 2^42 sectors has no limit of its own.
  logic inv_wraps;

  assign inv_wraps = i_inv.limit < i_inv.start;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [SECTOR_ADDR_W-1:0] sector;
      logic                     above_start;
      logic                     below_limit;
      sector = {view_tags[way].tag, i_op.set, 1'(BANK)};
      above_start = sector >= i_inv.start;
      below_limit = sector < i_inv.limit;
      inv_match[way] = view_tags[way].valid
          && (i_inv.all || (inv_wraps ? (above_start || below_limit) : (above_start && below_limit)));
    end
  end

  // Decision
  always_comb begin
    o_kind = DEC_NONE;
    new_tags = view_tags;
    new_ages = base_ages;
    o_way = '0;
    o_write_tag = o_tag_single || o_tag_double;
    o_write_lru = o_lru_single || o_lru_double;
    o_filling_add = '0;
    o_alloc_take = 1'b0;

    // Words with a double error are written back invalid
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (o_tag_double && i_tag_double[way]) begin
        new_tags[way] = '0;
      end
    end

    if (i_valid) begin
      unique case (i_op.kind)
        OP_LOOKUP: begin
          if (i_op.retry || o_tag_double) begin
            // The line is dropped and the sector read again on its own MSHR
            if (i_op.retry && hit_settled) begin
              new_tags[hit_way] = '0;
              o_write_tag = 1'b1;
            end
            if (i_alloc_ok) begin
              o_kind = DEC_BYPASS;
              o_alloc_take = 1'b1;
            end else begin
              o_kind = DEC_REPLAY;
            end
          end else if (hit_settled) begin
            if (i_hit_credit && !i_fill_full) begin
              o_kind = DEC_HIT;
              o_way = hit_way;
              new_ages = lru_touch(base_ages, hit_way);
              o_write_lru = 1'b1;
            end else begin
              o_kind = DEC_REPLAY;
            end
          end else if (hit_found) begin
            o_kind = DEC_MERGE;
            o_way = hit_way;
            new_ages = lru_touch(base_ages, hit_way);
            o_write_lru = 1'b1;
          end else if (!i_alloc_ok) begin
            o_kind = DEC_REPLAY;
          end else if (victim_found) begin
            o_kind = DEC_ALLOC;
            o_way = victim;
            o_alloc_take = 1'b1;
            new_tags[victim] = '{valid: 1'b1, tag: tag, mshr: i_alloc_idx};
            new_ages = lru_touch(base_ages, victim);
            o_write_tag = 1'b1;
            o_write_lru = 1'b1;
            o_filling_add[victim] = 1'b1;
          end else begin
            o_kind = DEC_BYPASS;
            o_alloc_take = 1'b1;
          end
        end
        OP_HINT: begin
          if (hit_found) begin
            // Landed or filling, either way the sector is on its way in
            o_kind = DEC_PRESENT;
            o_way = hit_way;
            new_ages = lru_touch(base_ages, hit_way);
            o_write_lru = 1'b1;
          end else if (i_alloc_ok && i_hint_room && victim_found) begin
            o_kind = DEC_FETCH;
            o_way = victim;
            o_alloc_take = 1'b1;
            new_tags[victim] = '{valid: 1'b1, tag: tag, mshr: i_alloc_idx};
            new_ages = lru_touch(base_ages, victim);
            o_write_tag = 1'b1;
            o_write_lru = 1'b1;
            o_filling_add[victim] = 1'b1;
          end else begin
            o_kind = DEC_DROP;
          end
        end
        OP_TAG: begin
          o_kind = DEC_TAG;
          o_way  = i_op.way;
          if (view_tags[i_op.way].valid && view_tags[i_op.way].mshr == i_op.mshr) begin
            new_tags[i_op.way] = '0;
            o_write_tag = 1'b1;
          end
        end
        OP_INV: begin
          o_kind = DEC_INV;
          for (int way = 0; way < CACHE_WAYS; way++) begin
            if (inv_match[way]) begin
              new_tags[way] = '0;
              o_write_tag   = 1'b1;
            end
          end
        end
        OP_SCRUB: begin
          // Clean copies only, so a line with a corrected data word is
          // dropped and read again rather than rewritten
          o_kind = DEC_INV;
          if (hit_settled) begin
            new_tags[hit_way] = '0;
            o_write_tag = 1'b1;
          end
        end
        default: o_kind = DEC_NONE;
      endcase
    end
  end

  // The MSHR a merge goes to, the one an allocation takes, or the tag op's
  always_comb begin
    unique case (o_kind)
      DEC_MERGE: o_mshr = view_tags[o_way].mshr;
      DEC_TAG:   o_mshr = i_op.mshr;
      default:   o_mshr = i_alloc_idx;
    endcase
  end

  // Forward history, one entry per cycle, bubbles included. The write stage
  // commits the newest entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= '0;
    end else begin
      fwd_valid_r <= {
        fwd_valid_r[FWD_DEPTH-2:0],
        (o_kind != DEC_NONE && o_kind != DEC_REPLAY && o_kind != DEC_DROP) || o_write_tag
            || o_write_lru
      };
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_data_r[0].set   <= i_op.set;
    fwd_data_r[0].tags  <= new_tags;
    fwd_data_r[0].ages  <= new_ages;
    // The valid bits live in fwd_valid_r, which is reset
    fwd_data_r[0].valid <= 1'b0;
    for (int entry = 1; entry < FWD_DEPTH; entry++) begin
      fwd_data_r[entry] <= fwd_data_r[entry-1];
    end
  end

  always_comb begin
    for (int entry = 0; entry < FWD_DEPTH; entry++) begin
      fwd[entry] = fwd_data_r[entry];
      fwd[entry].valid = fwd_valid_r[entry];
    end
  end

  assign o_write_tags = fwd_data_r[0].tags;
  assign o_write_ages = fwd_data_r[0].ages;

`ifndef SYNTHESIS
  a_victim_not_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind inside {DEC_ALLOC, DEC_FETCH} |-> !i_filling[o_way])
  else $error("nh_cache_decide: a filling way was allocated");

  a_one_line_per_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_op.kind inside {OP_LOOKUP, OP_HINT} |-> $onehot0(
      match
  ))
  else $error("nh_cache_decide: two valid ways hold one sector");

  a_tag_op_on_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind == DEC_TAG |-> i_filling[i_op.way])
  else $error("nh_cache_decide: error-fill tag update of a line not filling");

  // Victim choice
  logic [CACHE_WAYS-1:0] sva_candidates;
  logic [CACHE_WAYS-1:0] sva_empty;
  logic [CACHE_WAYS-1:0] sva_younger;

  assign sva_candidates = i_op.ways & ~i_filling;
  assign sva_empty = sva_candidates & ~kept_valid;

  // Ways used after the chosen victim, the victim itself included
  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      sva_younger[way] = way == int'(o_way) || lru_before(base_ages, int'(o_way), way);
    end
  end

  a_alloc_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind inside {DEC_ALLOC, DEC_FETCH} |-> i_op.ways[o_way] && !i_filling[o_way])
  else $error("nh_cache_decide: allocated a way outside the mask or filling");

  a_alloc_lowest_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind inside {DEC_ALLOC, DEC_FETCH} && sva_empty != '0 |-> sva_empty[o_way]
      && (sva_empty & ((CACHE_WAYS'(1) << o_way) - 1'b1)) == '0)
  else $error("nh_cache_decide: victim is not the lowest empty candidate");

  a_alloc_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind inside {DEC_ALLOC, DEC_FETCH} && sva_empty == '0
      |-> (sva_candidates & ~sva_younger) == '0)
  else $error("nh_cache_decide: victim is younger than another candidate");

  a_bypass_without_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind == DEC_BYPASS && i_op.kind == OP_LOOKUP && !i_op.retry && !o_tag_double
      |-> sva_candidates == '0)
  else $error("nh_cache_decide: bypass while a candidate was free");

  // Hints
  logic sva_hint;

  assign sva_hint = i_valid && i_op.kind == OP_HINT;

  a_hint_decided_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sva_hint |-> o_kind inside {DEC_PRESENT, DEC_FETCH, DEC_DROP})
  else $error("nh_cache_decide: hint bypassed, replayed or read data");

  a_hint_only_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind inside {DEC_PRESENT, DEC_FETCH, DEC_DROP} |-> sva_hint)
  else $error("nh_cache_decide: hint outcome for a demand op");

  a_hint_fetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind == DEC_FETCH |-> i_hint_room && i_alloc_ok && match == '0)
  else $error("nh_cache_decide: hint fetched without room in the reserve");

  a_hint_drop_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind == DEC_DROP |-> !o_alloc_take && o_filling_add == '0
      && o_write_tag == (o_tag_single || o_tag_double)
      && o_write_lru == (o_lru_single || o_lru_double) && new_ages == base_ages)
  else $error("nh_cache_decide: dropped hint wrote a tag or the ages");

  a_hint_present_no_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kind == DEC_PRESENT |-> !o_alloc_take && o_filling_add == '0
      && o_write_tag == (o_tag_single || o_tag_double))
  else $error("nh_cache_decide: present hint changed a line");

  a_take_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_take |-> i_alloc_ok)
  else $error("nh_cache_decide: MSHR taken without a candidate");
`endif

endmodule
