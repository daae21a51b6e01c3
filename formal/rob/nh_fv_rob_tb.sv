// Random users for the nh_rob harness: an allocator, four writers that fill
// allocated slots out of order and hold a write until it is taken, and a
// reader that reads and releases filled slots from the oldest. The followed
// slot changes at every reset.
module nh_fv_rob_tb;
  import nh_pkg::*;

  localparam int CYCLES = 100000;
  localparam int WR_PORTS = 4;
  localparam int RESET_EVERY = 1000;
  // The interface asks for a reset of at least 16 cycles
  localparam int RESET_CYCLES = 16;

  logic                        clk = 1'b1;
  logic                        rst_n = 1'b0;
  int                          cycle = 0;
  logic       [ROB_SLOT_W-1:0] track_slot = '0;
  logic       [           1:0] alloc_count = '0;
  logic       [  WR_PORTS-1:0] wr_valid = '0;
  rob_write_t [  WR_PORTS-1:0] wr = '0;
  logic                        rd_valid = 1'b0;
  logic                        rd_pair = 1'b0;
  logic       [ROB_SLOT_W-1:0] rd_slot = '0;
  logic       [           1:0] release_count = '0;
  int                          alloc_chance = 60;
  int                          write_chance = 60;
  int                          read_chance = 60;
  int                          track_reads = 0;

  // Allocated slots not yet given to a writer
  logic       [ROB_SLOT_W-1:0] unclaimed          [$];

  always #1 clk = !clk;

  nh_fv_rob u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_track_slot   (track_slot),
      .i_alloc_count  (alloc_count),
      .i_wr_valid     (wr_valid),
      .i_wr           (wr),
      .i_rd_valid     (rd_valid),
      .i_rd_pair      (rd_pair),
      .i_rd_slot      (rd_slot),
      .i_release_count(release_count)
  );

  // Inputs change on the falling edge, so a reset pulse is seen alike by the
  // design and by each assertion's disable condition
  always @(negedge clk) begin
    int free;
    int count;
    logic [ROB_SLOT_W-1:0] oldest;

    cycle <= cycle + 1;
    if (cycle % 500 == 0) begin
      alloc_chance <= $urandom_range(20, 100);
      write_chance <= $urandom_range(20, 100);
      read_chance  <= $urandom_range(20, 100);
    end

    if (cycle % RESET_EVERY < RESET_CYCLES || cycle >= CYCLES) begin
      rst_n <= 1'b0;
      track_slot <= ROB_SLOT_W'($urandom);
      unclaimed.delete();
      alloc_count <= '0;
      wr_valid <= '0;
      rd_valid <= 1'b0;
      release_count <= '0;
    end else begin
      rst_n <= 1'b1;

      // Release from the oldest while filled
      oldest = u_fv.release_next_r;
      count  = 0;
      if (u_fv.held_r != '0 && u_fv.slot_filled[oldest] && $urandom_range(
              0, 99
          ) < read_chance) begin
        count = 1;
        if (int'(u_fv.held_r) >= 2 && u_fv.slot_filled[oldest+1'b1] && $urandom_range(
                0, 1
            ) == 1) begin
          count = 2;
        end
      end
      release_count <= 2'(count);

      // Read one or two filled slots near the oldest
      rd_valid <= 1'b0;
      rd_slot <= oldest + ROB_SLOT_W'($urandom_range(0, 3));
      if ($urandom_range(0, 99) < read_chance) begin
        logic [ROB_SLOT_W-1:0] slot;
        slot = oldest + ROB_SLOT_W'($urandom_range(0, 3));
        if (u_fv.held(slot) && u_fv.slot_filled[slot]) begin
          rd_valid <= 1'b1;
          rd_slot <= slot;
          rd_pair <= u_fv.slot_filled[slot+1'b1] && u_fv.held(
              slot + 1'b1
          ) && $urandom_range(
              0, 1
          ) == 1;
        end
      end

      // Allocate within the free count
      free  = ROB_SLOTS - int'(u_fv.held_r);
      count = 0;
      if ($urandom_range(0, 99) < alloc_chance) begin
        count = $urandom_range(1, 2);
      end
      if (count > free) begin
        count = free;
      end
      alloc_count <= 2'(count);
      for (int index = 0; index < count; index++) begin
        unclaimed.push_back(u_fv.alloc_next_r + ROB_SLOT_W'(index));
      end

      // Writers hold a waiting write, else may take an unclaimed slot, out of order
      for (int port = 0; port < WR_PORTS; port++) begin
        if (!u_fv.wr_waiting_r[port]) begin
          wr_valid[port] <= 1'b0;
          if (unclaimed.size() > count && $urandom_range(0, 99) < write_chance) begin
            int pick;
            pick = $urandom_range(
                0, (unclaimed.size() - count > 8 ? 8 : unclaimed.size() - count) - 1);
            wr_valid[port] <= 1'b1;
            wr[port].slot  <= unclaimed[pick];
            for (int word = 0; word < SECTOR_W / 32; word++) begin
              wr[port].data[word*32+:32] <= $urandom;
            end
            wr[port].err <= rd_err_e'($urandom_range(0, 3));
            unclaimed.delete(pick);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.rd_hit != '0) begin
      track_reads <= track_reads + 1;
    end
  end

  final begin
    if (track_reads == 0) begin
      $error("nh_fv_rob_tb: the followed slots were never read");
    end else begin
      $display("nh_fv_rob_tb: finished %0d cycles, %0d reads of followed slots", CYCLES,
               track_reads);
    end
  end

  initial begin
    wait (cycle == CYCLES + RESET_CYCLES);
    $finish;
  end

endmodule
