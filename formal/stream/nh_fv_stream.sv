// Formal harness for nh_csr_stream, the reader of the offsets of the second
// pass and of the bases: a beat is read from the ring only once every beat of
// its burst has landed, and no beat of a burst with a failed beat is read when
// the job's end comes with that beat, as nh_csr makes it come
module nh_fv_stream
  import nh_pkg::*;
  import nh_csr_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start_offer,
    input logic [   JOB_SLOT_W-1:0] i_job,
    input logic [             11:0] i_addr,
    input logic [              5:0] i_count,
    input logic                     i_idx64,
    input logic [NUM_JOB_SLOTS-1:0] i_other_end,
    input logic                     i_take_offer,
    input logic                     i_land_offer,
    input logic                     i_land_fail,
    input logic                     i_grant,
    input logic                     i_beat_ready
);

  localparam int MEM_DEPTH = 4;
  localparam int MEM_W = $clog2(MEM_DEPTH);

  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job;
    logic [OFF_ENTRY_W-1:0] entry;
    logic [BURST_W-1:0] beats;
  } burst_t;

  logic                           start;
  logic                           busy;
  logic                           req_valid;
  read_req_t                      req;
  logic                           req_take;
  logic                           land_valid;
  logic       [  OFF_ENTRY_W-1:0] land_entry;
  logic                           land_last;
  logic                           rd_valid;
  logic       [  OFF_ENTRY_W-1:0] rd_entry;
  logic                           rd_grant;
  logic                           beat_valid;
  off_beat_t                      beat;
  logic       [NUM_JOB_SLOTS-1:0] ending_r;
  logic       [NUM_JOB_SLOTS-1:0] ending;

  // A job starts only on an idle stream, with a short array
  assign start = i_rst_n && i_start_offer && !busy && i_count != '0;
  assign rd_grant = rd_valid && i_grant;

  nh_csr_stream #(
      .KIND(KIND_BASE)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (start),
      .i_job       (i_job),
      .i_addr      (ADDR_W'(i_addr)),
      .i_count     (OFF_COUNT_W'(i_count)),
      .i_idx64     (i_idx64),
      .i_ending    (ending),
      .o_busy      (busy),
      .o_req_valid (req_valid),
      .i_req_take  (req_take),
      .o_req       (req),
      .i_land_valid(land_valid),
      .i_land_entry(land_entry),
      .i_land_last (land_last),
      .o_rd_valid  (rd_valid),
      .o_rd_entry  (rd_entry),
      .i_rd_grant  (rd_grant),
      .i_rd_data   ('0),
      .i_rd_single (1'b0),
      .i_rd_double (1'b0),
      .o_beat_valid(beat_valid),
      .i_beat_ready(i_beat_ready || ending[u_dut.job_r]),
      .o_beat      (beat)
  );

  // Control memory: bursts land in the order taken, one beat a cycle at most
  burst_t [MEM_DEPTH-1:0] mem_r;
  logic   [    MEM_W-1:0] mem_head_r;
  logic   [      MEM_W:0] mem_count_r;
  logic   [  BURST_W-1:0] mem_beat_r;
  burst_t                 mem_head;
  logic                   mem_failed_r;

  assign mem_head = mem_r[mem_head_r];
  assign req_take = i_rst_n && i_take_offer && req_valid && int'(mem_count_r) < MEM_DEPTH;
  assign land_valid = i_rst_n && i_land_offer && mem_count_r != '0;
  assign land_entry = mem_head.entry + OFF_ENTRY_W'(mem_beat_r);
  assign land_last = mem_beat_r == mem_head.beats - 1'b1;

  // nh_csr ends the job of a failed beat in the cycle that beat lands
  always_comb begin
    ending = ending_r;
    if (land_valid && i_land_fail) begin
      ending[mem_head.job] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_head_r   <= '0;
      mem_count_r  <= '0;
      mem_beat_r   <= '0;
      mem_failed_r <= 1'b0;
      ending_r     <= '0;
    end else begin
      logic pop;
      pop = land_valid && land_last;
      mem_head_r  <= mem_head_r + MEM_W'(pop);
      mem_count_r <= mem_count_r + (MEM_W + 1)'(req_take) - (MEM_W + 1)'(pop);
      if (land_valid) begin
        mem_beat_r   <= pop ? '0 : mem_beat_r + 1'b1;
        mem_failed_r <= !pop && (mem_failed_r || i_land_fail);
      end
      ending_r <= ending | i_other_end;
      if (start) begin
        ending_r[i_job] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      mem_r[mem_head_r+MEM_W'(mem_count_r)] <= '{job: req.job, entry: req.entry, beats: req.beats};
    end
  end

  // Harness record per ring entry: its burst has landed whole, and one of
  // that burst's beats failed
  logic [OFF_BEATS-1:0] whole_r;
  logic [OFF_BEATS-1:0] failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      whole_r  <= '0;
      failed_r <= '0;
    end else begin
      if (rd_grant) begin
        whole_r[rd_entry]  <= 1'b0;
        failed_r[rd_entry] <= 1'b0;
      end
      if (land_valid && land_last) begin
        for (int entry = 0; entry < OFF_BEATS; entry++) begin
          if (OFF_ENTRY_W'(OFF_ENTRY_W'(entry) - mem_head.entry) < OFF_ENTRY_W'(mem_head.beats))
              begin
            whole_r[entry]  <= 1'b1;
            failed_r[entry] <= mem_failed_r || i_land_fail;
          end
        end
      end
      if (u_dut.finishing || start) begin
        whole_r  <= '0;
        failed_r <= '0;
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{beat_valid, beat, req};

`ifdef FORMAL
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_cycle_r <= 1'b0;
  end

  always_comb begin
    if (first_cycle_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_rst_n && !first_cycle_r) begin
      a_read_whole : assert (!rd_grant || whole_r[rd_entry]);
      a_read_clean : assert (!rd_grant || !failed_r[rd_entry]);
    end
  end

  always_comb begin
    c_two_bursts : cover (i_rst_n && rd_grant && u_dut.burst_head_r != '0);
    c_failed_held : cover (i_rst_n && land_valid && i_land_fail && !land_last
        && u_dut.landed_r[u_dut.read_ptr_r]);
  end
`else
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge i_clk) reset_seen <= reset_seen || !i_rst_n;

  // A beat is read only once its whole burst has landed
  a_read_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      rd_grant |-> whole_r[rd_entry])
  else $error("nh_fv_stream: entry %0d read before its burst had landed", rd_entry);

  // No beat of a burst with a failed beat is read
  a_read_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      rd_grant |-> !failed_r[rd_entry])
  else $error("nh_fv_stream: entry %0d read from a burst with a failed beat", rd_entry);
`endif

endmodule
