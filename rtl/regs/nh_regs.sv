// Register block: AXI4-Lite slave, global registers and the counter blocks
//
// Write address and data are taken independently and the write happens once
// both are held and the response channel is free. A read is registered: the
// address is decoded in the cycle it is accepted and the data leaves on the
// next. A table commit holds the write response until the descriptor is in its
// RAM, and a read of the error-log head waits until the head record is loaded.
// A CACHE_WAYS write and a table commit each raise a pulse for nh_pf in the
// first cycle in which a dispatch reads the new value. The queue registers
// live in nh_regs_queue.
module nh_regs
  import nh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    output logic [            1:0] o_s_axil_bresp,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,

    // Queues
    output queue_cfg_t    [NUM_QUEUES-1:0] o_queue_cfg,
    output logic          [NUM_QUEUES-1:0] o_queue_abort,
    output logic          [NUM_QUEUES-1:0] o_queue_reset,
    input  queue_status_t [NUM_QUEUES-1:0] i_queue_status,
    input  logic          [NUM_QUEUES-1:0] i_cpl_event,

    // Snapshot changes for the PREFETCH drops
    output logic [NUM_QUEUES-1:0] o_ways_write,
    output logic                  o_commit_valid,
    output logic [   TABLE_W-1:0] o_commit_table,

    // Table descriptor lookup
    input  logic                     i_tdesc_req_valid,
    output logic                     o_tdesc_req_ready,
    input  logic       [TABLE_W-1:0] i_tdesc_req_table,
    output logic                     o_tdesc_rsp_valid,
    output tdesc_rsp_t               o_tdesc_rsp,
    input  logic                     i_table_bad_valid,
    input  logic       [TABLE_W-1:0] i_table_bad_table,

    // Watchdog limits
    output logic [        WDOG_W-1:0]             o_wdog_ctrl,
    output logic [NUM_READ_PORTS-1:0][WDOG_W-1:0] o_wdog_read,
    output logic [        WDOG_W-1:0]             o_wdog_out,

    // Error events and ECC
    input  logic        [NUM_ERR_SRCS-1:0] i_err_valid,
    output logic        [NUM_ERR_SRCS-1:0] o_err_ready,
    input  err_event_t  [NUM_ERR_SRCS-1:0] i_err_event,
    input  ecc_count_t  [    NUM_RAMS-1:0] i_ecc_count,
    output ecc_inject_t                    o_ecc_inject,
    input  logic        [    NUM_RAMS-1:0] i_ecc_inject_done,

    // Status
    input logic i_cache_ready,
    input logic i_pf_busy,

    // Cache lookup outcomes and prefetch counts
    input lookup_count_t [CACHE_BANKS-1:0] i_lookup_count,
    input pf_count_t                       i_pf_count,

    output logic [NUM_QUEUES-1:0] o_irq
);

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_WDOG_CTRL = 16'h0010;
  localparam logic [15:0] REG_WDOG_RD0 = 16'h0014;
  localparam logic [15:0] REG_WDOG_RD1 = 16'h0018;
  localparam logic [15:0] REG_WDOG_OUT = 16'h001C;
  localparam logic [15:0] REG_ECC_INJECT = 16'h0020;
  localparam logic [15:0] REG_IRQ_SUMMARY = 16'h0024;
  localparam logic [15:0] REG_TD_BASE_LO = 16'h0040;
  localparam logic [15:0] REG_TD_BASE_HI = 16'h0044;
  localparam logic [15:0] REG_TD_LAST_ROW = 16'h0048;
  localparam logic [15:0] REG_TD_CFG = 16'h004C;
  localparam logic [15:0] REG_TD_COMMIT = 16'h0050;
  localparam logic [15:0] REG_TD_VALID_LO = 16'h0058;
  localparam logic [15:0] REG_TD_VALID_HI = 16'h005C;
  localparam logic [15:0] REG_TD_BAD_LO = 16'h0060;
  localparam logic [15:0] REG_TD_BAD_HI = 16'h0064;
  localparam logic [15:0] REG_ELOG_COUNT = 16'h0080;
  localparam logic [15:0] REG_ELOG_OVERFLOW = 16'h0084;
  localparam logic [15:0] REG_ELOG_POP = 16'h0088;
  localparam logic [15:0] REG_ELOG_HEAD0 = 16'h0090;
  localparam logic [15:0] REG_ELOG_HEAD1 = 16'h0094;
  localparam logic [15:0] REG_ELOG_HEAD2 = 16'h0098;
  localparam logic [15:0] REG_ELOG_HEAD3 = 16'h009C;
  localparam logic [15:0] REG_ERR_COUNT = 16'h0100;
  localparam logic [15:0] REG_ECC_COUNT = 16'h0180;
  localparam logic [15:0] REG_CACHE_COUNT = 16'h0200;
  localparam logic [15:0] REG_PF_COUNT = 16'h0240;
  localparam int PF_COUNTERS = 6;
  localparam logic [15:0] REG_QUEUE = 16'h1000;

  localparam logic [31:0] ID_VALUE = 32'h4E48_534C;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0300;

  // Write channel holding
  logic aw_held_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic w_held_r;
  logic [AXIL_DATA_W-1:0] w_data_r;
  logic [3:0] w_strb_r;
  logic bvalid_r;
  logic [1:0] bresp_r;
  logic commit_wait_r;
  logic write_fire;

  // Read channel
  logic rvalid_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [1:0] rresp_r;
  logic read_fire;
  logic read_hit;
  logic [AXIL_DATA_W-1:0] read_value;

  // Global registers
  logic [WDOG_W-1:0] wdog_ctrl_r;
  logic [WDOG_W-1:0] wdog_rd0_r;
  logic [WDOG_W-1:0] wdog_rd1_r;
  logic [WDOG_W-1:0] wdog_out_r;
  logic [3:0] inject_ram_r;
  logic inject_double_r;
  logic [10:0] inject_bit_r;
  logic inject_arm_r;
  table_desc_t staged_r;
  logic [TABLE_W-1:0] commit_table_r;
  logic commit_ok_r;

  // Sub-blocks
  logic commit_start;
  logic commit_done;
  logic commit_ok;
  logic [NUM_TABLES-1:0] table_valid;
  logic [NUM_TABLES-1:0] table_bad;
  logic elog_pop;
  logic elog_clear_overflow;
  logic [NUM_REASONS-1:0] clear_err_count;
  logic [NUM_RAMS-1:0] clear_ecc_single;
  logic [NUM_RAMS-1:0] clear_ecc_double;
  logic [5:0] elog_count;
  logic [31:0] elog_overflow;
  logic elog_head_valid;
  logic elog_head_pending;
  err_event_t elog_head;
  logic elog_head_ecc;
  logic [NUM_REASONS-1:0][31:0] err_count;
  logic [NUM_RAMS-1:0][31:0] ecc_single;
  logic [NUM_RAMS-1:0][31:0] ecc_double;
  ecc_count_t [NUM_RAMS-1:0] ecc_count_all;
  logic [NUM_RAMS-1:0] inject_done_all;
  logic [NUM_RAMS-1:0] inject_arm;
  logic inject_used;
  ecc_count_t desc_ecc_count;
  ecc_count_t elog_ecc_count;
  logic desc_inject_done;
  logic elog_inject_done;
  logic [NUM_QUEUES-1:0] clear_cache_hit;
  logic [NUM_QUEUES-1:0] clear_cache_miss;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] cache_hit;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] cache_miss;
  logic [PF_COUNTERS-1:0] clear_pf;
  logic [COUNT_W-1:0] pf_read;

  // Decoded write
  logic [15:0] waddr;
  logic [31:0] wdata;
  logic wq_hit;
  logic [QUEUE_W-1:0] wq;
  logic [5:0] wq_offset;
  logic write_ok;
  logic queue_write;
  logic wq_write_hit;

  // Decoded read
  logic [15:0] raddr;
  logic rq_hit;
  logic [QUEUE_W-1:0] rq;
  logic [5:0] rq_offset;
  logic read_head;
  logic [31:0] ecc_read;
  logic queue_read_hit;
  logic [31:0] queue_read_value;

  function automatic logic [WDOG_W-1:0] wdog_clamp(input logic [WDOG_W-1:0] limit);
    wdog_clamp = (limit < WDOG_W'(WDOG_MIN)) ? WDOG_W'(WDOG_MIN) : limit;
  endfunction

  // AXI4-Lite write address and data
  assign o_s_axil_awready = i_rst_n && !aw_held_r;
  assign o_s_axil_wready = i_rst_n && !w_held_r;
  assign write_fire = aw_held_r && w_held_r && !bvalid_r && !commit_wait_r;
  assign waddr = {aw_addr_r[15:2], 2'b00};
  assign wdata = w_data_r;
  assign wq_hit = (waddr[15:9] == REG_QUEUE[15:9]);
  assign wq = waddr[8:6];
  assign wq_offset = waddr[5:0];

  // Which writes land on a register
  always_comb begin
    write_ok = 1'b1;
    if (w_strb_r != 4'hF) begin
      write_ok = 1'b0;
    end else if (wq_hit) begin
      write_ok = wq_write_hit;
    end else begin
      unique case (waddr) inside
        REG_ID, REG_VERSION, REG_STATUS, REG_WDOG_CTRL, REG_WDOG_RD0, REG_WDOG_RD1, REG_WDOG_OUT,
        REG_ECC_INJECT, REG_IRQ_SUMMARY, REG_TD_BASE_LO, REG_TD_BASE_HI, REG_TD_LAST_ROW,
        REG_TD_CFG, REG_TD_COMMIT, REG_TD_VALID_LO, REG_TD_VALID_HI, REG_TD_BAD_LO,
        REG_TD_BAD_HI, REG_ELOG_COUNT, REG_ELOG_OVERFLOW, REG_ELOG_POP, REG_ELOG_HEAD0,
        REG_ELOG_HEAD1, REG_ELOG_HEAD2, REG_ELOG_HEAD3:
        write_ok = 1'b1;
        [REG_ERR_COUNT : REG_ERR_COUNT + 16'h007C]: write_ok = 1'b1;
        [REG_ECC_COUNT : REG_ECC_COUNT + 16'(8 * NUM_RAMS - 4)]: write_ok = 1'b1;
        [REG_CACHE_COUNT : REG_CACHE_COUNT + 16'(8 * NUM_QUEUES - 4)]: write_ok = 1'b1;
        [REG_PF_COUNT : REG_PF_COUNT + 16'(4 * PF_COUNTERS - 4)]: write_ok = 1'b1;
        default: write_ok = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r <= 1'b0;
      w_data_r <= '0;
      w_strb_r <= '0;
      bvalid_r <= 1'b0;
      bresp_r <= AXI_RESP_OKAY;
      commit_wait_r <= 1'b0;
    end else begin
      if (i_s_axil_awvalid && o_s_axil_awready) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= i_s_axil_awaddr;
      end
      if (i_s_axil_wvalid && o_s_axil_wready) begin
        w_held_r <= 1'b1;
        w_data_r <= i_s_axil_wdata;
        w_strb_r <= i_s_axil_wstrb;
      end
      if (write_fire) begin
        bresp_r <= write_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
        if (commit_start) begin
          commit_wait_r <= 1'b1;
        end else begin
          aw_held_r <= 1'b0;
          w_held_r  <= 1'b0;
          bvalid_r  <= 1'b1;
        end
      end
      if (commit_wait_r && commit_done) begin
        commit_wait_r <= 1'b0;
        aw_held_r <= 1'b0;
        w_held_r <= 1'b0;
        bvalid_r <= 1'b1;
      end
      if (o_s_axil_bvalid && i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  assign o_s_axil_bvalid = bvalid_r;
  assign o_s_axil_bresp = bresp_r;
  assign commit_start = write_fire && write_ok && !wq_hit && (waddr == REG_TD_COMMIT);

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdog_ctrl_r <= WDOG_W'(WDOG_DEFAULT);
      wdog_rd0_r <= WDOG_W'(WDOG_DEFAULT);
      wdog_rd1_r <= WDOG_W'(WDOG_DEFAULT);
      wdog_out_r <= WDOG_W'(WDOG_DEFAULT);
      inject_ram_r <= '0;
      inject_double_r <= 1'b0;
      inject_bit_r <= '0;
      inject_arm_r <= 1'b0;
      staged_r <= '0;
      commit_table_r <= '0;
      commit_ok_r <= 1'b0;
    end else begin
      if (inject_used) begin
        inject_arm_r <= 1'b0;
      end
      if (write_fire && write_ok && !wq_hit) begin
        unique case (waddr)
          REG_WDOG_CTRL: wdog_ctrl_r <= wdog_clamp(wdata[WDOG_W-1:0]);
          REG_WDOG_RD0: wdog_rd0_r <= wdog_clamp(wdata[WDOG_W-1:0]);
          REG_WDOG_RD1: wdog_rd1_r <= wdog_clamp(wdata[WDOG_W-1:0]);
          REG_WDOG_OUT: wdog_out_r <= wdog_clamp(wdata[WDOG_W-1:0]);
          REG_ECC_INJECT: begin
            inject_ram_r <= wdata[3:0];
            inject_double_r <= wdata[8];
            inject_bit_r <= wdata[26:16];
            inject_arm_r <= wdata[31];
          end
          REG_TD_BASE_LO: staged_r.base[31:0] <= wdata;
          REG_TD_BASE_HI: staged_r.base[47:32] <= wdata[15:0];
          REG_TD_LAST_ROW: staged_r.last_row <= wdata;
          REG_TD_CFG: begin
            staged_r.stride <= wdata[15:0];
            staged_r.dim <= wdata[25:16];
            staged_r.fmt <= row_fmt_e'(wdata[30:28]);
          end
          REG_TD_COMMIT: commit_table_r <= wdata[TABLE_W-1:0];
          default: ;
        endcase
      end
      if (commit_done) begin
        commit_ok_r <= commit_ok;
      end
    end
  end

  assign inject_used = |(inject_done_all & inject_arm);

  // Queue registers
  assign queue_write = write_fire && write_ok && wq_hit;

  nh_regs_queue u_queue (
      .i_clk,
      .i_rst_n,
      .i_write(queue_write),
      .i_write_queue(wq),
      .i_write_offset(wq_offset),
      .i_write_data(wdata),
      .o_write_hit(wq_write_hit),
      .i_read_queue(rq),
      .i_read_offset(rq_offset),
      .o_read_hit(queue_read_hit),
      .o_read_value(queue_read_value),
      .o_queue_cfg,
      .o_queue_abort,
      .o_queue_reset,
      .o_ways_write,
      .i_queue_status,
      .i_cpl_event,
      .o_irq
  );

  assign o_wdog_ctrl = wdog_ctrl_r;
  assign o_wdog_read[0] = wdog_rd0_r;
  assign o_wdog_read[1] = wdog_rd1_r;
  assign o_wdog_out = wdog_out_r;

  // Error injection
  always_comb begin
    inject_arm = '0;
    if (inject_arm_r && (inject_ram_r < 4'(NUM_RAMS))) begin
      inject_arm[inject_ram_r] = 1'b1;
    end
  end

  assign o_ecc_inject.arm = inject_arm;
  assign o_ecc_inject.double = inject_double_r;
  assign o_ecc_inject.bit_pos = inject_bit_r;

  // Table descriptors
  nh_regs_tdesc u_tdesc (
      .i_clk,
      .i_rst_n,
      .i_commit_valid(commit_start),
      .i_commit_disable(wdata[31]),
      .i_commit_table(wdata[TABLE_W-1:0]),
      .i_commit_desc(staged_r),
      .o_commit_done(commit_done),
      .o_commit_ok(commit_ok),
      .o_commit_pulse(o_commit_valid),
      .o_commit_pulse_table(o_commit_table),
      .i_req_valid(i_tdesc_req_valid),
      .o_req_ready(o_tdesc_req_ready),
      .i_req_table(i_tdesc_req_table),
      .o_rsp_valid(o_tdesc_rsp_valid),
      .o_rsp(o_tdesc_rsp),
      .o_valid_bits(table_valid),
      .i_bad_valid(i_table_bad_valid),
      .i_bad_table(i_table_bad_table),
      .o_bad_bits(table_bad),
      .o_ecc_count(desc_ecc_count),
      .i_inject_arm(inject_arm[RAM_DESC]),
      .i_inject_double(inject_double_r),
      .i_inject_bit(inject_bit_r),
      .o_inject_done(desc_inject_done)
  );

  // Error log and counters
  // The descriptor and log RAMs are ours, so their inputs from the top are unused
  always_comb begin
    ecc_count_all = i_ecc_count;
    inject_done_all = i_ecc_inject_done;
    ecc_count_all[RAM_DESC] = desc_ecc_count;
    ecc_count_all[RAM_ERRLOG] = elog_ecc_count;
    inject_done_all[RAM_DESC] = desc_inject_done;
    inject_done_all[RAM_ERRLOG] = elog_inject_done;
  end

  assign elog_pop = write_fire && write_ok && !wq_hit && (waddr == REG_ELOG_POP);
  assign elog_clear_overflow = write_fire && write_ok && !wq_hit && (waddr == REG_ELOG_OVERFLOW);

  always_comb begin
    clear_err_count  = '0;
    clear_ecc_single = '0;
    clear_ecc_double = '0;
    if (write_fire && write_ok && !wq_hit) begin
      if (waddr[15:7] == REG_ERR_COUNT[15:7]) begin
        clear_err_count[waddr[6:2]] = 1'b1;
      end
      if (waddr[15:7] == REG_ECC_COUNT[15:7] && waddr[6:3] < 4'(NUM_RAMS)) begin
        if (waddr[2]) begin
          clear_ecc_double[waddr[6:3]] = 1'b1;
        end else begin
          clear_ecc_single[waddr[6:3]] = 1'b1;
        end
      end
    end
  end

  nh_regs_elog u_elog (
      .i_clk,
      .i_rst_n,
      .i_err_valid,
      .o_err_ready,
      .i_err_event,
      .i_ecc_count(ecc_count_all),
      .i_pop(elog_pop),
      .i_clear_overflow(elog_clear_overflow),
      .i_clear_err_count(clear_err_count),
      .i_clear_ecc_single(clear_ecc_single),
      .i_clear_ecc_double(clear_ecc_double),
      .o_count(elog_count),
      .o_overflow(elog_overflow),
      .o_head_valid(elog_head_valid),
      .o_head_pending(elog_head_pending),
      .o_head(elog_head),
      .o_head_ecc(elog_head_ecc),
      .o_err_count(err_count),
      .o_ecc_single(ecc_single),
      .o_ecc_double(ecc_double),
      .o_ecc_count(elog_ecc_count),
      .i_inject_arm(inject_arm[RAM_ERRLOG]),
      .i_inject_double(inject_double_r),
      .i_inject_bit(inject_bit_r),
      .o_inject_done(elog_inject_done)
  );

  // Cache hit and miss counters
  always_comb begin
    clear_cache_hit  = '0;
    clear_cache_miss = '0;
    if (write_fire && write_ok && !wq_hit && waddr[15:6] == REG_CACHE_COUNT[15:6]) begin
      if (waddr[2]) begin
        clear_cache_miss[waddr[5:3]] = 1'b1;
      end else begin
        clear_cache_hit[waddr[5:3]] = 1'b1;
      end
    end
  end

  nh_regs_cache u_cache_count (
      .i_clk,
      .i_rst_n,
      .i_lookup_count,
      .i_clear_hit (clear_cache_hit),
      .i_clear_miss(clear_cache_miss),
      .o_hit       (cache_hit),
      .o_miss      (cache_miss)
  );

  // Read decode
  assign raddr = {i_s_axil_araddr[15:2], 2'b00};
  assign rq_hit = (raddr[15:9] == REG_QUEUE[15:9]);
  assign rq = raddr[8:6];
  assign rq_offset = raddr[5:0];
  assign read_head = !rq_hit && (raddr >= REG_ELOG_HEAD0) && (raddr <= REG_ELOG_HEAD3);
  assign o_s_axil_arready = i_rst_n && !rvalid_r && !(read_head && elog_head_pending);
  assign read_fire = i_s_axil_arvalid && o_s_axil_arready;

  // ECC counter select. An index past the last RAM reads zero.
  always_comb begin
    ecc_read = '0;
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      if (int'(raddr[6:3]) == ram) begin
        ecc_read = raddr[2] ? ecc_double[ram] : ecc_single[ram];
      end
    end
  end

  // Prefetch counters
  always_comb begin
    clear_pf = '0;
    if (write_fire && write_ok && !wq_hit && waddr[15:5] == REG_PF_COUNT[15:5]
        && waddr[4:2] < 3'(PF_COUNTERS)) begin
      clear_pf[waddr[4:2]] = 1'b1;
    end
  end

  nh_regs_pf u_pf_count (
      .i_clk,
      .i_rst_n,
      .i_pf_count,
      .i_clear     (clear_pf),
      .i_read_index(raddr[4:2]),
      .o_read_count(pf_read)
  );

  always_comb begin
    read_hit   = 1'b1;
    read_value = '0;
    if (rq_hit) begin
      read_hit   = queue_read_hit;
      read_value = queue_read_value;
    end else begin
      unique case (raddr) inside
        REG_ID: read_value = ID_VALUE;
        REG_VERSION: read_value = VERSION_VALUE;
        REG_STATUS: read_value = {30'b0, i_pf_busy, i_cache_ready};
        REG_WDOG_CTRL: read_value = 32'(wdog_ctrl_r);
        REG_WDOG_RD0: read_value = 32'(wdog_rd0_r);
        REG_WDOG_RD1: read_value = 32'(wdog_rd1_r);
        REG_WDOG_OUT: read_value = 32'(wdog_out_r);
        REG_ECC_INJECT:
        read_value = {inject_arm_r, 4'b0, inject_bit_r, 7'b0, inject_double_r, 4'b0, inject_ram_r};
        REG_IRQ_SUMMARY: read_value = 32'(o_irq);
        REG_TD_BASE_LO: read_value = staged_r.base[31:0];
        REG_TD_BASE_HI: read_value = 32'(staged_r.base[47:32]);
        REG_TD_LAST_ROW: read_value = staged_r.last_row;
        REG_TD_CFG: read_value = {1'b0, staged_r.fmt, 2'b0, staged_r.dim, staged_r.stride};
        REG_TD_COMMIT: read_value = {23'b0, commit_ok_r, 2'b0, commit_table_r};
        REG_TD_VALID_LO: read_value = table_valid[31:0];
        REG_TD_VALID_HI: read_value = table_valid[63:32];
        REG_TD_BAD_LO: read_value = table_bad[31:0];
        REG_TD_BAD_HI: read_value = table_bad[63:32];
        REG_ELOG_COUNT: read_value = 32'(elog_count);
        REG_ELOG_OVERFLOW: read_value = elog_overflow;
        REG_ELOG_POP: read_value = '0;
        REG_ELOG_HEAD0:
        read_value = elog_head_valid ?
            {elog_head.job_tag, 5'b0, elog_head.queue, 3'b0, elog_head.reason} : '0;
        REG_ELOG_HEAD1:
        read_value = elog_head_valid ?
            {1'b1, elog_head_ecc, 7'b0, elog_head.row_bag, elog_head.table_id, elog_head.bag} : '0;
        REG_ELOG_HEAD2: read_value = elog_head_valid ? elog_head.index[31:0] : '0;
        REG_ELOG_HEAD3: read_value = elog_head_valid ? elog_head.index[63:32] : '0;
        [REG_ERR_COUNT : REG_ERR_COUNT + 16'h007C]: read_value = err_count[raddr[6:2]];
        [REG_ECC_COUNT : REG_ECC_COUNT + 16'(8 * NUM_RAMS - 4)]: read_value = ecc_read;
        [REG_CACHE_COUNT : REG_CACHE_COUNT + 16'(8 * NUM_QUEUES - 4)]:
        read_value = raddr[2] ? cache_miss[raddr[5:3]] : cache_hit[raddr[5:3]];
        [REG_PF_COUNT : REG_PF_COUNT + 16'(4 * PF_COUNTERS - 4)]: read_value = pf_read;
        default: read_hit = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= AXI_RESP_OKAY;
    end else begin
      if (read_fire) begin
        rvalid_r <= 1'b1;
        rdata_r  <= read_value;
        rresp_r  <= read_hit ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (o_s_axil_rvalid && i_s_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  assign o_s_axil_rvalid = rvalid_r;
  assign o_s_axil_rdata  = rdata_r;
  assign o_s_axil_rresp  = rresp_r;

  // Protection bits carry no meaning here
  logic unused_ok;
  assign unused_ok = ^{i_s_axil_awprot, i_s_axil_arprot, i_s_axil_araddr[1:0], aw_addr_r[1:0]};

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ))
  else $error("write response dropped or changed");
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ))
  else $error("read data dropped or changed");
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_axil_awready && !o_s_axil_wready
                   && !o_s_axil_arready)
  else $error("register slave ready in reset");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_done |-> commit_wait_r)
  else $error("commit finished without a waiting write");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ways_write != '0 |-> o_s_axil_bvalid)
  else $error("CACHE_WAYS pulse without its write response");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_wait_r |-> !o_s_axil_bvalid)
  else $error("commit response sent before its pulse");
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_wait_r && commit_done |-> $past(
      o_commit_valid, 2
  ))
  else $error("commit finished without its pulse");
`endif

endmodule
