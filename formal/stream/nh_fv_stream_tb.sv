// Random jobs for the nh_csr_stream harness: short arrays of both widths at
// any lane, a memory that answers in bursts with gaps and fails a beat now
// and then, early ends from other sources and a consumer that stalls
module nh_fv_stream_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                     clk = 1'b1;
  logic                     rst_n = 1'b0;
  int                       cycle = 0;
  int                       reset_left = RESET_CYCLES;
  logic                     start_offer = 1'b0;
  logic [   JOB_SLOT_W-1:0] job = '0;
  logic [             11:0] addr = '0;
  logic [              5:0] count = '0;
  logic                     idx64 = 1'b0;
  logic [NUM_JOB_SLOTS-1:0] other_end = '0;
  logic                     take_offer = 1'b0;
  logic                     land_offer = 1'b0;
  logic                     land_fail = 1'b0;
  logic                     grant = 1'b0;
  logic                     beat_ready = 1'b0;
  int                       reads = 0;
  int                       later_bursts = 0;
  int                       failed_held = 0;

  always #1 clk = !clk;

  nh_fv_stream u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start_offer(start_offer),
      .i_job        (job),
      .i_addr       (addr),
      .i_count      (count),
      .i_idx64      (idx64),
      .i_other_end  (other_end),
      .i_take_offer (take_offer),
      .i_land_offer (land_offer),
      .i_land_fail  (land_fail),
      .i_grant      (grant),
      .i_beat_ready (beat_ready)
  );

  function automatic logic chance(input int percent);
    return $urandom_range(0, 999) < percent;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 9999) == 0 || cycle >= CYCLES) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
    start_offer <= chance(200);
    job <= JOB_SLOT_W'($urandom);
    addr <= 12'($urandom);
    count <= 6'($urandom);
    idx64 <= 1'($urandom);
    other_end <= chance(5) ? NUM_JOB_SLOTS'(1 << $urandom_range(0, NUM_JOB_SLOTS - 1)) : '0;
    take_offer <= chance(600);
    land_offer <= chance(500);
    land_fail <= chance(20);
    grant <= chance(800);
    beat_ready <= chance(700);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.rd_grant) begin
        reads <= reads + 1;
      end
      if (u_fv.rd_grant && u_fv.u_dut.burst_head_r != '0) begin
        later_bursts <= later_bursts + 1;
      end
      if (u_fv.land_valid && land_fail && !u_fv.land_last && u_fv.u_dut.landed_r[u_fv.u_dut.read_ptr_r])
          begin
        failed_held <= failed_held + 1;
      end
    end
  end

  final begin
    if (reads == 0 || later_bursts == 0 || failed_held == 0) begin
      $error("nh_fv_stream_tb: a trigger was never hit: %0d reads, %0d in a later burst, %0d failed beats behind a landed one",
             reads, later_bursts, failed_held);
    end else begin
      $display(
          "nh_fv_stream_tb: finished %0d cycles, %0d beats read, %0d in a later burst, %0d failed beats behind a landed beat of their burst",
          CYCLES, reads, later_bursts, failed_held);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
