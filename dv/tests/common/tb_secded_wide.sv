// Wide SECDED encoder and decoder built from granules
module tb_secded_wide #(
    parameter int DATA_W = 512,
    parameter int GRANULE_W = 64,
    // Code width worked out by hand from the granule check widths
    parameter int EXPECT_CODE_W = 576,
    // Random words that get every single flip
    parameter int SINGLE_WORDS = 3,
    // Random words that get every double flip
    parameter int DOUBLE_WORDS = 1
) (
    output logic o_done,
    output int   o_errors
);
  import tb_common_pkg::*;
  import nh_secded_pkg::*;

  localparam int CODE_W = DATA_W + nh_secded_wide_check_w(DATA_W, GRANULE_W);
  localparam int GRANULES = nh_secded_granules(DATA_W, GRANULE_W);
  localparam int COUNT_W = $clog2(GRANULES + 1);
  localparam int CHECK_W = nh_secded_check_w(GRANULE_W);
  localparam int POSITION_W = $clog2(CODE_W);

  logic [ DATA_W-1:0] data;
  logic [ DATA_W-1:0] decoded;
  logic [ CODE_W-1:0] code;
  logic [ CODE_W-1:0] received;
  logic               single;
  logic               uncorrectable;
  logic [COUNT_W-1:0] single_count;

  nh_secded_enc_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_enc (
      .i_data(data),
      .o_code(code)
  );

  nh_secded_dec_wide #(
      .DATA_W   (DATA_W),
      .GRANULE_W(GRANULE_W)
  ) u_dec (
      .i_code        (received),
      .o_data        (decoded),
      .o_single      (single),
      .o_double      (uncorrectable),
      .o_single_count(single_count)
  );

  // Granule of a code bit, with data in the low DATA_W bits and check groups above
  function automatic int granule_of(int position);
    if (position < DATA_W) return position / GRANULE_W;
    return ((position - DATA_W) / CHECK_W < GRANULES) ? (position - DATA_W) / CHECK_W
        : GRANULES - 1;
  endfunction

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_secded_wide DATA_W=%0d: %s", DATA_W, what);
  endtask

  initial begin
    o_done   = 1'b0;
    o_errors = 0;
    data     = '0;
    received = '0;

    if (CODE_W != EXPECT_CODE_W) fail($sformatf("code width %0d, want %0d", CODE_W, EXPECT_CODE_W));

    // first < 0 is the clean word, first == second a single flip. The extra
    // last word gets only one flip in every granule at once.
    for (int word = 0; word <= SINGLE_WORDS + DOUBLE_WORDS; word++) begin
      bit all_granules;
      all_granules = (word == SINGLE_WORDS + DOUBLE_WORDS);
      data = DATA_W'(random_wide());
      #1;
      if (code[DATA_W-1:0] !== data) fail("data bits not in the low part of the code");
      for (int first = -1; first < (all_granules ? 0 : CODE_W); first++) begin
        int last;
        last = (word >= SINGLE_WORDS && !all_granules && first >= 0) ? CODE_W - 1 : first;
        for (int second = first; second <= last; second++) begin
          bit want_double;
          int want_count;
          received = code;
          want_double = 1'b0;
          want_count = 0;
          if (all_granules) begin
            for (int granule = 0; granule < GRANULES; granule++) begin
              int width;
              logic [POSITION_W-1:0] position;
              width = (DATA_W - granule * GRANULE_W < GRANULE_W) ? DATA_W - granule * GRANULE_W
                  : GRANULE_W;
              position = POSITION_W'(granule * GRANULE_W + $urandom_range(width - 1));
              received[position] ^= 1'b1;
            end
            want_count = GRANULES;
          end else if (first >= 0 && second == first) begin
            received[first] ^= 1'b1;
            want_count = 1;
          end else if (first >= 0) begin
            // Two flips in one granule are uncorrectable, in two granules both are corrected
            received[first] ^= 1'b1;
            received[second] ^= 1'b1;
            want_double = granule_of(first) == granule_of(second);
            want_count  = want_double ? 0 : 2;
          end
          #1;
          if (want_double) begin
            if (!uncorrectable) fail($sformatf("flips %0d, %0d not flagged", first, second));
          end else if (decoded !== data || uncorrectable || int'(single_count) != want_count
              || single !== (want_count > 0)) begin
            fail($sformatf(
                 "word %0d flips %0d, %0d: data wrong %b single %b count %0d double %b",
                 word,
                 first,
                 second,
                 decoded !== data,
                 single,
                 single_count,
                 uncorrectable
                 ));
          end
        end
      end
    end

    o_done = 1'b1;
  end

endmodule
