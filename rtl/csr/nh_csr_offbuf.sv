// Offset buffer, one SECDED RAM for the rings of three streams: the first
// pass, the second pass and an UPDATE's row list in the first pass. One ring
// reads a cycle, and the decoded word comes back two cycles after the grant.
module nh_csr_offbuf
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ring reads
    input  logic                   i_check_valid,
    input  logic [OFF_ENTRY_W-1:0] i_check_entry,
    input  logic                   i_open_valid,
    input  logic [OFF_ENTRY_W-1:0] i_open_entry,
    input  logic                   i_rows_valid,
    input  logic [OFF_ENTRY_W-1:0] i_rows_entry,
    output logic                   o_check_grant,
    output logic                   o_open_grant,
    output logic                   o_rows_grant,

    // Landed beats
    input logic                         i_land_valid,
    input read_kind_e                   i_land_kind,
    input logic       [OFF_ENTRY_W-1:0] i_land_entry,
    input logic       [     CODE_W-1:0] i_land_code,

    // Decoded word
    output logic              o_decode,
    output logic [WORD_W-1:0] o_word,
    output logic              o_single,
    output logic              o_double
);

  localparam int RAM_ADDR_W = $clog2(OFF_DEPTH);
  localparam logic [1:0] REGION_CHECK = 2'd0;
  localparam logic [1:0] REGION_OPEN = 2'd1;
  localparam logic [1:0] REGION_ROWS = 2'd2;

  logic                  read;
  logic                  rows_turn_r;
  logic [           1:0] land_region;
  logic [RAM_ADDR_W-1:0] read_addr;
  logic [    CODE_W-1:0] rdata;
  logic                  read_r;
  logic                  decode_r;
  logic [    CODE_W-1:0] code_r;
  logic [           2:0] unused_single_count;

  // The second pass reads first because it feeds the window, and the offsets
  // and rows of the first pass take turns
  assign o_open_grant = i_rst_n && i_open_valid;
  assign o_rows_grant = i_rst_n && !i_open_valid && i_rows_valid && (!i_check_valid || rows_turn_r);
  assign o_check_grant = i_rst_n && !i_open_valid && i_check_valid && !o_rows_grant;
  assign read = i_rst_n && (i_open_valid || i_check_valid || i_rows_valid);

  always_comb begin
    if (o_open_grant) begin
      read_addr = {REGION_OPEN, i_open_entry};
    end else if (o_rows_grant) begin
      read_addr = {REGION_ROWS, i_rows_entry};
    end else begin
      read_addr = {REGION_CHECK, i_check_entry};
    end
  end

  always_comb begin
    if (i_land_kind == KIND_OPEN) begin
      land_region = REGION_OPEN;
    end else if (i_land_kind == KIND_ROWS) begin
      land_region = REGION_ROWS;
    end else begin
      land_region = REGION_CHECK;
    end
  end

  nh_ram_1r1w #(
      .DEPTH     (OFF_DEPTH),
      .WIDTH     (CODE_W),
      .HOLD_RDATA(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read),
      .i_raddr(read_addr),
      .o_rdata(rdata),
      .i_we   (i_land_valid),
      .i_waddr({land_region, i_land_entry}),
      .i_wdata(i_land_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
      decode_r <= 1'b0;
      rows_turn_r <= 1'b0;
    end else begin
      read_r   <= read;
      decode_r <= read_r;
      if (o_check_grant) begin
        rows_turn_r <= 1'b1;
      end else if (o_rows_grant) begin
        rows_turn_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      code_r <= rdata;
    end
  end

  nh_secded_dec_wide #(
      .DATA_W   (WORD_W),
      .GRANULE_W(GRANULE_W)
  ) u_dec (
      .i_code        (code_r),
      .o_data        (o_word),
      .o_single      (o_single),
      .o_double      (o_double),
      .o_single_count(unused_single_count)
  );

  assign o_decode = decode_r;

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_open_grant, o_check_grant, o_rows_grant}
  ) && (read == (o_open_grant || o_check_grant || o_rows_grant)))
  else $error("nh_csr_offbuf: buffer read granted twice or to no ring");

  a_land_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid |-> i_land_kind == KIND_CHECK || i_land_kind == KIND_OPEN
      || i_land_kind == KIND_ROWS)
  else $error("nh_csr_offbuf: beat of another buffer landed here");

  a_rows_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_check_grant && i_rows_valid |=> !i_rows_valid || i_open_valid || o_rows_grant)
  else $error("nh_csr_offbuf: row list passed over twice in a row");
`endif

endmodule
