// Random jobs, memory and stream for the nh_out harness. Jobs run on the four
// slots one after another, each a few rows and an end-of-job beat. The memory
// answers bursts out of order after a random delay, drops some so that the
// watchdog retires them, and answers others after their retirement. Every
// fourth reset period is steady instead: one-beat rows in bursts of their own,
// every burst answered two cycles after its last beat but the first, which is
// never answered and must be retired while the others keep the response
// channel busy.
module nh_fv_out_tb;
  import nh_pkg::*;

  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 5000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam int MAX_DELAY = 40;

  typedef struct {
    logic [OUT_ID_W-1:0] id;
    int                  due;
  } answer_t;

  logic                         clk = 1'b1;
  logic     [     OUT_ID_W-1:0] track_id = '0;
  logic                         rst_n = 1'b0;
  int                           cycle = 0;
  job_ctx_t [NUM_JOB_SLOTS-1:0] job_ctx = '0;
  logic                         out_valid = 1'b0;
  logic     [   JOB_SLOT_W-1:0] out_job = '0;
  logic     [        BAG_W-1:0] out_bag = '0;
  logic     [    ROW_NUM_W-1:0] out_row = '0;
  logic                         out_eoj = 1'b0;
  logic                         out_poison = 1'b0;
  logic                         awready = 1'b0;
  logic                         wready = 1'b0;
  logic                         bvalid = 1'b0;
  logic     [     OUT_ID_W-1:0] bid = '0;
  logic     [              1:0] bresp = '0;
  logic                         tready = 1'b0;
  logic     [       WDOG_W-1:0] wdog = WDOG_W'(16);
  logic                         err_ready = 1'b1;
  int                           ready_chance = 70;
  int                           beat_chance = 70;
  logic                         steady = 1'b0;
  logic                         dropped_first = 1'b0;

  // Jobs: which slots wait for their done, and the job being sent
  logic     [NUM_JOB_SLOTS-1:0] waiting_done = '0;
  logic                         job_open = 1'b0;
  int                           rows_left = 0;

  // Memory: addresses taken, last beats taken, and answers to give
  logic     [     OUT_ID_W-1:0] burst_ids            [$];
  int                           bursts_written = 0;
  answer_t                      answers              [$];

  int                           dones = 0;
  int                           retires = 0;
  int                           late = 0;
  int                           track_sends = 0;

  always #1 clk = !clk;

  nh_fv_out u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_track_id     (track_id),
      .i_job_ctx      (job_ctx),
      .i_out_valid    (out_valid),
      .i_out_job_slot (out_job),
      .i_out_bag      (out_bag),
      .i_out_row      (out_row),
      .i_out_eoj      (out_eoj),
      .i_out_poison   (out_poison),
      .i_m_out_awready(awready),
      .i_m_out_wready (wready),
      .i_m_out_bvalid (bvalid),
      .i_m_out_bid    (bid),
      .i_m_out_bresp  (bresp),
      .i_m_axis_tready(tready),
      .i_wdog_out     (wdog),
      .i_err_ready    (err_ready)
  );

  function automatic job_ctx_t random_ctx(input int slot, input logic steady_ctx);
    job_ctx_t ctx;
    int row_bytes;
    ctx = '0;
    ctx.tag = JOB_TAG_W'(slot);
    ctx.queue = QUEUE_W'($urandom);
    if (steady_ctx) begin
      ctx.tdesc.dim = DIM_W'(16);
      ctx.out_fmt = OUT_FP32;
      ctx.dest = DEST_MEM;
      ctx.out_base = {2'b00, 14'($urandom), $urandom} & ~ADDR_W'(12'hfff);
      ctx.out_stride = OUT_STRIDE_W'(4096);
      return ctx;
    end
    ctx.tdesc.dim = DIM_W'(4 * $urandom_range(1, DIM_MAX / 4));
    ctx.out_fmt = out_fmt_e'($urandom_range(0, 2));
    ctx.dest = dest_e'($urandom_range(0, 3) == 0);
    row_bytes = int'(ctx.tdesc.dim) * int'(out_elem_bytes(ctx.out_fmt));
    ctx.out_base = {2'b00, 14'($urandom), $urandom} & ~ADDR_W'(3);
    ctx.out_stride = OUT_STRIDE_W'(row_bytes + 4 * $urandom_range(0, 1024));
    if ($urandom_range(0, 3) == 0) begin
      ctx.out_stride = OUT_STRIDE_W'($urandom_range(row_bytes, 1 << 30)) & ~OUT_STRIDE_W'(3);
    end
    // An UPDATE writes its rows of 4D + 4 bytes back into the table
    if ($urandom_range(0, 3) == 0) begin
      ctx.update = 1'b1;
      ctx.tdesc.base = {2'b00, 14'($urandom), $urandom} & ~ADDR_W'(3);
      ctx.tdesc.stride = STRIDE_W'(4 * int'(ctx.tdesc.dim) + 4 + 4 * $urandom_range(0, 4096));
    end
    return ctx;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      ready_chance <= $urandom_range(30, 100);
      beat_chance  <= $urandom_range(30, 100);
    end

    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      steady <= (cycle / RESET_EVERY) % 4 == 1;
      track_id <= OUT_ID_W'($urandom_range(0, 63));
      dropped_first <= 1'b0;
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        job_ctx[slot] <= random_ctx(slot, (cycle / RESET_EVERY) % 4 == 1);
      end
      wdog <= WDOG_W'($urandom_range(4, 60));
      out_valid <= 1'b0;
      bvalid <= 1'b0;
      waiting_done <= '0;
      job_open <= 1'b0;
      burst_ids.delete();
      answers.delete();
      bursts_written = 0;
    end else begin
      rst_n <= 1'b1;
      send_beat();
      answer_bursts();
    end
    awready <= steady || $urandom_range(0, 99) < ready_chance;
    wready <= steady || $urandom_range(0, 99) < ready_chance;
    tready <= steady || $urandom_range(0, 99) < ready_chance;
    err_ready <= steady || !err_ready || $urandom_range(0, 3) != 0;
  end

  // A beat waits until taken. Rows of one job follow each other, then its
  // end of job; the slot is used again only after its done.
  task automatic send_beat();
    if (u_fv.in_waiting_r) begin
      return;
    end
    out_valid <= 1'b0;
    if (u_fv.next_beat_r != '0) begin
      out_valid <= 1'b1;
      return;
    end
    if (!steady && $urandom_range(0, 99) >= beat_chance) begin
      return;
    end
    if (!job_open) begin
      int slot;
      slot = $urandom_range(0, NUM_JOB_SLOTS - 1);
      if (waiting_done[slot] || u_fv.eoj_pending_r[slot]) begin
        return;
      end
      job_open <= 1'b1;
      rows_left = steady ? 400 : $urandom_range(0, 6);
      out_job <= JOB_SLOT_W'(slot);
      out_bag <= BAG_W'($urandom_range(0, 3));
      out_row <= ROW_NUM_W'($urandom_range(0, 1 << 20));
      out_eoj <= 1'b0;
      out_poison <= $urandom_range(0, 7) == 0;
      out_valid <= rows_left != 0;
      if (rows_left != 0) begin
        rows_left--;
      end
      return;
    end
    if (rows_left != 0) begin
      rows_left--;
      out_bag <= out_bag + 1'b1;
      out_row <= out_row + ROW_NUM_W'($urandom_range(1, 1000));
      out_poison <= $urandom_range(0, 7) == 0;
      out_valid <= 1'b1;
    end else begin
      out_eoj <= 1'b1;
      out_valid <= 1'b1;
      waiting_done[out_job] <= 1'b1;
      job_open <= 1'b0;
    end
  endtask

  // Give each burst one answer after both its address and last beat are in,
  // now or after a delay that may pass the watchdog, and drop a few
  task automatic answer_bursts();
    if (bvalid && !u_fv.bready) begin
      return;
    end
    bvalid <= 1'b0;
    for (int index = 0; index < answers.size(); index++) begin
      if (answers[index].due <= cycle && (steady || $urandom_range(0, 3) != 0)) begin
        bvalid <= 1'b1;
        bid <= answers[index].id;
        bresp <= ($urandom_range(0, 19) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        answers.delete(index);
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.aw_fire) begin
        burst_ids.push_back(u_fv.awid);
      end
      if (u_fv.wvalid && u_fv.i_m_out_wready && u_fv.wlast) begin
        bursts_written++;
      end
      while (bursts_written > 0 && burst_ids.size() > 0) begin
        if (steady && !dropped_first) begin
          dropped_first <= 1'b1;
        end else if (steady) begin
          answers.push_back('{burst_ids[0], cycle + 2});
        end else if ($urandom_range(0, 19) != 0) begin
          answers.push_back('{burst_ids[0], cycle + $urandom_range(0, MAX_DELAY)});
        end
        void'(burst_ids.pop_front());
        bursts_written--;
      end
      if (u_fv.done_valid) begin
        waiting_done[u_fv.done.slot] <= 1'b0;
        dones <= dones + 1;
      end
      if (u_fv.retire) begin
        retires <= retires + 1;
      end
      if (u_fv.u_dut.b_fire && !u_fv.u_dut.b_match) begin
        late <= late + 1;
      end
      if (u_fv.aw_fire && u_fv.awid == track_id) begin
        track_sends <= track_sends + 1;
      end
    end
  end

  final begin
    if (dones == 0 || retires == 0 || late == 0 || track_sends == 0) begin
      $error(
          "nh_fv_out_tb: %0d dones, %0d retirements, %0d late answers, %0d followed IDs sent, so a check ran idle",
          dones, retires, late, track_sends);
    end else begin
      $display(
          "nh_fv_out_tb: finished %0d cycles, %0d dones, %0d retirements, %0d late answers, %0d followed IDs sent",
          CYCLES, dones, retires, late, track_sends);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
