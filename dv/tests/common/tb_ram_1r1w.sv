// nh_ram_1r1w against a plain array model under random traffic
module tb_ram_1r1w #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 32,
    parameter bit HOLD_RDATA = 1'b1,
    parameter int CYCLES = 2000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  import tb_common_pkg::*;

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int HOT = (DEPTH < 8) ? DEPTH : 8;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  nh_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .HOLD_RDATA(HOLD_RDATA)
  ) u_dut (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit check_now;
  int reads;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_ram_1r1w %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  function automatic logic [ADDR_W-1:0] pick_address(int base);
    if (chance(50)) return ADDR_W'((base + $urandom_range(HOT - 1)) % DEPTH);
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Each cycle checks the last read, then drives a read and a write. The read
  // is taken from the model before the write because users never read the
  // address being written, and the traffic keeps the two apart. The test fills
  // every word while reading back the word written two cycles before, then
  // runs random traffic and ends with two idle cycles.
  initial begin
    int hot_base;
    int cycle;
    bit do_read;
    bit do_write;
    logic [ADDR_W-1:0] read_address;
    logic [ADDR_W-1:0] write_address;
    o_done = 1'b0;
    o_errors = 0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    check_now = 1'b0;
    reads = 0;
    hot_base = $urandom_range(DEPTH - 1);

    for (cycle = 0; cycle < DEPTH + 2 + CYCLES + 2; cycle++) begin
      if (cycle < DEPTH + 2) begin
        do_read = cycle >= 2;
        read_address = ADDR_W'((cycle + DEPTH - 2) % DEPTH);
        do_write = cycle < DEPTH;
        write_address = ADDR_W'(cycle % DEPTH);
      end else if (cycle < DEPTH + 2 + CYCLES) begin
        read_address = pick_address(hot_base);
        write_address = pick_address(hot_base);
        do_read = chance(60);
        do_write = chance(60) && !(do_read && write_address == read_address);
      end else begin
        do_read  = 1'b0;
        do_write = 1'b0;
      end

      @(negedge i_clk);
      if (check_now && expected_known && rdata !== expected) begin
        fail($sformatf("read data %h, model %h", rdata, expected));
      end
      check_now = check_now && HOLD_RDATA;
      re = do_read;
      raddr = read_address;
      we = do_write;
      waddr = write_address;
      wdata = WIDTH'(random_wide());
      if (do_read) begin
        expected = model[read_address];
        expected_known = written[read_address];
        check_now = 1'b1;
        reads++;
      end
      if (do_write) begin
        model[write_address]   = wdata;
        written[write_address] = 1'b1;
      end
    end

    if (reads < DEPTH) fail($sformatf("only %0d reads", reads));
    o_done = 1'b1;
  end

endmodule
