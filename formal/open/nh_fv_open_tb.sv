// Random offsets for the nh_csr_open harness: mostly well-formed arrays of
// both widths, with a malformed offset or an uncorrectable word now and then,
// early ends from other sources and a window that stalls. Half the jobs are
// delta jobs, whose bases are read by the real stream from a memory that
// flips one or two bits now and then.
module nh_fv_open_tb;
  import nh_pkg::*;
  import nh_csr_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                     clk = 1'b1;
  logic                     rst_n = 1'b0;
  int                       cycle = 0;
  int                       reset_left = RESET_CYCLES;
  logic                     job_offer = 1'b0;
  logic [   JOB_SLOT_W-1:0] job = '0;
  logic [        BAG_W-1:0] num_bags = '0;
  logic                     idx64 = 1'b0;
  logic                     wsum = 1'b0;
  logic                     delta = 1'b0;
  logic [              1:0] code_w = '0;
  logic [       ADDR_W-1:0] bases_addr = '0;
  logic                     base_stop = 1'b0;
  logic                     base_take = 1'b0;
  logic                     base_land = 1'b0;
  logic [       WORD_W-1:0] base_data = '0;
  logic [              1:0] base_flip = '0;
  int                       base_ends = 0;
  int                       based_bags = 0;
  int                       later_lanes = 0;
  int                       based_jobs = 0;
  logic [       ADDR_W-1:0] indices_addr = '0;
  logic [       ADDR_W-1:0] weights_addr = '0;
  logic                     offer_ending = 1'b0;
  logic [       LANE_W-1:0] first_lane = '0;
  logic                     item_ready = 1'b0;
  logic [             63:0] beat_prev = '0;
  logic [NUM_JOB_SLOTS-1:0] other_end = '0;
  logic                     stream_stop = 1'b0;
  logic                     beat_valid = 1'b0;
  logic [       WORD_W-1:0] beat_data = '0;
  logic                     beat_double = 1'b0;
  logic [             63:0] prev = '0;
  int                       fault_chance = 2;
  int                       ends[4];
  int                       bags = 0;
  int                       clean_jobs = 0;
  int                       ended_jobs = 0;

  always #1 clk = !clk;

  nh_fv_open u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_job_offer       (job_offer),
      .i_job             (job),
      .i_num_bags        (num_bags),
      .i_idx64           (idx64),
      .i_wsum            (wsum),
      .i_delta           (delta),
      .i_code_w          (code_w),
      .i_bases_addr      (bases_addr),
      .i_indices_addr    (indices_addr),
      .i_weights_addr    (weights_addr),
      .i_offer_ending    (offer_ending),
      .i_other_end       (other_end),
      .i_first_lane      (first_lane),
      .i_stream_stop     (stream_stop),
      .i_beat_offer      (beat_valid),
      .i_beat_data       (beat_data),
      .i_beat_double     (beat_double),
      .i_base_stop       (base_stop),
      .i_base_take_offer (base_take),
      .i_base_land_offer (base_land),
      .i_base_land_data  (base_data),
      .i_base_land_flip  (base_flip),
      .i_item_ready      (item_ready)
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
    job_offer <= 1'b0;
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
      logic [JOB_SLOT_W-1:0] slot;
      rst_n <= 1'b1;
      item_ready <= !chance(300);
      stream_stop <= chance(300);
      other_end <= chance(8) ? NUM_JOB_SLOTS'(1 << $urandom_range(0, NUM_JOB_SLOTS - 1)) : '0;
      slot = JOB_SLOT_W'($urandom);
      if (u_fv.u_dut.state_r != 2'd0 && slot == u_fv.run_job_r) begin
        slot = slot + 1'b1;
      end
      job_offer <= chance(300);
      job <= slot;
      num_bags <= chance(20) ? BAG_W'($urandom) : BAG_W'($urandom_range(0, 40));
      idx64 <= $urandom_range(0, 1);
      wsum <= $urandom_range(0, 1);
      delta <= $urandom_range(0, 1);
      code_w <= 2'($urandom);
      bases_addr <= ADDR_W'({$urandom, $urandom});
      base_stop <= chance(300);
      base_take <= chance(500);
      base_land <= chance(600);
      base_data <= {8{$urandom}};
      base_flip <= chance(fault_chance * 3) ? 2'd2 : chance(20) ? 2'd1 : 2'd0;
      indices_addr <= ADDR_W'({$urandom, $urandom});
      weights_addr <= ADDR_W'({$urandom, $urandom});
      offer_ending <= chance(20);
      first_lane <= LANE_W'($urandom);
      if (u_fv.stream_start) begin
        first_lane <= LANE_W'($urandom_range(0, u_fv.ctx_r[u_fv.stream_job].idx64 ? LANES_64 - 1
                                                                                 : LANES_32 - 1));
      end
      if (rst_n && chance(600)) begin
        logic [WORD_W-1:0] data;
        logic [63:0]       value;
        data = {8{$urandom}};
        value = prev;
        for (int lane = 0; lane < LANES_32; lane++) begin
          if (LANE_W'(lane) >= u_fv.beat_next.lane_lo && LANE_W'(lane) <= u_fv.beat_next.lane_hi
              && (!u_fv.idx64_r || lane < LANES_64)) begin
            value = next_offset(value, u_fv.beat_next.pos == '0
                && LANE_W'(lane) == u_fv.beat_next.lane_lo);
            if (u_fv.idx64_r) begin
              data[lane*64+:64] = value;
            end else begin
              data[lane*32+:32] = value[31:0];
              value = 64'($signed(value[31:0]));
            end
          end
        end
        beat_prev <= value;
        beat_valid <= 1'b1;
        beat_data <= data;
        beat_double <= chance(fault_chance);
      end
    end
  end

  // The stream starts in the cycle the job is taken, so its first lane is
  // drawn then
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.beat_load) begin
        prev <= beat_prev;
      end
      if (u_fv.end_req.valid) begin
        unique case (u_fv.end_req.reason)
          ERR_OFFSET_RANGE: ends[0] <= ends[0] + 1;
          ERR_OFFSET_ORDER: ends[1] <= ends[1] + 1;
          ERR_BAG_TOO_LONG: ends[2] <= ends[2] + 1;
          default: ends[3] <= ends[3] + 1;
        endcase
      end
      if (u_fv.u_dut.bag_move) begin
        bags <= bags + 1;
      end
      if (u_fv.eoj_push && !u_fv.ending && u_fv.bags_r > 2) begin
        clean_jobs <= clean_jobs + 1;
      end
      if (u_fv.eoj_push && u_fv.ending && u_fv.bags_r != '0) begin
        ended_jobs <= ended_jobs + 1;
      end
      if (u_fv.base_end.valid && u_fv.based_r > 1) begin
        base_ends <= base_ends + 1;
      end
      if (u_fv.live_pass) begin
        based_bags <= based_bags + 1;
      end
      if (u_fv.live_pass && u_fv.base_beat.pos != '0 && u_fv.bag_off != '0) begin
        later_lanes <= later_lanes + 1;
      end
      if (u_fv.eoj_push && !u_fv.ending && u_fv.ctx_r[u_fv.run_job_r].delta && u_fv.based_r > 2) begin
        based_jobs <= based_jobs + 1;
      end
    end
  end

  final begin
    if (ends[0] == 0 || ends[1] == 0 || ends[2] == 0 || ends[3] == 0 || bags == 0
        || clean_jobs == 0 || ended_jobs == 0 || base_ends == 0 || based_bags == 0
        || later_lanes == 0 || based_jobs == 0) begin
      $error("nh_fv_open_tb: a trigger was never hit: %0d %0d %0d %0d ends, %0d bags, %0d full, %0d ended, %0d base word ends, %0d based bags, %0d later lanes, %0d delta jobs",
             ends[0], ends[1], ends[2], ends[3], bags, clean_jobs, ended_jobs, base_ends,
             based_bags, later_lanes, based_jobs);
    end else begin
      $display(
          "nh_fv_open_tb: finished %0d cycles, %0d range, %0d order, %0d too long and %0d uncorrectable ends, %0d bags opened, %0d jobs with all bags, %0d ended early after a bag, %0d base word ends, %0d bags with their base, %0d from a later lane, %0d delta jobs with all bases",
          CYCLES, ends[0], ends[1], ends[2], ends[3], bags, clean_jobs, ended_jobs, base_ends,
          based_bags, later_lanes, based_jobs);
    end
  end
  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
