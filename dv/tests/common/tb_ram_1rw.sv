// nh_ram_1rw against a plain array model under random traffic
module tb_ram_1rw #(
    parameter int DEPTH = 64,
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  nh_ram_1rw #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .HOLD_RDATA(HOLD_RDATA)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit check_now;
  int reads;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_ram_1rw %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  // Addresses crowd onto a few hot words half of the time
  function automatic logic [ADDR_W-1:0] pick_address(int base);
    if (chance(50)) return ADDR_W'((base + $urandom_range(HOT - 1)) % DEPTH);
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Each cycle checks what the last read returned, then drives the next access:
  // fill every word, read all back in a shuffled order with idle gaps, then
  // random traffic, then two idle cycles.
  initial begin
    int hot_base;
    int filled;
    int checked;
    int random_left;
    int idle_left;
    bit do_read;
    bit do_write;
    logic [ADDR_W-1:0] address;
    o_done = 1'b0;
    o_errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    check_now = 1'b0;
    reads = 0;
    hot_base = $urandom_range(DEPTH - 1);
    filled = 0;
    checked = 0;
    random_left = CYCLES;
    idle_left = 2;

    while (idle_left > 0) begin
      do_read  = 1'b0;
      do_write = 1'b0;
      address  = pick_address(hot_base);
      if (filled < DEPTH) begin
        do_write = 1'b1;
        address  = ADDR_W'(filled);
        filled++;
      end else if (checked < DEPTH) begin
        if (!chance(20)) begin
          do_read = 1'b1;
          address = ADDR_W'((checked * 37 + 11) % DEPTH);
          checked++;
        end
      end else if (random_left > 0) begin
        int kind;
        kind = $urandom_range(99);
        do_read = kind < 40;
        do_write = kind >= 40 && kind < 75;
        random_left--;
      end else begin
        idle_left--;
      end

      @(negedge i_clk);
      if (check_now && expected_known && rdata !== expected) begin
        fail($sformatf("read data %h, model %h", rdata, expected));
      end
      check_now = check_now && HOLD_RDATA;
      en = do_read || do_write;
      we = do_write;
      addr = address;
      wdata = WIDTH'(random_wide());
      if (do_write) begin
        model[address]   = wdata;
        written[address] = 1'b1;
      end else if (do_read) begin
        expected = model[address];
        expected_known = written[address];
        check_now = 1'b1;
        reads++;
      end
    end

    if (reads < DEPTH) fail($sformatf("only %0d reads", reads));
    o_done = 1'b1;
  end

endmodule
