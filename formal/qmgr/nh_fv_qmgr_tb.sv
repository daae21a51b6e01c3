// Random traffic for the nh_qmgr control-master harness with the shipped 16
// read slots and a watchdog limit of 1 to 15, so that late answers come often.
module nh_fv_qmgr_tb;
  import nh_pkg::*;
  import nh_qmgr_pkg::*;

  localparam int CYCLES = 100000;
  localparam int RESET_EVERY = 5000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                  clk = 1'b1;
  logic                  rst_n = 1'b0;
  int                    cycle = 0;
  logic                  arready = 1'b0;
  logic                  r_offer = 1'b0;
  logic [           1:0] rresp = '0;
  logic [           7:0] rdata_raw = '0;
  logic [           3:0] wdog_raw = 4'd15;
  logic                  late_hold = 1'b0;
  logic                  csr_offer = 1'b0;
  logic [CTRL_TAG_W-1:0] csr_tag = '0;
  logic [           3:0] csr_len = '0;
  logic                  list_offer = 1'b0;
  logic [CTRL_TAG_W-1:0] list_tag = '0;
  logic [           3:0] list_len = '0;
  logic                  fetch_offer = 1'b0;
  logic [   QUEUE_W-1:0] fetch_queue = '0;
  logic                  push_offer = 1'b0;
  logic [JOB_SLOT_W-1:0] push_slot = '0;
  logic [   QUEUE_W-1:0] push_queue = '0;
  logic                  push_reject = 1'b0;
  logic                  done_offer = 1'b0;
  logic [JOB_SLOT_W-1:0] done_slot = '0;
  logic                  cmd_offer = 1'b0;
  logic [   QUEUE_W-1:0] cmd_queue = '0;
  logic                  awready = 1'b0;
  logic                  wready = 1'b0;
  logic                  b_offer = 1'b0;
  logic [           1:0] bresp = '0;
  logic                  err_ready = 1'b0;
  int                    records = 0;
  int                    retired = 0;
  int                    cpl_lates = 0;
  int                    b_gaps = 0;
  int                    busy_chance = 50;
  int                    timeouts = 0;
  int                    answered = 0;
  int                    list_timeouts = 0;
  int                    list_answered = 0;
  int                    fetch_ends = 0;
  int                    lates = 0;

  always #1 clk = !clk;

  nh_fv_qmgr #(
      .SLOTS(RD_SLOTS)
  ) u_fv (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_arready    (arready),
      .i_r_offer    (r_offer),
      .i_rresp      (rresp),
      .i_rdata_raw  (rdata_raw),
      .i_wdog_raw   (wdog_raw),
      .i_late_hold  (late_hold),
      .i_csr_offer  (csr_offer),
      .i_csr_tag    (csr_tag),
      .i_csr_len    (csr_len),
      .i_list_offer (list_offer),
      .i_list_tag   (list_tag),
      .i_list_len   (list_len),
      .i_fetch_offer(fetch_offer),
      .i_fetch_queue(fetch_queue),
      .i_push_offer (push_offer),
      .i_push_slot  (push_slot),
      .i_push_queue (push_queue),
      .i_push_reject(push_reject),
      .i_done_offer (done_offer),
      .i_done_slot  (done_slot),
      .i_cmd_offer  (cmd_offer),
      .i_cmd_queue  (cmd_queue),
      .i_awready    (awready),
      .i_wready     (wready),
      .i_b_offer    (b_offer),
      .i_bresp      (bresp),
      .i_err_ready  (err_ready)
  );

  // A second harness checks the record bound, with no commands and with the
  // done, AW and W answers hurried along whenever one falls due
  logic                  bound_done_offer;
  logic [JOB_SLOT_W-1:0] bound_done_slot;
  logic                  bound_awready;
  logic                  bound_wready;
  int                    bound_records = 0;
  int                    bound_oldest = 0;

  always_comb begin
    bound_done_offer = done_offer;
    bound_done_slot  = done_slot;
    for (int slot = 0; slot < NUM_JOB_SLOTS; slot++) begin
      if (u_bound.slot_busy_r[slot] && !u_bound.slot_done_r[slot]
          && int'(u_bound.done_age_r[slot]) >= u_bound.DONE_BOUND - 1) begin
        bound_done_offer = 1'b1;
        bound_done_slot  = JOB_SLOT_W'(slot);
      end
    end
    bound_awready = awready || int'(u_bound.aw_wait_r) >= u_bound.WAIT_BOUND - 1;
    bound_wready  = wready || int'(u_bound.w_wait_r) >= u_bound.WAIT_BOUND - 1;
  end

  nh_fv_qmgr #(
      .SLOTS   (RD_SLOTS),
      .RESPONSE(1'b1)
  ) u_bound (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_arready    (arready),
      .i_r_offer    (r_offer),
      .i_rresp      (rresp),
      .i_rdata_raw  (rdata_raw),
      .i_wdog_raw   (4'd15),
      .i_late_hold  (1'b0),
      .i_csr_offer  (csr_offer),
      .i_csr_tag    (csr_tag),
      .i_csr_len    (csr_len),
      .i_list_offer (list_offer),
      .i_list_tag   (list_tag),
      .i_list_len   (list_len),
      .i_fetch_offer(fetch_offer),
      .i_fetch_queue(fetch_queue),
      .i_push_offer (push_offer),
      .i_push_slot  (push_slot),
      .i_push_queue (push_queue),
      .i_push_reject(push_reject),
      .i_done_offer (bound_done_offer),
      .i_done_slot  (bound_done_slot),
      .i_cmd_offer  (1'b0),
      .i_cmd_queue  (cmd_queue),
      .i_awready    (bound_awready),
      .i_wready     (bound_wready),
      .i_b_offer    (1'b1),
      .i_bresp      (bresp),
      .i_err_ready  (err_ready)
  );

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      busy_chance <= $urandom_range(0, 50);
    end
    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      wdog_raw <= 4'($urandom_range(1, 15));
      arready <= 1'b0;
      r_offer <= 1'b0;
      csr_offer <= 1'b0;
      list_offer <= 1'b0;
      fetch_offer <= 1'b0;
      push_offer <= 1'b0;
      done_offer <= 1'b0;
      cmd_offer <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      b_offer <= 1'b0;
    end else begin
      rst_n <= 1'b1;
      arready <= $urandom_range(0, 99) >= busy_chance;
      r_offer <= $urandom_range(0, 99) >= busy_chance;
      rresp <= $urandom_range(0, 9) == 0 ? 2'($urandom) : 2'b00;
      rdata_raw <= 8'($urandom);
      late_hold <= $urandom_range(0, 9) == 0;
      csr_offer <= $urandom_range(0, 5) == 0;
      csr_tag <= CTRL_TAG_W'($urandom);
      csr_len <= $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'($urandom_range(0, 2));
      list_offer <= $urandom_range(0, 5) == 0;
      list_tag <= CTRL_TAG_W'($urandom);
      list_len <= $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'($urandom_range(0, 2));
      fetch_offer <= $urandom_range(0, 11) == 0;
      fetch_queue <= QUEUE_W'($urandom);
      push_offer <= $urandom_range(0, 3) == 0;
      push_slot <= JOB_SLOT_W'($urandom);
      push_queue <= QUEUE_W'($urandom);
      push_reject <= $urandom_range(0, 9) == 0;
      done_offer <= $urandom_range(0, 2) == 0;
      done_slot <= JOB_SLOT_W'($urandom);
      cmd_offer <= $urandom_range(0, 49) == 0;
      cmd_queue <= QUEUE_W'($urandom);
      awready <= $urandom_range(0, 99) >= busy_chance;
      wready <= $urandom_range(0, 99) >= busy_chance;
      b_offer <= $urandom_range(0, 99) >= busy_chance;
      bresp <= $urandom_range(0, 19) == 0 ? 2'b10 : 2'b00;
      err_ready <= $urandom_range(0, 1) == 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.rsp_valid && u_fv.rsp.last) begin
        if (u_fv.rsp.err == RD_TIMEOUT) begin
          timeouts <= timeouts + 1;
        end else begin
          answered <= answered + 1;
        end
      end
      if (u_fv.list_rsp_valid && u_fv.list_rsp.last) begin
        if (u_fv.list_rsp.err == RD_TIMEOUT) begin
          list_timeouts <= list_timeouts + 1;
        end else begin
          list_answered <= list_answered + 1;
        end
      end
      if (u_fv.fetch_end) begin
        fetch_ends <= fetch_ends + 1;
      end
      if (u_fv.late) begin
        lates <= lates + 1;
      end
      if (u_fv.job_record) begin
        records <= records + 1;
      end
      if (u_fv.job_retire) begin
        retired <= retired + 1;
      end
      if (u_bound.job_record) begin
        bound_records <= bound_records + 1;
        if (int'(u_bound.age_r[u_bound.record_next_r[u_bound.ORDER_IDX_W-1:0]]) > bound_oldest) begin
          bound_oldest <= int'(u_bound.age_r[u_bound.record_next_r[u_bound.ORDER_IDX_W-1:0]]);
        end
      end
      if (u_fv.cpl_late) begin
        cpl_lates <= cpl_lates + 1;
      end
      if (u_fv.u_cpl.b_gap) begin
        b_gaps <= b_gaps + 1;
      end
    end
  end

  final begin
    if (answered == 0 || timeouts == 0 || list_answered == 0 || list_timeouts == 0
        || fetch_ends == 0 || lates == 0 || records == 0 || retired == 0 || cpl_lates == 0
        || b_gaps == 0 || bound_records == 0) begin
      $error(
          "nh_fv_qmgr_tb: %0d reads answered, %0d timed out, %0d list reads answered, %0d timed out, %0d fetches ended, %0d late, %0d records, %0d retired, %0d late B, %0d BREADY gaps, %0d bounded records",
          answered, timeouts, list_answered, list_timeouts, fetch_ends, lates, records, retired,
          cpl_lates, b_gaps, bound_records);
    end else begin
      $display(
          "nh_fv_qmgr_tb: finished %0d cycles, %0d reads answered, %0d timed out, %0d list reads answered, %0d timed out, %0d fetches, %0d late answers, %0d records, %0d jobs retired, %0d late B, %0d BREADY gaps, %0d bounded records (oldest at age %0d of %0d)",
          CYCLES, answered, timeouts, list_answered, list_timeouts, fetch_ends, lates, records,
          retired, cpl_lates, b_gaps, bound_records, bound_oldest, u_bound.RECORD_BOUND);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
