// SECDED encoder for a wide word, one Hsiao code per granule
module nh_secded_enc_wide
  import nh_secded_pkg::*;
#(
    parameter int DATA_W = 512,
    parameter int GRANULE_W = 64,
    localparam int CODE_W = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int GRANULES = nh_secded_granules(DATA_W, GRANULE_W);
  localparam int LAST_W = nh_secded_last_granule_w(DATA_W, GRANULE_W);
  localparam int CHECK_W = nh_secded_check_w(GRANULE_W);
  localparam int LAST_CHECK_W = nh_secded_check_w(LAST_W);

  // Data stays in the low DATA_W bits. Granule g's check bits sit at
  // DATA_W + g * CHECK_W, with the short last granule's on top.
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    localparam bit IS_LAST = (granule == GRANULES - 1);
    localparam int WIDTH = IS_LAST ? LAST_W : GRANULE_W;
    localparam int GRANULE_CHECK_W = IS_LAST ? LAST_CHECK_W : CHECK_W;

    logic [WIDTH+GRANULE_CHECK_W-1:0] code;

    nh_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .i_data(i_data[granule*GRANULE_W+:WIDTH]),
        .o_code(code)
    );

    assign o_code[granule*GRANULE_W+:WIDTH] = code[WIDTH-1:0];
    assign o_code[DATA_W+granule*CHECK_W+:GRANULE_CHECK_W] = code[WIDTH+:GRANULE_CHECK_W];
  end

  if (GRANULE_W < 1 || DATA_W < 1) begin : g_bad_width
    $fatal(1, "nh_secded_enc_wide: bad DATA_W %0d or GRANULE_W %0d", DATA_W, GRANULE_W);
  end

endmodule
