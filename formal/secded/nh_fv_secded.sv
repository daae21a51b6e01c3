// Formal harness for the wide SECDED encoder and decoder: a clean word comes
// back as written, one flipped bit is corrected, two flips in one granule are
// flagged, and two flips in different granules are both corrected
module nh_fv_secded
  import nh_secded_pkg::*;
#(
    parameter  int DATA_W    = 64,
    parameter  int GRANULE_W = 64,
    // Proof split. The clean word is proved for any data. The flips are proved
    // on the all-zero word only, because the solver cannot cancel the parity
    // trees of two different words in useful time. The code is linear, so the
    // decoder sees the same syndrome for a flip in any word.
    parameter  bit ZERO_DATA = 1'b0,
    localparam int CODE_W    = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W),
    localparam int GRANULES  = nh_secded_granules(DATA_W, GRANULE_W),
    localparam int COUNT_W   = $clog2(GRANULES + 1),
    localparam int POS_W     = $clog2(CODE_W)
) (
    input logic              i_clk,
    input logic [DATA_W-1:0] i_data,
    input logic [       1:0] i_flips,
    input logic [ POS_W-1:0] i_first,
    input logic [ POS_W-1:0] i_second
);

  localparam int CHECK_W = nh_secded_check_w(GRANULE_W);

  logic [ DATA_W-1:0] data_in;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] flip;
  logic [ DATA_W-1:0] data;
  logic               single;
  logic               double;
  logic [COUNT_W-1:0] single_count;

  nh_secded_enc_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_enc (
      .i_data(data_in),
      .o_code(code)
  );

  assign data_in = ZERO_DATA ? '0 : i_data;
  assign flip = ((i_flips != 2'd0) ? (CODE_W'(1) << i_first) : '0)
      | ((i_flips == 2'd2) ? (CODE_W'(1) << i_second) : '0);

  nh_secded_dec_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_dec (
      .i_code        (code ^ flip),
      .o_data        (data),
      .o_single      (single),
      .o_double      (double),
      .o_single_count(single_count)
  );

  // Granule of a code bit: data bits first, then the check bits of each granule
  function automatic int granule_of(input logic [POS_W-1:0] position);
    if (int'(position) < DATA_W) begin
      return int'(position) / GRANULE_W;
    end
    return (int'(position) - DATA_W) / CHECK_W;
  endfunction

  logic legal;
  logic same_granule;

  assign legal = int'(i_first) < CODE_W && int'(i_second) < CODE_W && i_flips != 2'd3
      && (i_flips != 2'd2 || i_first != i_second);
  assign same_granule = granule_of(i_first) == granule_of(i_second);

`ifdef FORMAL
  always_comb begin
    m_legal : assume (legal && (ZERO_DATA || i_flips == 2'd0));
  end

  always_comb begin
    if (i_flips == 2'd0) begin
      a_clean : assert (data == data_in && !single && !double && single_count == '0);
    end
    if (i_flips == 2'd1) begin
      a_single : assert (data == data_in && single && !double && int'(single_count) == 1);
    end
    if (i_flips == 2'd2 && same_granule) begin
      a_double : assert (double);
    end
    if (i_flips == 2'd2 && !same_granule) begin
      a_two_granules : assert (data == data_in && single && !double && int'(single_count) == 2);
    end
  end

  always_comb begin
    c_double_check_bits :
    cover (i_flips == 2'd2 && int'(i_first) >= DATA_W && int'(i_second) >= DATA_W && same_granule);
  end
`else
  m_legal :
  assume property (@(posedge i_clk) legal)
  else $error("nh_fv_secded: flip positions %0d and %0d not legal", i_first, i_second);

  a_clean :
  assert property (@(posedge i_clk)
      i_flips == 2'd0 |-> data == data_in && !single && !double && single_count == '0)
  else $error("nh_fv_secded: clean word %h read as %h", i_data, data);

  a_single :
  assert property (@(posedge i_clk)
      i_flips == 2'd1 |-> data == data_in && single && !double && single_count == 1)
  else $error("nh_fv_secded: bit %0d not corrected", i_first);

  a_double :
  assert property (@(posedge i_clk) i_flips == 2'd2 && same_granule |-> double)
  else $error("nh_fv_secded: bits %0d and %0d not flagged", i_first, i_second);

  a_two_granules :
  assert property (@(posedge i_clk)
      i_flips == 2'd2 && !same_granule |-> data == data_in && !double && single_count == 2)
  else $error("nh_fv_secded: bits %0d and %0d not both corrected", i_first, i_second);
`endif

endmodule
