// Testbench top for the shared RTL library
module tb_common;

  localparam int TESTS = 39;
  localparam int TIMEOUT_CYCLES = 200000;

  logic clk;
  logic [TESTS-1:0] done;
  int errors[TESTS];
  string names[TESTS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SECDED at narrow widths, every single and double flip
  tb_secded #(
      .DATA_W(28),
      .EXPECT_CHECK_W(7),
      .WORDS(20)
  ) u_secded_28 (
      .o_done  (done[0]),
      .o_errors(errors[0])
  );
  tb_secded #(
      .DATA_W(64),
      .EXPECT_CHECK_W(8),
      .WORDS(8)
  ) u_secded_64 (
      .o_done  (done[1]),
      .o_errors(errors[1])
  );
  tb_secded #(
      .DATA_W(42),
      .EXPECT_CHECK_W(7),
      .WORDS(4)
  ) u_secded_42 (
      .o_done  (done[2]),
      .o_errors(errors[2])
  );
  tb_secded #(
      .DATA_W(49),
      .EXPECT_CHECK_W(7),
      .WORDS(4)
  ) u_secded_49 (
      .o_done  (done[3]),
      .o_errors(errors[3])
  );
  tb_secded #(
      .DATA_W(57),
      .EXPECT_CHECK_W(7),
      .WORDS(2)
  ) u_secded_57 (
      .o_done  (done[4]),
      .o_errors(errors[4])
  );
  tb_secded #(
      .DATA_W(58),
      .EXPECT_CHECK_W(8),
      .WORDS(4)
  ) u_secded_58 (
      .o_done  (done[5]),
      .o_errors(errors[5])
  );
  tb_secded #(
      .DATA_W(1),
      .EXPECT_CHECK_W(3),
      .WORDS(2)
  ) u_secded_1 (
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  // SECDED on wide words, a double across granules is two singles
  tb_secded_wide #(
      .DATA_W(512),
      .GRANULE_W(64),
      .EXPECT_CODE_W(576),
      .SINGLE_WORDS(3),
      .DOUBLE_WORDS(1)
  ) u_secded_wide_512 (
      .o_done  (done[7]),
      .o_errors(errors[7])
  );
  tb_secded_wide #(
      .DATA_W(200),
      .GRANULE_W(64),
      .EXPECT_CODE_W(229),
      .SINGLE_WORDS(2),
      .DOUBLE_WORDS(1)
  ) u_secded_wide_200 (
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  // Single-port RAMs: cache data, descriptors, flops, and every macro kind
  tb_ram_1rw #(
      .DEPTH(1024),
      .WIDTH(576)
  ) u_ram_1rw_1024x576 (
      .i_clk(clk),
      .o_done(done[9]),
      .o_errors(errors[9])
  );
  tb_ram_1rw #(
      .DEPTH(64),
      .WIDTH(184)
  ) u_ram_1rw_64x184 (
      .i_clk(clk),
      .o_done(done[10]),
      .o_errors(errors[10])
  );
  tb_ram_1rw #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_ram_1rw_16x32 (
      .i_clk(clk),
      .o_done(done[11]),
      .o_errors(errors[11])
  );
  tb_ram_1rw #(
      .DEPTH(100),
      .WIDTH(24)
  ) u_ram_1rw_100x24 (
      .i_clk(clk),
      .o_done(done[12]),
      .o_errors(errors[12])
  );
  tb_ram_1rw #(
      .DEPTH(300),
      .WIDTH(40),
      .HOLD_RDATA(0)
  ) u_ram_1rw_300x40 (
      .i_clk(clk),
      .o_done(done[13]),
      .o_errors(errors[13])
  );
  tb_ram_1rw #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_ram_1rw_2048x39 (
      .i_clk(clk),
      .o_done(done[14]),
      .o_errors(errors[14])
  );
  tb_ram_1rw #(
      .DEPTH(64),
      .WIDTH(281)
  ) u_ram_1rw_64x281 (
      .i_clk(clk),
      .o_done(done[15]),
      .o_errors(errors[15])
  );
  tb_ram_1rw #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_ram_1rw_256x34 (
      .i_clk(clk),
      .o_done(done[16]),
      .o_errors(errors[16])
  );
  tb_ram_1rw #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_ram_1rw_128x64 (
      .i_clk(clk),
      .o_done(done[17]),
      .o_errors(errors[17])
  );

  // One-read one-write RAMs: ROB, tag, LRU, error log, index, accumulator
  tb_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(576)
  ) u_ram_1r1w_128x576 (
      .i_clk(clk),
      .o_done(done[18]),
      .o_errors(errors[18])
  );
  tb_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(392)
  ) u_ram_1r1w_256x392 (
      .i_clk(clk),
      .o_done(done[19]),
      .o_errors(errors[19])
  );
  tb_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_ram_1r1w_256x34 (
      .i_clk(clk),
      .o_done(done[20]),
      .o_errors(errors[20])
  );
  tb_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(200)
  ) u_ram_1r1w_32x200 (
      .i_clk(clk),
      .o_done(done[21]),
      .o_errors(errors[21])
  );
  tb_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(72)
  ) u_ram_1r1w_512x72 (
      .i_clk(clk),
      .o_done(done[22]),
      .o_errors(errors[22])
  );
  tb_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(1152),
      .HOLD_RDATA(0)
  ) u_ram_1r1w_128x1152 (
      .i_clk(clk),
      .o_done(done[23]),
      .o_errors(errors[23])
  );
  tb_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(20)
  ) u_ram_1r1w_32x20 (
      .i_clk(clk),
      .o_done(done[24]),
      .o_errors(errors[24])
  );
  tb_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_ram_1r1w_64x128 (
      .i_clk(clk),
      .o_done(done[25]),
      .o_errors(errors[25])
  );

  // Flow control
  tb_fifo #(
      .DEPTH(2)
  ) u_fifo_2 (
      .i_clk(clk),
      .o_done(done[26]),
      .o_errors(errors[26])
  );
  tb_fifo #(
      .DEPTH(5)
  ) u_fifo_5 (
      .i_clk(clk),
      .o_done(done[27]),
      .o_errors(errors[27])
  );
  tb_fifo #(
      .DEPTH(8)
  ) u_fifo_8 (
      .i_clk(clk),
      .o_done(done[28]),
      .o_errors(errors[28])
  );
  tb_skid u_skid (
      .i_clk(clk),
      .o_done(done[29]),
      .o_errors(errors[29])
  );

  // Arbiters and vector helpers
  tb_rr_arb #(
      .N(1)
  ) u_rr_arb_1 (
      .i_clk(clk),
      .o_done(done[30]),
      .o_errors(errors[30])
  );
  tb_rr_arb #(
      .N(5)
  ) u_rr_arb_5 (
      .i_clk(clk),
      .o_done(done[31]),
      .o_errors(errors[31])
  );
  tb_wrr_arb #(
      .N(8),
      .WEIGHT_W(8),
      .WEIGHT_MAX(4)
  ) u_wrr_arb_8 (
      .i_clk(clk),
      .o_done(done[32]),
      .o_errors(errors[32])
  );
  tb_wrr_arb #(
      .N(3),
      .WEIGHT_W(2),
      .WEIGHT_MAX(3)
  ) u_wrr_arb_3 (
      .i_clk(clk),
      .o_done(done[33]),
      .o_errors(errors[33])
  );
  tb_vector #(
      .N(256)
  ) u_vector_256 (
      .o_done  (done[34]),
      .o_errors(errors[34])
  );
  tb_vector #(
      .N(5)
  ) u_vector_5 (
      .o_done  (done[35]),
      .o_errors(errors[35])
  );
  tb_vector #(
      .N(1),
      .TRIALS(20)
  ) u_vector_1 (
      .o_done  (done[36]),
      .o_errors(errors[36])
  );

  // Error injection through a protected RAM
  tb_ecc_inject #(
      .DATA_W(64)
  ) u_ecc_inject_72 (
      .i_clk(clk),
      .o_done(done[37]),
      .o_errors(errors[37])
  );
  tb_ecc_inject #(
      .DATA_W(28),
      .DEPTH (16)
  ) u_ecc_inject_35 (
      .i_clk(clk),
      .o_done(done[38]),
      .o_errors(errors[38])
  );

  initial begin
    names = '{
        "secded 28",
        "secded 64",
        "secded 42",
        "secded 49",
        "secded 57",
        "secded 58",
        "secded 1",
        "secded wide 512",
        "secded wide 200",
        "ram 1rw 1024x576",
        "ram 1rw 64x184",
        "ram 1rw 16x32",
        "ram 1rw 100x24",
        "ram 1rw 300x40 no hold",
        "ram 1rw 2048x39",
        "ram 1rw 64x281",
        "ram 1rw 256x34",
        "ram 1rw 128x64",
        "ram 1r1w 128x576",
        "ram 1r1w 256x392",
        "ram 1r1w 256x34",
        "ram 1r1w 32x200",
        "ram 1r1w 512x72",
        "ram 1r1w 128x1152 no hold",
        "ram 1r1w 32x20",
        "ram 1r1w 64x128",
        "fifo 2",
        "fifo 5",
        "fifo 8",
        "skid",
        "rr arb 1",
        "rr arb 5",
        "wrr arb 8",
        "wrr arb 3",
        "vector 256",
        "vector 5",
        "vector 1",
        "ecc inject 72",
        "ecc inject 35"
    };
  end

  // Wait for every test, then report
  initial begin
    int passed;
    int failed;
    int cycles;
    string note;
    cycles = 0;
    while (done !== '1 && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    passed = 0;
    failed = 0;
    for (int test = 0; test < TESTS; test++) begin
      if (done[test] === 1'b1 && errors[test] == 0) begin
        passed++;
        $display("PASS %s", names[test]);
      end else begin
        failed++;
        note = (done[test] === 1'b1) ? "" : ", did not finish";
        $display("FAIL %s (%0d errors%s)", names[test], errors[test], note);
      end
    end
    $display("tb_common: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_common: %0d tests failed", failed);
    $finish;
  end

endmodule
