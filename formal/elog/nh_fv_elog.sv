// Formal harness for nh_regs_elog at full size. One logged record (i_mark) must
// reach the head with its own contents after exactly the records ahead of it,
// every counter must count every event it is given, and a waiting head read
// must finish within a bound.
module nh_fv_elog
  import nh_pkg::*;
  import nh_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_mark,
    input err_reason_e i_track_reason,
    input ram_id_e     i_track_ram,

    input logic       [NUM_ERR_SRCS-1:0] i_err_valid,
    input err_event_t [NUM_ERR_SRCS-1:0] i_err_event,
    input ecc_count_t [    NUM_RAMS-1:0] i_ecc_count,
    input logic                          i_pop,
    input logic                          i_clear_overflow,
    input logic       [ NUM_REASONS-1:0] i_clear_err_count,
    input logic       [    NUM_RAMS-1:0] i_clear_ecc_single,
    input logic       [    NUM_RAMS-1:0] i_clear_ecc_double
);

  localparam int LOG_DEPTH = 32;
  localparam int HEAD_WAIT = 3;
  localparam int REC_W = $bits(err_event_t);
  localparam int CODE_W = REC_W + nh_secded_check_w(REC_W);

  logic       [NUM_ERR_SRCS-1:0]       err_ready;
  logic       [             5:0]       count;
  logic       [            31:0]       overflow;
  logic                                head_valid;
  logic                                head_pending;
  err_event_t                          head;
  logic                                head_ecc;
  logic       [ NUM_REASONS-1:0][31:0] err_count;
  logic       [    NUM_RAMS-1:0][31:0] ecc_single;
  logic       [    NUM_RAMS-1:0][31:0] ecc_double;
  ecc_count_t                          own_ecc_count;
  logic                                inject_done;

  nh_regs_elog u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_err_valid       (i_err_valid),
      .o_err_ready       (err_ready),
      .i_err_event       (i_err_event),
      .i_ecc_count       (i_ecc_count),
      .i_pop             (i_pop),
      .i_clear_overflow  (i_clear_overflow),
      .i_clear_err_count (i_clear_err_count),
      .i_clear_ecc_single(i_clear_ecc_single),
      .i_clear_ecc_double(i_clear_ecc_double),
      .o_count           (count),
      .o_overflow        (overflow),
      .o_head_valid      (head_valid),
      .o_head_pending    (head_pending),
      .o_head            (head),
      .o_head_ecc        (head_ecc),
      .o_err_count       (err_count),
      .o_ecc_single      (ecc_single),
      .o_ecc_double      (ecc_double),
      .o_ecc_count       (own_ecc_count),
      .i_inject_arm      (1'b0),
      .i_inject_double   (1'b0),
      .i_inject_bit      (11'd0),
      .o_inject_done     (inject_done)
  );

  // Event taken this cycle
  logic              taken;
  err_event_t        taken_event;
  logic              counted;
  logic              pop_fire;
  logic              logged;
  logic              dropped;
  logic       [ 5:0] held_r;
  logic       [31:0] dropped_r;

  always_comb begin
    taken_event = '0;
    for (int source = 0; source < NUM_ERR_SRCS; source++) begin
      if (i_err_valid[source] && err_ready[source]) begin
        taken_event = taken_event | i_err_event[source];
      end
    end
  end

  assign taken = (i_err_valid & err_ready) != '0;
  assign counted = taken && taken_event.reason != ERR_LATE_RESPONSE;
  assign pop_fire = i_pop && head_valid;
  assign logged = counted && (int'(held_r) != LOG_DEPTH || pop_fire);
  assign dropped = counted && !logged;

  // Records held and records dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      dropped_r <= '0;
    end else begin
      held_r <= held_r + 6'(logged) - 6'(pop_fire);
      if (i_clear_overflow) begin
        dropped_r <= '0;
      end else if (dropped) begin
        dropped_r <= dropped_r + 1'b1;
      end
    end
  end

  // Tracked record and the records ahead of it
  logic             tag_log;
  logic             tag_pop;
  logic             tagged_r;
  logic       [5:0] ahead_r;
  err_event_t       tag_event_r;

  assign tag_log = logged && i_mark && !tagged_r;
  assign tag_pop = pop_fire && tagged_r && ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r <= 1'b0;
      ahead_r  <= '0;
    end else if (tag_log) begin
      tagged_r <= 1'b1;
      ahead_r  <= held_r - 6'(pop_fire);
    end else if (tag_pop) begin
      tagged_r <= 1'b0;
    end else if (pop_fire && tagged_r) begin
      ahead_r <= ahead_r - 1'b1;
    end
  end

  // The code word of the tracked record, as it went into the RAM
  logic [CODE_W-1:0] tag_code_r;

  always_ff @(posedge i_clk) begin
    if (tag_log) begin
      tag_event_r <= taken_event;
      tag_code_r  <= u_dut.u_ram.i_wdata;
    end
  end

  // Counts of the tracked reason and the tracked RAM
  logic [31:0] reason_count_r;
  logic [31:0] single_count_r;
  logic [31:0] double_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_count_r <= '0;
      single_count_r <= '0;
      double_count_r <= '0;
    end else begin
      if (i_clear_err_count[i_track_reason]) begin
        reason_count_r <= '0;
      end else if (taken && taken_event.reason == i_track_reason) begin
        reason_count_r <= reason_count_r + 1'b1;
      end
      if (i_clear_ecc_single[i_track_ram]) begin
        single_count_r <= '0;
      end else begin
        single_count_r <= single_count_r + 32'(i_ecc_count[i_track_ram].single);
      end
      if (i_clear_ecc_double[i_track_ram]) begin
        double_count_r <= '0;
      end else begin
        double_count_r <= double_count_r + 32'(i_ecc_count[i_track_ram].double);
      end
    end
  end

  // Cycles a record has waited for the head
  logic [2:0] head_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || head_valid || count == '0) begin
      head_wait_r <= '0;
    end else if (head_wait_r != '1) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  // Sources as they stood in the last cycle
  logic       [NUM_ERR_SRCS-1:0] waiting_r;
  err_event_t [NUM_ERR_SRCS-1:0] event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      waiting_r <= i_err_valid & ~err_ready;
    end
    event_r <= i_err_event;
  end

  logic unused_outputs;
  assign unused_outputs = ^{head_pending, own_ecc_count, inject_done};

`ifdef FORMAL
  logic        first_r = 1'b1;
  err_reason_e track_reason_r;
  ram_id_e     track_ram_r;

  always_ff @(posedge i_clk) begin
    first_r        <= 1'b0;
    track_reason_r <= i_track_reason;
    track_ram_r    <= i_track_ram;
  end

  // Interface contract: a waiting event holds, and the tracked names hold. The
  // RAM stand-in keeps the word that the tracked record is written to.
  always_comb begin
    if (first_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_track_fixed : assume (i_track_reason == track_reason_r && i_track_ram == track_ram_r);
    end
    m_track_ram : assume (int'(i_track_ram) < NUM_RAMS);
    if (i_rst_n) begin
      m_hold : assume ((waiting_r & ~i_err_valid) == '0);
      if (tag_log) begin
        m_ram_track : assume (u_dut.wr_ptr_r == u_dut.u_ram.track_addr_r);
      end
    end
  end

  for (genvar source = 0; source < NUM_ERR_SRCS; source++) begin : g_source
    always_comb begin
      if (i_rst_n && waiting_r[source]) begin
        m_event_hold : assume (i_err_event[source] == event_r[source]);
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      a_count : assert (count == held_r && int'(held_r) <= LOG_DEPTH);
      a_overflow : assert (overflow == dropped_r);
      a_tag_inside : assert (!tagged_r || ahead_r < held_r);
      if (tag_log) begin
        a_tag_write : assert (u_dut.log_write && u_dut.event_taken == taken_event);
      end
      // Checked on the code word that enters the decoder, because the solver
      // cannot get through the decoder in useful time. The SECDED proof shows
      // that this word decodes to the record.
      if (tagged_r && ahead_r == '0 && u_dut.read_s2_r) begin
        a_tag_code : assert (u_dut.read_code_r == tag_code_r);
      end
      a_reason_count : assert (err_count[i_track_reason] == reason_count_r);
      a_ecc_count :
      assert (ecc_single[i_track_ram] == single_count_r
          && ecc_double[i_track_ram] == double_count_r);
      a_head_progress : assert (int'(head_wait_r) <= HEAD_WAIT);
    end
  end

  // Helpers for induction: one head read at a time and only of a held record,
  // the pointers span the records held, and the tracked record sits in its RAM
  // word at its place in line
  always_comb begin
    if (i_rst_n) begin
      h_head_state :
      assert (32'(u_dut.read_s1_r) + 32'(u_dut.read_s2_r) + 32'(head_valid) <= 1
          && (!(u_dut.read_s1_r || u_dut.read_s2_r || head_valid) || held_r != '0));
      h_pointers : assert (u_dut.wr_ptr_r - u_dut.rd_ptr_r == held_r[4:0]);
      if (tagged_r) begin
        h_tag_place :
        assert (u_dut.rd_ptr_r + ahead_r[4:0] == u_dut.u_ram.track_addr_r
            && u_dut.u_ram.word_r == tag_code_r);
      end
      if (tagged_r && ahead_r == '0 && u_dut.read_s1_r) begin
        h_tag_read : assert (u_dut.u_ram.rdata_r == tag_code_r);
      end
    end
  end

  always_comb begin
    c_tag_pop : cover (i_rst_n && tag_pop && int'(count) == 2);
  end
`else
  for (genvar source = 0; source < NUM_ERR_SRCS; source++) begin : g_source
    m_hold :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        i_err_valid[source] && !err_ready[source] |=> i_err_valid[source] && $stable(
        i_err_event[source]
    ))
    else $error("nh_fv_elog: source %0d dropped a waiting event", source);
  end

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == held_r)
  else $error("nh_fv_elog: count %0d with %0d records logged", count, held_r);

  a_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dropped && !i_clear_overflow |=> overflow == $past(
      overflow
  ) + 1'b1)
  else $error("nh_fv_elog: dropped record not counted");

  a_tag_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tagged_r |-> ahead_r < held_r)
  else $error("nh_fv_elog: tracked record lost");

  a_tag_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tagged_r && ahead_r == '0 && head_valid |-> head == tag_event_r && !head_ecc)
  else $error("nh_fv_elog: head differs from the record logged");

  a_reason_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken && !i_clear_err_count[taken_event.reason]
      |=> err_count[$past(
      taken_event.reason
  )] == $past(
      err_count[taken_event.reason]
  ) + 1'b1)
  else $error("nh_fv_elog: event of reason %0d not counted", $past(taken_event.reason));

  a_ecc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ecc_single[i_track_ram] == single_count_r && ecc_double[i_track_ram] == double_count_r)
  else $error("nh_fv_elog: SECDED counts of RAM %0d wrong", i_track_ram);

  a_head_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count != '0 && !head_valid |-> ##[1:HEAD_WAIT] (head_valid || count == '0))
  else $error("nh_fv_elog: head not read within %0d cycles", HEAD_WAIT);
`endif

endmodule
