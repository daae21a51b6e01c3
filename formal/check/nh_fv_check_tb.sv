// Random offsets for the nh_csr_check harness: mostly well-formed arrays of
// both widths, with a malformed offset or an uncorrectable word now and then,
// and early ends from other sources
module nh_fv_check_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                     clk = 1'b1;
  logic                     rst_n = 1'b0;
  int                       cycle = 0;
  int                       reset_left = RESET_CYCLES;
  logic                     start = 1'b0;
  logic [   JOB_SLOT_W-1:0] job = '0;
  logic                     idx64 = 1'b0;
  logic [  OFF_COUNT_W-1:0] count = '0;
  logic [       LANE_W-1:0] first_lane = '0;
  logic [NUM_JOB_SLOTS-1:0] other_end = '0;
  logic                     stream_stop = 1'b0;
  logic                     beat_valid = 1'b0;
  logic [       WORD_W-1:0] beat_data = '0;
  logic                     beat_double = 1'b0;
  logic                     done_ready = 1'b0;
  logic [             63:0] prev = '0;
  int                       fault_chance = 2;
  int                       ends[4];
  int                       other_ends = 0;
  int                       clean_jobs = 0;

  always #1 clk = !clk;

  nh_fv_check u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_job        (job),
      .i_idx64      (idx64),
      .i_count      (count),
      .i_first_lane (first_lane),
      .i_other_end  (other_end),
      .i_stream_stop(stream_stop),
      .i_beat_valid (beat_valid),
      .i_beat_data  (beat_data),
      .i_beat_double(beat_double),
      .i_done_ready (done_ready)
  );

  function automatic logic chance(input int percent);
    return $urandom_range(0, 999) < percent;
  endfunction

  // One offset, well-formed unless a fault is drawn
  function automatic logic [63:0] next_offset(input logic [63:0] last, input logic first);
    logic [63:0] value;
    int          kind;
    value = first ? 64'($urandom_range(0, 1000)) : last + 64'($urandom_range(0, 40));
    if (chance(fault_chance * 10)) begin
      kind = $urandom_range(0, 4);
      case (kind)
        0: value = -64'($urandom_range(1, 1000));
        1: value = 64'h1_0000_0000 + 64'($urandom_range(0, 1000));
        2: value = (last == 0) ? 64'hFFFF_FFFF_FFFF_FFFF : last - 64'($urandom_range(1, 5));
        3: value = last + 64'd65536 + 64'($urandom_range(0, 3));
        default: value = last + 64'd65535;
      endcase
    end
    return value;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    start <= 1'b0;
    beat_valid <= 1'b0;
    beat_double <= 1'b0;
    other_end <= '0;
    stream_stop <= 1'b0;
    if (cycle % 2000 == 0) begin
      fault_chance <= $urandom_range(0, 6);
    end
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 9999) == 0 || cycle >= CYCLES) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      done_ready <= !chance(300);
      stream_stop <= chance(300);
      other_end <= chance(15) ? NUM_JOB_SLOTS'(1 << $urandom_range(0, NUM_JOB_SLOTS - 1)) : '0;
      if (rst_n && u_fv.idle && !u_fv.stream_busy_r && chance(200)) begin
        start <= 1'b1;
        job <= JOB_SLOT_W'($urandom);
        idx64 = $urandom_range(0, 1);
        count <= chance(20) ? OFF_COUNT_W'($urandom_range(2, 1 << BAG_W))
                            : OFF_COUNT_W'($urandom_range(2, 60));
        first_lane <= LANE_W'($urandom_range(0, idx64 ? LANES_64 - 1 : LANES_32 - 1));
      end else if (rst_n && !start && u_fv.stream_busy_r && u_fv.left_r != '0 && chance(600)) begin
        logic [WORD_W-1:0] data;
        logic [63:0]       value;
        data = {8{$urandom}};
        value = prev;
        for (int lane = 0; lane < LANES_32; lane++) begin
          if (LANE_W'(lane) >= u_fv.beat.lane_lo && LANE_W'(lane) <= u_fv.beat.lane_hi
              && (!u_fv.idx64_r || lane < LANES_64)) begin
            value = next_offset(value, u_fv.beat.pos == '0 && LANE_W'(lane) == u_fv.beat.lane_lo);
            if (u_fv.idx64_r) begin
              data[lane*64+:64] = value;
            end else begin
              data[lane*32+:32] = value[31:0];
              value = 64'($signed(value[31:0]));
            end
          end
        end
        prev <= value;
        beat_valid <= 1'b1;
        beat_data <= data;
        beat_double <= chance(fault_chance * 2);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.end_req.valid) begin
        unique case (u_fv.end_req.reason)
          ERR_OFFSET_RANGE: ends[0] <= ends[0] + 1;
          ERR_OFFSET_ORDER: ends[1] <= ends[1] + 1;
          ERR_BAG_TOO_LONG: ends[2] <= ends[2] + 1;
          default: ends[3] <= ends[3] + 1;
        endcase
      end
      if (u_fv.done_valid && done_ready && !u_fv.ending) begin
        clean_jobs <= clean_jobs + 1;
      end
      if (u_fv.done_valid && done_ready && u_fv.ending && !u_fv.end_seen_r) begin
        other_ends <= other_ends + 1;
      end
    end
  end

  final begin
    if (ends[0] == 0 || ends[1] == 0 || ends[2] == 0 || ends[3] == 0 || clean_jobs == 0
        || other_ends == 0) begin
      $error("nh_fv_check_tb: a trigger was never hit: %0d %0d %0d %0d ends, %0d clean, %0d other",
             ends[0], ends[1], ends[2], ends[3], clean_jobs, other_ends);
    end else begin
      $display(
          "nh_fv_check_tb: finished %0d cycles, %0d range, %0d order, %0d too long and %0d uncorrectable ends, %0d jobs passed, %0d ended by other sources",
          CYCLES, ends[0], ends[1], ends[2], ends[3], clean_jobs, other_ends);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
