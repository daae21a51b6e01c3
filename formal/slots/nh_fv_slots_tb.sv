// Random stimulus for the nh_qmgr_slots harness at 2 and 4 slots with 2
// queues and at the shipped 4 slots and 8 queues. Aborts and queue resets come
// as one-cycle pulses, as nh_regs sends them.
module nh_fv_slots_tb;

  import nh_pkg::*;

  localparam int CYCLES = 100000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic clk = 1'b1;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   reset_left = RESET_CYCLES;
  int   alloc_chance = 50;
  int   sent_chance = 50;
  int   retire_chance = 30;
  int   abort_chance = 2;

  always #1 clk = !clk;

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 1000 == 0) begin
      alloc_chance  <= $urandom_range(10, 90);
      sent_chance   <= $urandom_range(10, 90);
      retire_chance <= $urandom_range(5, 60);
      abort_chance  <= $urandom_range(0, 8);
    end
    if (reset_left != 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else if ($urandom_range(0, 9999) == 0 || cycle >= CYCLES) begin
      reset_left <= RESET_CYCLES - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  for (genvar size = 0; size < 3; size++) begin : g_size
    localparam int SLOTS = (size == 0) ? 2 : NUM_JOB_SLOTS;
    localparam int QUEUES = (size == 2) ? NUM_QUEUES : 2;
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
    localparam int QUEUE_INDEX_W = (QUEUES > 1) ? $clog2(QUEUES) : 1;

    logic                     alloc;
    logic [QUEUE_INDEX_W-1:0] alloc_queue;
    logic                     sent;
    logic [       SLOT_W-1:0] sent_slot;
    logic                     retire;
    logic [       SLOT_W-1:0] retire_slot;
    logic [       QUEUES-1:0] queue_abort;
    logic [       QUEUES-1:0] queue_reset;
    logic                     track;
    int                       track_aborts = 0;
    int                       again_aborts = 0;
    int                       long_waits = 0;
    int                       drains = 0;
    int                       releases = 0;

    nh_fv_slots #(
        .SLOTS (SLOTS),
        .QUEUES(QUEUES)
    ) u_fv (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_alloc      (alloc),
        .i_alloc_queue(alloc_queue),
        .i_sent       (sent),
        .i_sent_slot  (sent_slot),
        .i_retire     (retire),
        .i_retire_slot(retire_slot),
        .i_queue_abort(queue_abort),
        .i_queue_reset(queue_reset),
        .i_track      (track)
    );

    // Send a busy slot not sent yet, retire a sent one, and take a job only
    // into a free slot of a queue that is not resetting
    always @(negedge clk) begin
      logic [QUEUE_INDEX_W-1:0] queue;
      int                       first;
      alloc <= 1'b0;
      sent <= 1'b0;
      retire <= 1'b0;
      queue_abort <= '0;
      queue_reset <= '0;
      queue = QUEUE_INDEX_W'($urandom_range(0, QUEUES - 1));
      alloc_queue <= queue;
      sent_slot <= '0;
      retire_slot <= '0;
      track <= $urandom_range(0, 2) == 0;
      if (rst_n) begin
        alloc <= u_fv.free_found && !u_fv.resetting_r[queue] && $urandom_range(
            0, 99
        ) < alloc_chance;
        first = $urandom_range(0, SLOTS - 1);
        for (int step = 0; step < SLOTS; step++) begin
          int slot;
          slot = (first + step) % SLOTS;
          if (u_fv.busy[slot] && !u_fv.sent[slot] && !sent) begin
            sent <= $urandom_range(0, 99) < sent_chance;
            sent_slot <= SLOT_W'(slot);
            break;
          end
        end
        first = $urandom_range(0, SLOTS - 1);
        for (int step = 0; step < SLOTS; step++) begin
          int slot;
          slot = (first + step) % SLOTS;
          if (u_fv.busy[slot] && u_fv.sent[slot]) begin
            retire <= $urandom_range(0, 99) < retire_chance;
            retire_slot <= SLOT_W'(slot);
            break;
          end
        end
        for (int index = 0; index < QUEUES; index++) begin
          queue_abort[index] <= $urandom_range(0, 99) < abort_chance;
          queue_reset[index] <= $urandom_range(0, 399) < abort_chance;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_fv.track_abort) begin
          track_aborts <= track_aborts + 1;
        end
        if (u_fv.track_abort && u_fv.track_hit_prev_r) begin
          again_aborts <= again_aborts + 1;
        end
        if (u_fv.track_abort && int'(u_fv.track_wait_r) >= SLOTS - 1) begin
          long_waits <= long_waits + 1;
        end
        if (u_fv.track_r == u_fv.TRACK_DONE) begin
          releases <= releases + 1;
          if (u_fv.resetting_r[u_fv.track_queue_r]) begin
            drains <= drains + 1;
          end
        end
      end
    end
  end

  final begin
    int missing;
    missing = 0;
    if (g_size[0].track_aborts == 0 || g_size[1].track_aborts == 0 || g_size[2].track_aborts == 0
        || g_size[0].again_aborts == 0 || g_size[1].again_aborts == 0
        || g_size[2].again_aborts == 0 || g_size[0].long_waits == 0 || g_size[1].long_waits == 0
        || g_size[2].long_waits == 0 || g_size[0].drains == 0 || g_size[1].drains == 0
        || g_size[2].drains == 0) begin
      $error("nh_fv_slots_tb: a size never hit one of its triggers");
    end else begin
      $display(
          "nh_fv_slots_tb: finished %0d cycles, at 4 slots and 8 queues %0d releases, %0d aborts, %0d repeated, %0d after the longest waits, %0d drains",
          CYCLES, g_size[2].releases, g_size[2].track_aborts, g_size[2].again_aborts,
          g_size[2].long_waits, g_size[2].drains);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
