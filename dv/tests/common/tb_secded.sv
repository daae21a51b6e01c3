// Hsiao SECDED encoder and decoder at one data width
module tb_secded #(
    parameter int DATA_W = 64,
    // Smallest r with 2^(r-1) - r >= DATA_W, from the Hsiao bound
    parameter int EXPECT_CHECK_W = 8,
    // Random words that get every single and every double flip
    parameter int WORDS = 4
) (
    output logic o_done,
    output int   o_errors
);
  import tb_common_pkg::*;

  localparam int CHECK_W = nh_secded_pkg::nh_secded_check_w(DATA_W);
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] decoded;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] received;
  logic              single;
  logic              uncorrectable;

  nh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(data),
      .o_code(code)
  );

  nh_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (received),
      .o_data  (decoded),
      .o_single(single),
      .o_double(uncorrectable)
  );

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_secded DATA_W=%0d: %s", DATA_W, what);
  endtask

  logic [CHECK_W-1:0] columns[DATA_W];
  logic [ DATA_W-1:0] word_a;
  logic [ CODE_W-1:0] code_a;

  initial begin
    o_done   = 1'b0;
    o_errors = 0;
    data     = '0;
    received = '0;

    if (CHECK_W != EXPECT_CHECK_W) begin
      fail($sformatf("check width %0d, Hsiao bound gives %0d", CHECK_W, EXPECT_CHECK_W));
    end

    // Columns of odd weight, at least three and all distinct, and data passed through
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      data = DATA_W'(1) << bit_index;
      #1;
      columns[bit_index] = code[CODE_W-1:DATA_W];
      if (code[DATA_W-1:0] !== data) fail("data bits not passed through");
      if ($countones(columns[bit_index]) < 3 || $countones(columns[bit_index]) % 2 == 0) begin
        fail($sformatf("column %0d is %b", bit_index, columns[bit_index]));
      end
      for (int other = 0; other < bit_index; other++) begin
        if (columns[other] == columns[bit_index]) fail("two columns equal");
      end
    end

    // Linearity, code(a) ^ code(b) == code(a ^ b)
    for (int trial = 0; trial < 64; trial++) begin
      word_a = DATA_W'(random_wide());
      data   = word_a;
      #1 code_a = code;
      data = DATA_W'(random_wide());
      #1 code_a ^= code;
      data ^= word_a;
      #1;
      if (code !== code_a) fail("encoder is not linear");
    end

    // Every single and double flip of an all-zero, an all-one and random words.
    // first < 0 is the clean word, first == second a single flip.
    for (int word = 0; word < WORDS + 2; word++) begin
      data = (word == 0) ? '0 : (word == 1) ? '1 : DATA_W'(random_wide());
      #1;
      for (int first = -1; first < CODE_W; first++) begin
        for (int second = (first < 0) ? CODE_W - 1 : first; second < CODE_W; second++) begin
          received = code;
          if (first >= 0) received[first] ^= 1'b1;
          if (second > first && first >= 0) received[second] ^= 1'b1;
          #1;
          if (first >= 0 && second > first) begin
            if (!uncorrectable || single)
              fail($sformatf("flips %0d, %0d not flagged", first, second));
          end else if (decoded !== data || single !== (first >= 0) || uncorrectable) begin
            fail($sformatf(
                 "flip %0d: data %h want %h single %b double %b",
                 first,
                 decoded,
                 data,
                 single,
                 uncorrectable
                 ));
          end
        end
      end
    end

    o_done = 1'b1;
  end

endmodule
