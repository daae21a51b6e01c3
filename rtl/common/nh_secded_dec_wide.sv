// SECDED decoder for a wide word, one Hsiao code per granule
module nh_secded_dec_wide
  import nh_secded_pkg::*;
#(
    parameter int DATA_W = 512,
    parameter int GRANULE_W = 64,
    localparam int CODE_W = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W),
    localparam int GRANULES = nh_secded_granules(DATA_W, GRANULE_W),
    localparam int COUNT_W = $clog2(GRANULES + 1)
) (
    input  logic [ CODE_W-1:0] i_code,
    output logic [ DATA_W-1:0] o_data,
    output logic               o_single,
    output logic               o_double,
    output logic [COUNT_W-1:0] o_single_count
);

  localparam int LAST_W = nh_secded_last_granule_w(DATA_W, GRANULE_W);
  localparam int CHECK_W = nh_secded_check_w(GRANULE_W);
  localparam int LAST_CHECK_W = nh_secded_check_w(LAST_W);

  logic [GRANULES-1:0] granule_single;
  logic [GRANULES-1:0] granule_double;

  // Per granule, same layout as nh_secded_enc_wide
  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    localparam bit IS_LAST = (granule == GRANULES - 1);
    localparam int WIDTH = IS_LAST ? LAST_W : GRANULE_W;
    localparam int GRANULE_CHECK_W = IS_LAST ? LAST_CHECK_W : CHECK_W;

    nh_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .i_code({
          i_code[DATA_W+granule*CHECK_W+:GRANULE_CHECK_W], i_code[granule*GRANULE_W+:WIDTH]
        }),
        .o_data(o_data[granule*GRANULE_W+:WIDTH]),
        .o_single(granule_single[granule]),
        .o_double(granule_double[granule])
    );
  end

  // Summary
  assign o_single = |granule_single;
  assign o_double = |granule_double;

  nh_popcount #(
      .N(GRANULES)
  ) u_single_count (
      .i_vec  (granule_single),
      .o_count(o_single_count)
  );

`ifndef SYNTHESIS
  a_count :
  assert final ($isunknown(i_code) || (o_single == (o_single_count != '0)))
  else $error("nh_secded_dec_wide: single count disagrees with o_single");
`endif

endmodule
