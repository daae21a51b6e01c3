// Random tokens for the nh_csr_decode harness: bags open and run on in every
// window slot, with delta, absolute and poisoned tokens mixed, and reset
// pulses now and then
module nh_fv_decode_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 20000;
  localparam int RESET_CYCLES = 16;

  logic                   clk = 1'b1;
  logic                   rst_n = 1'b0;
  int                     cycle = 0;
  int                     reset_left = RESET_CYCLES;
  int                     running_rows = 0;
  int                     reloads = 0;
  logic                   valid;
  token_t                 token;
  logic                   decode;
  logic   [ROW_NUM_W-1:0] base;

  always #1 clk = !clk;

  nh_fv_decode u_fv (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_token (token),
      .i_decode(decode),
      .i_base  (base)
  );

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 2999) == 0) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // Codes of every size, sign-extended as the token stage leaves them, and
  // absolute indices of any value
  always @(negedge clk) begin
    token_t next;
    logic   poisoned;
    logic   delta;
    next = '0;
    next.job_slot = JOB_SLOT_W'($urandom);
    next.win_slot = WINDOW_W'($urandom);
    next.bag = BAG_W'($urandom);
    next.weight = WEIGHT_W'($urandom);
    next.first = $urandom_range(0, 3) == 0;
    next.last = $urandom_range(0, 3) == 0;
    poisoned = $urandom_range(0, 15) == 0;
    delta = $urandom_range(0, 4) != 0;
    unique case ($urandom_range(
        0, delta ? 2 : 3
    ))
      0: next.index = INDEX_W'(signed'(8'($urandom)));
      1: next.index = INDEX_W'(signed'(16'($urandom)));
      2: next.index = INDEX_W'(signed'(32'($urandom)));
      default: next.index = {$urandom, $urandom};
    endcase
    if (poisoned) begin
      next.index  = '0;
      next.no_row = 1'b1;
      next.poison = 1'b1;
      next.reason = ERR_CSR_ECC;
    end
    valid  <= $urandom_range(0, 3) != 0;
    token  <= next;
    decode <= delta && !poisoned;
    base   <= ($urandom_range(0, 3) == 0) ? '1 - ROW_NUM_W'($urandom_range(0, 300)) : $urandom;
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.checked && !u_fv.sent_token_r.first) begin
      running_rows <= running_rows + 1;
    end
    if (rst_n && u_fv.checked && u_fv.sent_token_r.first && u_fv.known_r[u_fv.slot]) begin
      reloads <= reloads + 1;
    end
  end

  final begin
    if (running_rows == 0 || reloads == 0) begin
      $error("nh_fv_decode_tb: %0d running rows and %0d reloads checked", running_rows, reloads);
    end else begin
      $display("nh_fv_decode_tb: finished %0d cycles, %0d running rows, %0d reloads", CYCLES,
               running_rows, reloads);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    $finish;
  end

endmodule
