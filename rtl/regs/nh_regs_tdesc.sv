// Table descriptor RAM: whole-descriptor commits and lookups at dispatch
//
// A commit checks the staged descriptor over two cycles (the end-of-table
// product needs its own stage) and then writes it with its check bits. The
// valid bit of every table lives in flops, so an unwritten table is rejected
// without reading the RAM. Lookups read the RAM, decode in a separate stage and
// answer three cycles after they are accepted. While a commit runs no lookup is
// taken, so the commit pulse in its first cycle splits the lookups cleanly
// into those of the old descriptor and those of the new one. A table marked
// bad by a failed row write answers TABLE_BAD until its next commit of any
// kind.
module nh_regs_tdesc
  import nh_pkg::*;
  import nh_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commit from the register block
    input  logic                      i_commit_valid,
    input  logic                      i_commit_disable,
    input  logic        [TABLE_W-1:0] i_commit_table,
    input  table_desc_t               i_commit_desc,
    output logic                      o_commit_done,
    output logic                      o_commit_ok,
    output logic                      o_commit_pulse,
    output logic        [TABLE_W-1:0] o_commit_pulse_table,

    // Lookup from nh_qmgr
    input  logic                     i_req_valid,
    output logic                     o_req_ready,
    input  logic       [TABLE_W-1:0] i_req_table,
    output logic                     o_rsp_valid,
    output tdesc_rsp_t               o_rsp,

    output logic [NUM_TABLES-1:0] o_valid_bits,

    // Tables marked bad by a failed row write of an UPDATE
    input  logic                  i_bad_valid,
    input  logic [   TABLE_W-1:0] i_bad_table,
    output logic [NUM_TABLES-1:0] o_bad_bits,

    // ECC
    output ecc_count_t        o_ecc_count,
    input  logic              i_inject_arm,
    input  logic              i_inject_double,
    input  logic       [10:0] i_inject_bit,
    output logic              o_inject_done
);

  localparam int DESC_W = $bits(table_desc_t);
  localparam int CODE_W = DESC_W + nh_secded_check_w(DESC_W);
  localparam logic [48:0] ADDR_LIMIT = 49'h1_0000_0000_0000;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_PRODUCT,
    COMMIT_CHECK,
    COMMIT_WRITE
  } commit_state_e;

  commit_state_e commit_state_r;
  logic [TABLE_W-1:0] commit_table_r;
  logic commit_disable_r;
  logic [47:0] span_r;
  logic [48:0] row_end_r;
  logic shape_ok_r;
  logic commit_ok_r;
  logic at_limit_r;
  logic [NUM_TABLES-1:0] valid_r;
  logic [NUM_TABLES-1:0] bad_r;
  logic [NUM_TABLES-1:0] at_limit_bits_r;

  logic ram_en;
  logic ram_we;
  logic [TABLE_W-1:0] ram_addr;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  logic [CODE_W-1:0] enc_code;
  logic [CODE_W-1:0] flip;

  logic lookup_s1_r;
  logic lookup_s2_r;
  logic [TABLE_W-1:0] lookup_table_s1_r;
  logic [TABLE_W-1:0] lookup_table_s2_r;
  logic lookup_valid_s2_r;
  logic lookup_bad_s2_r;
  logic lookup_at_limit_s2_r;
  logic [CODE_W-1:0] lookup_code_r;
  table_desc_t dec_desc;
  logic dec_single;
  logic dec_double;
  logic rsp_valid_r;
  tdesc_rsp_t rsp_r;

  logic [11:0] staged_row_bytes;
  logic req_fire;

  // Staged descriptor checks
  assign staged_row_bytes = row_bytes(i_commit_desc.fmt, i_commit_desc.dim);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r <= COMMIT_IDLE;
      commit_table_r <= '0;
      commit_disable_r <= 1'b0;
      span_r <= '0;
      row_end_r <= '0;
      shape_ok_r <= 1'b0;
      commit_ok_r <= 1'b0;
      at_limit_r <= 1'b0;
    end else begin
      unique case (commit_state_r)
        COMMIT_IDLE: begin
          if (i_commit_valid) begin
            commit_state_r   <= COMMIT_PRODUCT;
            commit_table_r   <= i_commit_table;
            commit_disable_r <= i_commit_disable;
          end
        end
        COMMIT_PRODUCT: begin
          span_r <= i_commit_desc.last_row * i_commit_desc.stride;
          row_end_r <= {1'b0, i_commit_desc.base} + 49'(staged_row_bytes);
          shape_ok_r <= (i_commit_desc.fmt inside {FMT_FP32, FMT_FP16, FMT_BF16, FMT_INT8, FMT_INT4,
                                                   FMT_FP8_E4M3, FMT_FP8_E5M2})
              && (i_commit_desc.dim >= DIM_W'(DIM_MIN)) && (i_commit_desc.dim <= DIM_W'(DIM_MAX))
              && (i_commit_desc.dim[1:0] == 2'b00) && (i_commit_desc.base[1:0] == 2'b00)
              && (i_commit_desc.stride[1:0] == 2'b00)
              && ({4'b0, i_commit_desc.stride} >= {8'b0, staged_row_bytes});
          commit_state_r <= COMMIT_CHECK;
        end
        COMMIT_CHECK: begin
          commit_ok_r <= !commit_disable_r && shape_ok_r
              && (row_end_r + {1'b0, span_r} <= ADDR_LIMIT);
          at_limit_r <= row_end_r + {1'b0, span_r} == ADDR_LIMIT;
          commit_state_r <= COMMIT_WRITE;
        end
        COMMIT_WRITE: begin
          commit_state_r <= COMMIT_IDLE;
        end
        default: commit_state_r <= COMMIT_IDLE;
      endcase
    end
  end

  assign o_commit_done = (commit_state_r == COMMIT_WRITE);
  assign o_commit_ok = commit_ok_r;

  // Every lookup taken from this cycle on sees the commit
  assign o_commit_pulse = (commit_state_r == COMMIT_PRODUCT);
  assign o_commit_pulse_table = commit_table_r;

  // Valid bits. A lookup of a table's old word has decoded before the commit
  // of that table writes, because no lookup is taken while a commit runs, so
  // the commit's valid bit always lands last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      at_limit_bits_r <= '0;
    end else begin
      if (commit_state_r == COMMIT_WRITE) begin
        valid_r[commit_table_r] <= commit_ok_r;
        at_limit_bits_r[commit_table_r] <= at_limit_r;
      end
      if (lookup_valid_s2_r && dec_double) begin
        valid_r[lookup_table_s2_r] <= 1'b0;
      end
    end
  end

  assign o_valid_bits = valid_r;

  // Bad marks. A mark that meets a commit of its table wins, because the
  // write that set it may still land after the commit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
    end else begin
      if (commit_state_r == COMMIT_WRITE) begin
        bad_r[commit_table_r] <= 1'b0;
      end
      if (i_bad_valid) begin
        bad_r[i_bad_table] <= 1'b1;
      end
    end
  end

  assign o_bad_bits = bad_r;

  // RAM port
  // Lookups wait out the commit, which keeps its pulse ahead of its first reader
  assign o_req_ready = (commit_state_r == COMMIT_IDLE);
  assign req_fire = i_req_valid && o_req_ready;
  assign ram_we = (commit_state_r == COMMIT_WRITE) && commit_ok_r;
  assign ram_en = ram_we || req_fire;
  assign ram_addr = ram_we ? commit_table_r : i_req_table;
  assign ram_wdata = enc_code ^ flip;

  nh_secded_enc #(
      .DATA_W(DESC_W)
  ) u_enc (
      .i_data(i_commit_desc),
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
      .i_we(ram_we),
      .o_flip(flip),
      .o_done(o_inject_done)
  );

  nh_ram_1rw #(
      .DEPTH(NUM_TABLES),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk,
      .i_en(ram_en),
      .i_we(ram_we),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Lookup pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_s1_r <= 1'b0;
      lookup_s2_r <= 1'b0;
      lookup_table_s1_r <= '0;
      lookup_table_s2_r <= '0;
      lookup_valid_s2_r <= 1'b0;
      lookup_bad_s2_r <= 1'b0;
      lookup_at_limit_s2_r <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      lookup_s1_r <= req_fire;
      lookup_s2_r <= lookup_s1_r;
      rsp_valid_r <= lookup_s2_r;
      if (req_fire) begin
        lookup_table_s1_r <= i_req_table;
      end
      if (lookup_s1_r) begin
        lookup_table_s2_r <= lookup_table_s1_r;
        lookup_valid_s2_r <= valid_r[lookup_table_s1_r];
        lookup_bad_s2_r <= bad_r[lookup_table_s1_r];
        lookup_at_limit_s2_r <= at_limit_bits_r[lookup_table_s1_r];
      end else begin
        lookup_valid_s2_r <= 1'b0;
        lookup_bad_s2_r <= 1'b0;
        lookup_at_limit_s2_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_s1_r) begin
      lookup_code_r <= ram_rdata;
    end
  end

  nh_secded_dec #(
      .DATA_W(DESC_W)
  ) u_dec (
      .i_code  (lookup_code_r),
      .o_data  (dec_desc),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  always_ff @(posedge i_clk) begin
    if (lookup_s2_r) begin
      rsp_r.desc <= dec_desc;
      rsp_r.ok <= lookup_valid_s2_r && !dec_double && !lookup_bad_s2_r;
      rsp_r.end_at_limit <= lookup_at_limit_s2_r;
      if (!lookup_valid_s2_r) begin
        rsp_r.reason <= ERR_TABLE_INVALID;
      end else if (dec_double) begin
        rsp_r.reason <= ERR_TABLE_ECC;
      end else if (lookup_bad_s2_r) begin
        rsp_r.reason <= ERR_TABLE_BAD;
      end else begin
        rsp_r.reason <= ERR_NONE;
      end
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;

  // SECDED counts, only for words that hold a committed descriptor
  always_comb begin
    o_ecc_count = '0;
    o_ecc_count.single = {1'b0, lookup_valid_s2_r && dec_single};
    o_ecc_count.double = {1'b0, lookup_valid_s2_r && dec_double};
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_commit_valid |-> commit_state_r == COMMIT_IDLE)
  else $error("commit while a commit is running");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req_table
  ))
  else $error("lookup request dropped or changed while stalled");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_fire |-> ##3 o_rsp_valid)
  else $error("lookup answered late");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit_state_r == COMMIT_WRITE && commit_ok_r |-> ##2 valid_r[$past(
      commit_table_r, 2
  )])
  else $error("a lookup of the old word cleared the valid bit of a new commit");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   req_fire |-> commit_state_r == COMMIT_IDLE)
  else $error("lookup taken while a commit runs");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   commit_state_r == COMMIT_WRITE && !(i_bad_valid && i_bad_table == commit_table_r)
                   |=> !bad_r[$past(
      commit_table_r
  )])
  else $error("a commit left its table marked bad");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rsp_valid && o_rsp.reason == ERR_TABLE_BAD |-> !o_rsp.ok)
  else $error("lookup of a table marked bad answered ok");
`endif

endmodule
