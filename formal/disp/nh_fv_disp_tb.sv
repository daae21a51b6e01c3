// Random traffic for the nh_qmgr dispatch harness. The units cut in the proof
// run here as they are, so the bench plays software and the control memory:
// doorbells, completion records read back at once, descriptor reads with an
// error now and then, and write responses. Aborts set PAUSE as nh_regs does,
// and a reset clears the ring counts and PAUSE when it ends.
module nh_fv_disp_tb;
  import nh_pkg::*;
  import nh_qmgr_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;
  localparam int MEM_DEPTH = 8;

  logic                                       clk = 1'b1;
  logic                                       rst_n = 1'b0;
  int                                         cycle = 0;
  int                                         reset_left = RESET_CYCLES;
  queue_cfg_t   [ NUM_QUEUES-1:0]             cfg = '0;
  logic         [ NUM_QUEUES-1:0]             queue_abort = '0;
  logic         [ NUM_QUEUES-1:0]             queue_reset = '0;
  logic         [ NUM_QUEUES-1:0]             resetting_last = '0;
  logic                                       tdesc_req_ready = 1'b0;
  logic                                       tdesc_rsp_offer = 1'b0;
  tdesc_rsp_t                                 tdesc_rsp = '0;
  logic                                       dispatch_ready = 1'b0;
  job_end_t     [NUM_JOB_SLOTS-1:0]           csr_job_end = '0;
  logic                                       done_offer = 1'b0;
  logic         [ JOB_SLOT_W-1:0]             done_slot = '0;
  logic         [      BAG_W-1:0]             done_bag = '0;
  logic                                       done_fail = 1'b0;
  logic                                       inv_ready = 1'b0;
  logic                                       inv_done_offer = 1'b0;
  logic                                       err_ready = 1'b0;
  logic                                       track = 1'b0;
  logic                                       arready = 1'b0;
  logic                                       rvalid = 1'b0;
  logic         [  CTRL_ID_W-1:0]             rid = '0;
  logic         [CTRL_DATA_W-1:0]             rdata = '0;
  logic         [            1:0]             rresp = '0;
  logic                                       rlast = 1'b0;
  logic                                       awready = 1'b0;
  logic                                       wready = 1'b0;
  logic                                       bvalid = 1'b0;
  logic         [  CTRL_ID_W-1:0]             bid = '0;
  int                                         abort_chance = 2;

  // Control memory: reads answered in order, writes once both halves are in
  logic         [  CTRL_ID_W-1:0]             read_id     [$];
  logic         [            7:0]             read_len    [$];
  int                                         beat_index = 0;
  logic         [  CTRL_ID_W-1:0]             write_id    [$];
  int                                         w_beats = 0;
  logic                                       ar_fire_q = 1'b0;
  logic         [  CTRL_ID_W-1:0]             ar_id_q = '0;
  logic         [            7:0]             ar_len_q = '0;
  logic                                       r_fire_q = 1'b0;
  logic                                       aw_fire_q = 1'b0;
  logic         [  CTRL_ID_W-1:0]             aw_id_q = '0;
  logic                                       w_fire_q = 1'b0;
  logic                                       b_fire_q = 1'b0;
  logic         [  CTRL_ID_W-1:0]             b_id        [$];

  int                                         sent_jobs = 0;
  int                                         ring_rejects = 0;
  int                                         track_aborts = 0;
  int                                         stopped_releases = 0;
  int                                         resumes = 0;
  int                                         drains = 0;
  int                                         pf_sent = 0;
  int                                         pf_sent_unready = 0;
  int                                         pf_rejects = 0;
  int                                         pf_done = 0;
  int                                         updates_sent = 0;
  int                                         updates_done = 0;
  int                                         marks = 0;

  always #1 clk = !clk;

  nh_fv_disp u_fv (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_queue_cfg      (cfg),
      .i_queue_abort    (queue_abort),
      .i_queue_reset    (queue_reset),
      .i_tdesc_req_ready(tdesc_req_ready),
      .i_tdesc_rsp_offer(tdesc_rsp_offer),
      .i_tdesc_rsp      (tdesc_rsp),
      .i_dispatch_ready (dispatch_ready),
      .i_csr_job_end    (csr_job_end),
      .i_done_offer     (done_offer),
      .i_done_slot      (done_slot),
      .i_done_bag       (done_bag),
      .i_done_fail      (done_fail),
      .i_inv_ready      (inv_ready),
      .i_inv_done_offer (inv_done_offer),
      .i_err_ready      (err_ready),
      .i_track          (track),
      .i_arready        (arready),
      .i_rvalid         (rvalid),
      .i_rid            (rid),
      .i_rdata          (rdata),
      .i_rresp          (rresp),
      .i_rlast          (rlast),
      .i_awready        (awready),
      .i_wready         (wready),
      .i_bvalid         (bvalid),
      .i_bid            (bid),
      .i_wdog_ctrl      (WDOG_W'(64))
  );

  function automatic logic chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // A ring entry: mostly jobs that pass the field checks, some commands, some
  // PREFETCH commands with an aligned list and some UPDATEs
  function automatic logic [CTRL_DATA_W-1:0] descriptor_beat();
    logic [CTRL_DATA_W-1:0] data;
    data = {8{$urandom}};
    if (!chance(20)) begin
      if (chance(15)) begin
        data[3:0] = OP_PREFETCH;
      end else if (chance(15)) begin
        data[3:0] = OP_UPDATE;
        data[24:16] = 9'h080 | 9'($urandom_range(0, 1));
        data[66:64] = '0;
        data[194:192] = '0;
      end else begin
        data[3:0]   = chance(10) ? 4'($urandom_range(2, 3)) : OP_JOB;
        data[23:16] = 8'h10;
        data[66:64] = '0;
      end
      data[130:128] = '0;
    end
    return data;
  endfunction

  // Words 8 to 15: aligned addresses and strides, and at most 2^16 gradient
  // rows within the first 2^40 bytes, so that most UPDATEs pass
  function automatic logic [CTRL_DATA_W-1:0] second_beat();
    logic [CTRL_DATA_W-1:0] data;
    data = {8{$urandom}};
    if (!chance(10)) begin
      data[1:0] = '0;
      data[63:40] = '0;
      data[65:64] = '0;
      data[127:112] = '0;
      data[130:128] = '0;
    end
    return data;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    queue_abort <= '0;
    queue_reset <= '0;
    if (cycle % 5000 == 0) begin
      abort_chance <= $urandom_range(0, 3);
    end
    if (reset_left != 0 || cycle >= CYCLES || $urandom_range(0, 19999) == 0) begin
      reset_left <= (reset_left != 0) ? reset_left - 1 : RESET_CYCLES - 1;
      rst_n <= 1'b0;
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        cfg[queue] <= '0;
        cfg[queue].ring_base <= ADDR_W'($urandom) << RING_ENTRY_SHIFT;
        cfg[queue].ring_size_log2 <= RING_SIZE_W'(3);
        cfg[queue].cpl_base <= ADDR_W'($urandom) << CPL_ENTRY_SHIFT;
        cfg[queue].cpl_size_log2 <= RING_SIZE_W'(4);
        cfg[queue].weight <= WRR_WEIGHT_W'($urandom_range(0, 3));
        cfg[queue].enable <= 1'b1;
      end
      resetting_last <= '0;
      read_id.delete();
      read_len.delete();
      write_id.delete();
      b_id.delete();
      beat_index = 0;
      w_beats = 0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      rst_n <= 1'b1;

      // Software: doorbells, records read back, pause and its release
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        queue_status_t status;
        status = u_fv.queue_status[queue];
        resetting_last[queue] <= status.resetting;
        cfg[queue].cpl_head <= status.cpl_tail;
        if (chance(20) && RING_PTR_W'(cfg[queue].ring_tail - status.ring_head) < RING_PTR_W'(8)) begin
          cfg[queue].ring_tail <= cfg[queue].ring_tail + 1'b1;
        end
        if (chance(abort_chance) && $urandom_range(0, 9) == 0) begin
          queue_abort[queue] <= 1'b1;
          cfg[queue].pause   <= 1'b1;
        end else if (chance(abort_chance) && $urandom_range(0, 39) == 0) begin
          queue_reset[queue] <= 1'b1;
          cfg[queue].pause   <= 1'b1;
        end else if (cfg[queue].pause && chance(2)) begin
          cfg[queue].pause <= 1'b0;
        end else if (chance(abort_chance) && $urandom_range(0, 19) == 0) begin
          cfg[queue].pause <= 1'b1;
        end
        if (resetting_last[queue] && !status.resetting) begin
          cfg[queue].ring_tail <= '0;
          cfg[queue].cpl_head  <= '0;
          cfg[queue].pause     <= 1'b0;
        end
      end

      // nh_regs, nh_csr and the rest of the pipeline
      tdesc_req_ready <= chance(70);
      tdesc_rsp_offer <= chance(70);
      tdesc_rsp.ok <= !chance(10);
      tdesc_rsp.reason <= chance(50) ? ERR_TABLE_INVALID : ERR_TABLE_ECC;
      tdesc_rsp.desc <= '0;
      tdesc_rsp.desc.dim <= DIM_W'($urandom_range(1, 16));
      tdesc_rsp.desc.stride <= chance(80) ? STRIDE_W'(16'h1000) : STRIDE_W'(0);
      dispatch_ready <= chance(70);
      done_offer <= chance(30);
      done_slot <= JOB_SLOT_W'($urandom);
      done_bag <= BAG_W'($urandom);
      done_fail <= chance(20);
      inv_ready <= chance(60) && !u_fv.inv_out_r;
      inv_done_offer <= chance(40);
      err_ready <= chance(80);
      track <= chance(30);
      for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
        csr_job_end[slot].status <= job_status_e'($urandom_range(0, 3));
        csr_job_end[slot].reason <= err_reason_e'($urandom_range(0, 28));
      end

      // Read channels
      if (ar_fire_q) begin
        read_id.push_back(ar_id_q);
        read_len.push_back(ar_len_q);
      end
      arready <= chance(70);
      if (r_fire_q) begin
        if (rlast) begin
          void'(read_id.pop_front());
          void'(read_len.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
        rvalid <= 1'b0;
      end
      if ((!rvalid || r_fire_q) && read_id.size() != 0 && chance(60)) begin
        rvalid <= 1'b1;
        rid <= read_id[0];
        rlast <= beat_index == int'(read_len[0]);
        rdata <= (beat_index == 0) ? descriptor_beat() : second_beat();
        rresp <= chance(3) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end

      // Write channels, one record a burst
      if (aw_fire_q) begin
        write_id.push_back(aw_id_q);
      end
      if (w_fire_q) begin
        w_beats++;
      end
      while (write_id.size() != 0 && w_beats != 0) begin
        b_id.push_back(write_id.pop_front());
        w_beats--;
      end
      awready <= chance(70);
      wready <= chance(70);
      if (b_fire_q) begin
        void'(b_id.pop_front());
        bvalid <= 1'b0;
      end
      if ((!bvalid || b_fire_q) && b_id.size() > int'(b_fire_q) && chance(60)) begin
        bvalid <= 1'b1;
        bid <= b_id[int'(b_fire_q)];
      end
    end
  end

  // Handshakes as the clock edge saw them
  always @(posedge clk) begin
    ar_fire_q <= rst_n && u_fv.arvalid && arready;
    ar_id_q <= u_fv.arid;
    ar_len_q <= u_fv.arlen;
    r_fire_q <= rst_n && rvalid && u_fv.rready;
    aw_fire_q <= rst_n && u_fv.awvalid && awready;
    aw_id_q <= u_fv.awid;
    w_fire_q <= rst_n && u_fv.wvalid && wready;
    b_fire_q <= rst_n && bvalid && u_fv.bready;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.track_start) begin
        sent_jobs <= sent_jobs + 1;
        if (u_fv.track_ring_reason_r != ERR_NONE) begin
          ring_rejects <= ring_rejects + 1;
        end
      end
      if (u_fv.pf_cmd_valid) begin
        pf_sent <= pf_sent + 1;
        if (u_fv.track_start && !dispatch_ready) begin
          pf_sent_unready <= pf_sent_unready + 1;
        end
      end
      if (u_fv.dispatch_valid && dispatch_ready && u_fv.dispatch.reject
          && u_fv.u_dut.slot_opcode[u_fv.dispatch.slot] == OP_PREFETCH) begin
        pf_rejects <= pf_rejects + 1;
      end
      if (u_fv.u_dut.pf_done_take && u_fv.track_r == u_fv.TRACK_LIVE
          && u_fv.u_dut.pf_done_slot == u_fv.track_slot_r) begin
        pf_done <= pf_done + 1;
      end
      if (u_fv.abort_valid && u_fv.track_r == u_fv.TRACK_LIVE
          && u_fv.abort_slot == u_fv.track_slot_r) begin
        track_aborts <= track_aborts + 1;
      end
      if (u_fv.track_first_done_r && u_fv.stop_r[u_fv.track_queue_r]) begin
        stopped_releases <= stopped_releases + 1;
      end
      if (u_fv.released != '0 && u_fv.u_dut.disp_req != '0) begin
        resumes <= resumes + 1;
      end
      if (u_fv.u_dut.reset_done != '0) begin
        drains <= drains + 1;
      end
      if (u_fv.track_start && u_fv.track_handed_r) begin
        updates_sent <= updates_sent + 1;
      end
      if (u_fv.u_dut.done_valid && u_fv.end_walked_r[u_fv.u_dut.done.slot]
          && u_fv.update_slot_r[u_fv.u_dut.done.slot]) begin
        updates_done <= updates_done + 1;
      end
      if (u_fv.u_dut.o_table_bad_valid) begin
        marks <= marks + 1;
      end
    end
  end

  final begin
    if (sent_jobs == 0 || ring_rejects == 0 || track_aborts == 0 || stopped_releases == 0
        || resumes == 0 || drains == 0 || pf_sent_unready == 0 || pf_rejects == 0
        || pf_done == 0 || updates_sent == 0 || updates_done == 0 || marks == 0) begin
      $error(
          "nh_fv_disp_tb: a trigger was never hit: %0d sent, %0d ring rejections, %0d aborts, %0d released, %0d resumed, %0d drains, %0d PREFETCH tracked past an unready nh_csr, %0d PREFETCH rejected, %0d tracked PREFETCH done, %0d tracked UPDATEs sent after their start walk, %0d UPDATEs done after their end walk, %0d tables marked bad",
          sent_jobs, ring_rejects, track_aborts, stopped_releases, resumes, drains,
          pf_sent_unready, pf_rejects, pf_done, updates_sent, updates_done, marks);
    end else begin
      $display(
          "nh_fv_disp_tb: finished %0d cycles, %0d tracked jobs sent, %0d ring rejections, %0d aborts, %0d slots freed while stopped, %0d resumes, %0d queue resets drained, %0d PREFETCH handed off (%0d tracked past an unready nh_csr), %0d PREFETCH rejected, %0d tracked PREFETCH done, %0d tracked UPDATEs sent after their start walk, %0d UPDATEs done after their end walk, %0d tables marked bad",
          CYCLES, sent_jobs, ring_rejects, track_aborts, stopped_releases, resumes, drains,
          pf_sent, pf_sent_unready, pf_rejects, pf_done, updates_sent, updates_done, marks);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
