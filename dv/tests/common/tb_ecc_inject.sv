// nh_ecc_inject driven as the register block drives it, then through a
// SECDED-protected RAM: one armed write flips, the read-back is flagged
module tb_ecc_inject #(
    parameter int DATA_W = 64,
    parameter int DEPTH  = 32,
    parameter int CYCLES = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);
  import tb_common_pkg::*;

  localparam int CODE_W = DATA_W + nh_secded_pkg::nh_secded_check_w(DATA_W);
  localparam int BIT_W = $clog2(CODE_W);
  localparam int FIELD_W = 11;
  localparam int ADDR_W = $clog2(DEPTH);

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } damage_e;

  logic               rst_n;
  logic               arm;
  logic               flip_two;
  logic [FIELD_W-1:0] flip_bit;
  logic               we;
  logic [ ADDR_W-1:0] waddr;
  logic [ DATA_W-1:0] wdata;
  logic [ CODE_W-1:0] flip;
  logic               done;
  logic [ CODE_W-1:0] wcode;
  logic               re;
  logic [ ADDR_W-1:0] raddr;
  logic [ CODE_W-1:0] rcode;
  logic [ DATA_W-1:0] rdata;
  logic               single;
  logic               uncorrectable;

  nh_ecc_inject #(
      .WIDTH(CODE_W)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_arm   (arm),
      .i_double(flip_two),
      .i_bit   (flip_bit),
      .i_we    (we),
      .o_flip  (flip),
      .o_done  (done)
  );

  nh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(wdata),
      .o_code(wcode)
  );

  nh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rcode),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wcode ^ flip)
  );

  nh_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code  (rcode),
      .o_data  (rdata),
      .o_single(single),
      .o_double(uncorrectable)
  );

  logic [DATA_W-1:0] model_data[DEPTH];
  damage_e model_damage[DEPTH];
  bit written[DEPTH];
  bit used;
  bit done_due;
  int wait_cycles;
  int injections;
  bit read_pending;
  logic [ADDR_W-1:0] read_address;

  task automatic fail(string what);
    o_errors++;
    if (o_errors <= 10) $display("ERROR tb_ecc_inject CODE_W=%0d: %s", CODE_W, what);
  endtask

  // Only the low bits of the field address the word, and past the word nothing flips
  function automatic logic [CODE_W-1:0] model_flip();
    logic [CODE_W-1:0] mask;
    int word_bit;
    mask = '0;
    word_bit = int'(flip_bit[BIT_W-1:0]);
    if (word_bit < CODE_W) begin
      mask[word_bit] = 1'b1;
      if (flip_two) mask[(word_bit+1)%CODE_W] = 1'b1;
    end
    return mask;
  endfunction

  // Mostly bits in the word, then low bits past it and any field value
  function automatic logic [FIELD_W-1:0] pick_bit();
    logic [FIELD_W-1:0] field;
    field = FIELD_W'($urandom_range((1 << FIELD_W) - 1));
    if (chance(60)) return FIELD_W'($urandom_range(CODE_W - 1));
    if (chance(50) && (1 << BIT_W) > CODE_W) begin
      field[BIT_W-1:0] = BIT_W'($urandom_range((1 << BIT_W) - 1, CODE_W));
    end
    return field;
  endfunction

  initial begin
    o_done = 1'b0;
    o_errors = 0;
    rst_n = 1'b0;
    arm = 1'b0;
    flip_two = 1'b0;
    flip_bit = '0;
    we = 1'b0;
    waddr = '0;
    wdata = '0;
    re = 1'b0;
    raddr = '0;
    used = 1'b0;
    done_due = 1'b0;
    wait_cycles = 0;
    injections = 0;
    read_pending = 1'b0;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // Results of the last cycle
      if (done !== done_due) fail($sformatf("done %b, model %b", done, done_due));
      if (read_pending && written[read_address]) begin
        case (model_damage[read_address])
          CLEAN:
          if (rdata !== model_data[read_address] || single || uncorrectable) begin
            fail("clean word read back wrong or flagged");
          end
          SINGLE:
          if (rdata !== model_data[read_address] || !single || uncorrectable) begin
            fail("single flip not corrected and flagged");
          end
          default: if (!uncorrectable) fail("double flip not flagged");
        endcase
      end

      // The register block arms with a new bit and disarms some cycles after done
      if (!arm) begin
        if (chance(10)) begin
          arm = 1'b1;
          flip_two = chance(50);
          flip_bit = pick_bit();
          used = 1'b0;
          wait_cycles = -1;
        end
      end else if (done || wait_cycles >= 0) begin
        if (wait_cycles < 0) wait_cycles = $urandom_range(3);
        if (wait_cycles == 0) arm = 1'b0;
        wait_cycles--;
      end else if (chance(2)) begin
        arm = 1'b0;
      end

      // Traffic, never reading the address being written
      we = chance(40);
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = DATA_W'(random_wide());
      re = chance(50);
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      if (we && re && raddr == waddr) re = 1'b0;
      read_pending = re;
      read_address = raddr;

      // Expected flip this cycle
      #1;
      done_due = 1'b0;
      if (arm && !used && we) begin
        if (flip !== model_flip()) fail($sformatf("flip %h, model %h", flip, model_flip()));
        used = 1'b1;
        done_due = 1'b1;
        injections++;
      end else if (flip !== '0) begin
        fail($sformatf("flip %h outside an armed first write", flip));
      end
      if (we) begin
        model_data[waddr] = wdata;
        written[waddr] = 1'b1;
        if (!done_due || model_flip() == '0) model_damage[waddr] = CLEAN;
        else model_damage[waddr] = flip_two ? DOUBLE : SINGLE;
      end
    end

    if (injections < 20) fail($sformatf("only %0d injections", injections));
    o_done = 1'b1;
  end

endmodule
