// Random error events from eight sources for the nh_regs_elog harness, with
// phases that fill the log, drain it and overflow it, pops, clears and SECDED
// counts. The followed reason and RAM change at every reset.
module nh_fv_elog_tb;
  import nh_pkg::*;

  localparam int CYCLES = 50000;
  localparam int RESET_EVERY = 5000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                           clk = 1'b1;
  logic                           rst_n = 1'b0;
  int                             cycle = 0;
  logic                           mark = 1'b0;
  err_reason_e                    track_reason = ERR_NONE;
  ram_id_e                        track_ram = RAM_DESC;
  logic        [NUM_ERR_SRCS-1:0] err_valid = '0;
  err_event_t  [NUM_ERR_SRCS-1:0] err_event = '0;
  ecc_count_t  [    NUM_RAMS-1:0] ecc_count = '0;
  logic                           pop = 1'b0;
  logic                           clear_overflow = 1'b0;
  logic        [ NUM_REASONS-1:0] clear_err_count = '0;
  logic        [    NUM_RAMS-1:0] clear_ecc_single = '0;
  logic        [    NUM_RAMS-1:0] clear_ecc_double = '0;
  int                             event_chance = 30;
  int                             pop_chance = 30;
  int                             heads = 0;
  int                             drops = 0;

  always #1 clk = !clk;

  nh_fv_elog u_fv (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_mark            (mark),
      .i_track_reason    (track_reason),
      .i_track_ram       (track_ram),
      .i_err_valid       (err_valid),
      .i_err_event       (err_event),
      .i_ecc_count       (ecc_count),
      .i_pop             (pop),
      .i_clear_overflow  (clear_overflow),
      .i_clear_err_count (clear_err_count),
      .i_clear_ecc_single(clear_ecc_single),
      .i_clear_ecc_double(clear_ecc_double)
  );

  function automatic err_event_t random_event();
    err_event_t value;
    value.reason = err_reason_e'($urandom_range(1, 29));
    value.queue = QUEUE_W'($urandom);
    value.job_tag = JOB_TAG_W'($urandom);
    value.bag = BAG_W'($urandom);
    value.table_id = TABLE_W'($urandom);
    value.index = {$urandom, $urandom};
    value.row_bag = 1'($urandom);
    return value;
  endfunction

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 400 == 0) begin
      event_chance <= $urandom_range(2, 60);
      pop_chance   <= $urandom_range(0, 80);
    end

    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      track_reason <= err_reason_e'($urandom_range(1, 29));
      track_ram <= ram_id_e'($urandom_range(0, NUM_RAMS - 1));
      err_valid <= '0;
    end else begin
      rst_n <= 1'b1;
      for (int source = 0; source < NUM_ERR_SRCS; source++) begin
        if (!u_fv.waiting_r[source]) begin
          err_valid[source] <= $urandom_range(0, 99) < event_chance;
          err_event[source] <= random_event();
        end
      end
    end

    mark <= $urandom_range(0, 19) == 0;
    pop <= $urandom_range(0, 99) < pop_chance;
    clear_overflow <= $urandom_range(0, 999) == 0;
    for (int reason = 0; reason < NUM_REASONS; reason++) begin
      clear_err_count[reason] <= $urandom_range(0, 1999) == 0;
    end
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      ecc_count[ram].single <= 2'($urandom_range(0, 2));
      ecc_count[ram].double <= 2'($urandom_range(0, 9) == 0);
      clear_ecc_single[ram] <= $urandom_range(0, 999) == 0;
      clear_ecc_double[ram] <= $urandom_range(0, 999) == 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.tagged_r && u_fv.ahead_r == '0 && u_fv.head_valid) begin
      heads <= heads + 1;
    end
    if (rst_n && u_fv.dropped) begin
      drops <= drops + 1;
    end
  end

  final begin
    if (heads == 0 || drops == 0) begin
      $error("nh_fv_elog_tb: %0d tracked heads and %0d dropped records, so a check ran idle",
             heads, drops);
    end else begin
      $display("nh_fv_elog_tb: finished %0d cycles, %0d tracked heads, %0d dropped records",
               CYCLES, heads, drops);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
