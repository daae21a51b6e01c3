// Queue manager records: the fetched job descriptor and the completion record
package nh_qmgr_pkg;

  import nh_pkg::*;

  // Transaction slots on the control master
  localparam int RD_SLOTS = 16;
  localparam int WR_SLOTS = NUM_JOB_SLOTS + 1;
  localparam int WR_SLOT_CMD = NUM_JOB_SLOTS;
  localparam int WR_SLOT_W = $clog2(WR_SLOTS);

  // Descriptors fetched or reserved per queue, at most one held plus the four slots
  localparam int PROMISE_W = 3;
  localparam int JOBS_W = 3;

  // Sizes of the control-master bursts
  localparam logic [2:0] CTRL_SIZE = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int RING_ENTRY_SHIFT = 6;
  localparam int CPL_ENTRY_SHIFT = 5;

  // Control-master read address as it waits for arready
  typedef struct packed {
    logic [CTRL_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
  } ar_beat_t;

  // Used fields of a 64-byte ring entry
  typedef struct packed {
    logic [3:0] opcode;
    logic [TABLE_W-1:0] table_id;
    pool_e pool;
    logic [1:0] out_fmt;
    dest_e dest;
    logic idx64;
    oor_e oor;
    logic has_weights;
    logic delta;
    logic [1:0] code_w;
    logic [JOB_TAG_W-1:0] tag;
    logic [BAG_W-1:0] num_bags;
    logic [ADDR_W-1:0] offsets_addr;
    logic [ADDR_W-1:0] indices_addr;
    logic [ADDR_W-1:0] weights_addr;
    logic [ADDR_W-1:0] out_base;
    logic [OUT_STRIDE_W-1:0] out_stride;
    logic [ROW_NUM_W-1:0] grad_rows;
    logic [ADDR_W-1:0] bases_addr;
    logic [FP_W-1:0] lr;
    logic [FP_W-1:0] eps;
  } job_desc_t;

  typedef enum logic [1:0] {
    HOLD_EMPTY,
    HOLD_FETCHING,
    HOLD_FULL
  } hold_state_e;

  typedef enum logic [2:0] {
    DISP_IDLE,
    DISP_LOOKUP,
    DISP_WAIT,
    DISP_CHECK,
    DISP_SEND
  } disp_state_e;

  typedef enum logic [3:0] {
    UPD_IDLE,
    UPD_START_PREP,
    UPD_START_SEND,
    UPD_START_WAIT,
    UPD_DISPATCH,
    UPD_RUN,
    UPD_END_PREP,
    UPD_END_SEND,
    UPD_END_WAIT,
    UPD_MARK,
    UPD_DONE
  } upd_state_e;

  // An UPDATE that passed its checks, handed from dispatch to its walks
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] slot;
    logic [ADDR_W-1:0] grad_begin;
    logic [ADDR_W:0] grad_end;
  } upd_start_t;

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_PREP,
    INV_SEND,
    INV_WAIT,
    INV_RECORD,
    INV_WRITTEN
  } inv_state_e;

  // One completion record, word 0 first
  typedef struct packed {
    logic [31:0] word7_reserved;
    logic [14:0] word6_reserved;
    logic row_bag;
    logic [BAG_W-1:0] bag;
    logic [INDEX_W-1:0] index;
    logic [COUNT_W-1:0] skipped;
    logic [15:0] poisoned;
    logic [15:0] bags_out;
    logic [15:0] word1_reserved;
    logic [JOB_TAG_W-1:0] tag;
    logic [12:0] word0_top_reserved;
    logic [QUEUE_W-1:0] queue_index;
    logic [2:0] word0_queue_pad;
    err_reason_e reason;
    logic [3:0] opcode;
    logic [1:0] word0_opcode_pad;
    job_status_e status;
  } cpl_record_t;

  // Ring entry fields from the two 32-byte beats. Bits outside the fields are
  // ignored by definition, and the job context leaves out what only dispatch reads.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_desc_t desc_from_beat0(input job_desc_t desc,
                                                input logic [CTRL_DATA_W-1:0] data);
    job_desc_t result;
    result = desc;
    result.opcode = data[3:0];
    result.table_id = data[13:8];
    result.pool = pool_e'(data[17:16]);
    result.out_fmt = data[19:18];
    result.dest = dest_e'(data[20]);
    result.idx64 = data[21];
    result.oor = oor_e'(data[22]);
    result.has_weights = data[23];
    result.delta = data[24];
    result.code_w = data[26:25];
    result.tag = data[47:32];
    result.num_bags = data[63:48];
    result.offsets_addr = data[64+:ADDR_W];
    result.indices_addr = data[128+:ADDR_W];
    result.weights_addr = data[192+:ADDR_W];
    return result;
  endfunction

  function automatic job_desc_t desc_from_beat1(input job_desc_t desc,
                                                input logic [CTRL_DATA_W-1:0] data);
    job_desc_t result;
    result = desc;
    result.out_base = data[0+:ADDR_W];
    result.out_stride = data[64+:OUT_STRIDE_W];
    result.grad_rows = data[96+:ROW_NUM_W];
    result.bases_addr = data[128+:ADDR_W];
    result.lr = data[192+:FP_W];
    result.eps = data[224+:FP_W];
    return result;
  endfunction

  // Job slot settings at dispatch
  function automatic job_ctx_t job_ctx_from_desc(input logic [QUEUE_W-1:0] queue_index,
                                                 input logic [CACHE_WAYS-1:0] cache_ways,
                                                 input job_desc_t desc, input table_desc_t tdesc);
    job_ctx_t ctx;
    ctx.queue = queue_index;
    ctx.tag = desc.tag;
    ctx.table_id = desc.table_id;
    ctx.tdesc = tdesc;
    ctx.pool = desc.pool;
    ctx.out_fmt = out_fmt_e'(desc.out_fmt);
    ctx.dest = desc.dest;
    ctx.oor = desc.oor;
    ctx.idx64 = desc.idx64;
    ctx.delta = desc.delta;
    ctx.code_w = code_w_e'(desc.code_w);
    ctx.bases_addr = desc.bases_addr;

    // The delta fields mean nothing without DELTA, and a rejected CODE_W 3 becomes 8 bits
    if (!desc.delta || ctx.code_w == CODE_INVALID) begin
      ctx.code_w = CODE_8;
    end
    if (!desc.delta) begin
      ctx.bases_addr = '0;
    end

    ctx.num_bags = desc.num_bags;
    ctx.offsets_addr = desc.offsets_addr;
    ctx.indices_addr = desc.indices_addr;
    ctx.weights_addr = desc.weights_addr;
    ctx.out_base = desc.out_base;
    ctx.out_stride = desc.out_stride;
    ctx.cache_ways = cache_ways;

    // An UPDATE keeps GRAD and GRAD_STRIDE where a job keeps OUT_BASE and
    // OUT_STRIDE, and ROWS where a delta job keeps BASES
    ctx.update = desc.opcode == OP_UPDATE;
    ctx.grad_addr = '0;
    ctx.grad_stride = '0;
    ctx.grad_rows = '0;
    ctx.lr = '0;
    ctx.eps = '0;
    if (ctx.update) begin
      ctx.delta = 1'b0;
      ctx.code_w = CODE_8;
      ctx.bases_addr = desc.bases_addr;
      ctx.grad_addr = desc.out_base;
      ctx.grad_stride = desc.out_stride[GRAD_STRIDE_W-1:0];
      ctx.grad_rows = desc.grad_rows;
      ctx.lr = desc.lr;
      ctx.eps = desc.eps;
    end
    return ctx;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Walk of the byte range [range_begin, range_end) by the rule of the
  // invalidate-range command. The end is exclusive and at most 2^48, so the
  // sector limit rounds it up and wraps to zero only at the top of the space.
  function automatic inv_req_t inv_from_range(input logic [ADDR_W-1:0] range_begin,
                                              input logic [ADDR_W:0] range_end);
    inv_req_t req;
    logic [SECTOR_ADDR_W:0] limit;
    limit = range_end[ADDR_W:SECTOR_OFFSET_W]
        + (SECTOR_ADDR_W + 1)'(range_end[SECTOR_OFFSET_W-1:0] != '0);
    req.all = 1'b0;
    req.start = range_begin[ADDR_W-1:SECTOR_OFFSET_W];
    req.limit = limit[SECTOR_ADDR_W-1:0];
    if (range_end == {1'b0, range_begin}) begin
      req.limit = req.start;
    end else if (limit[SECTOR_ADDR_W] && req.start == '0) begin
      req.all = 1'b1;
    end
    return req;
  endfunction

  function automatic rd_err_e rd_err_from_resp(input logic [1:0] resp);
    unique case (resp)
      AXI_RESP_SLVERR: rd_err_from_resp = RD_SLVERR;
      AXI_RESP_DECERR: rd_err_from_resp = RD_DECERR;
      default: rd_err_from_resp = RD_OK;
    endcase
  endfunction

endpackage
