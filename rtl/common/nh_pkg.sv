// Nuthatch-SLS shared widths, encodings and inter-unit records
package nh_pkg;

  // Engine sizes
  localparam int ADDR_W = 48;
  localparam int NUM_QUEUES = 8;
  localparam int QUEUE_W = 3;
  localparam int NUM_TABLES = 64;
  localparam int TABLE_W = 6;
  localparam int NUM_JOB_SLOTS = 4;
  localparam int JOB_SLOT_W = 2;
  localparam int WINDOW_SLOTS = 8;
  localparam int WINDOW_W = 3;
  localparam int ROB_SLOTS = 512;
  localparam int ROB_SLOT_W = 9;
  localparam int ROB_BANKS = 4;
  localparam int NUM_MSHRS = 256;
  localparam int MSHR_W = 8;
  localparam int MAX_WAITERS = 16;
  localparam int NUM_READ_PORTS = 2;
  localparam int CACHE_BANKS = 2;

  // Sectors and cache geometry
  localparam int SECTOR_W = 512;
  localparam int SECTOR_OFFSET_W = 6;
  localparam int SECTOR_ADDR_W = ADDR_W - SECTOR_OFFSET_W;
  localparam int CACHE_SETS = 512;
  localparam int SET_W = 9;
  localparam int CACHE_WAYS = 8;
  localparam int WAY_W = 3;
  localparam int TAG_W = SECTOR_ADDR_W - SET_W;
  localparam int LRU_W = 28;

  // Lanes and rows
  localparam int LANES = 32;
  localparam int FP_W = 32;
  localparam int CHUNKS = 16;
  localparam int CHUNK_W = 4;
  localparam int DIM_W = 10;
  localparam int DIM_MIN = 4;
  localparam int DIM_MAX = 512;
  localparam int ROW_SECTORS_W = 6;
  localparam int STRIDE_W = 16;
  localparam int OUT_STRIDE_W = 32;
  localparam int ROW_NUM_W = 32;

  // Jobs and bags
  localparam int BAG_W = 16;
  localparam int BAG_LEN_W = 16;
  localparam int JOB_TAG_W = 16;
  localparam int INDEX_W = 64;
  localparam int WEIGHT_W = 32;
  localparam int COUNT_W = 32;
  localparam int RING_PTR_W = 16;
  localparam int RING_SIZE_W = 5;
  localparam int WRR_WEIGHT_W = 8;

  // Port widths
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int CTRL_DATA_W = 256;
  localparam int CTRL_STRB_W = CTRL_DATA_W / 8;
  localparam int CTRL_GEN_W = 8;
  localparam int CTRL_TXN_W = 4;
  localparam int CTRL_ID_W = CTRL_GEN_W + CTRL_TXN_W;
  localparam int CTRL_TAG_W = 5;
  localparam int READ_DATA_W = 512;
  localparam int READ_GEN_W = 8;
  localparam int READ_ID_W = READ_GEN_W + MSHR_W;
  localparam int OUT_DATA_W = 512;
  localparam int OUT_STRB_W = OUT_DATA_W / 8;
  localparam int OUT_GEN_W = 8;
  localparam int OUT_TXN_W = 5;
  localparam int OUT_ID_W = OUT_GEN_W + OUT_TXN_W;
  localparam int OUT_BEAT_W = 6;
  localparam int TUSER_W = 3 + JOB_TAG_W + BAG_W + 1;

  // Watchdogs
  localparam int WDOG_W = 20;

  // Training path
  localparam int GRAD_STRIDE_W = 16;
  localparam int UPD_BUF_BEATS = 64;

  // Prefetch hints
  localparam int PF_COUNT_W = 16;
  localparam int PF_RESERVE = 64;
  localparam int PF_HINT_ENDS = 3;
  localparam int PF_END_W = $clog2(PF_HINT_ENDS + 1);
  localparam int WDOG_DEFAULT = 4096;
  localparam int WDOG_MIN = 64;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef enum logic [2:0] {
    FMT_FP32 = 3'd0,
    FMT_FP16 = 3'd1,
    FMT_BF16 = 3'd2,
    FMT_INT8 = 3'd3,
    FMT_INT4 = 3'd4,
    FMT_FP8_E4M3 = 3'd5,
    FMT_FP8_E5M2 = 3'd6
  } row_fmt_e;

  // Size of one delta code; CODE_INVALID never reaches a job slot
  typedef enum logic [1:0] {
    CODE_8 = 2'd0,
    CODE_16 = 2'd1,
    CODE_32 = 2'd2,
    CODE_INVALID = 2'd3
  } code_w_e;

  typedef enum logic [1:0] {
    POOL_SUM  = 2'd0,
    POOL_WSUM = 2'd1,
    POOL_MEAN = 2'd2,
    POOL_MAX  = 2'd3
  } pool_e;

  typedef enum logic [1:0] {
    OUT_FP32 = 2'd0,
    OUT_BF16 = 2'd1,
    OUT_FP16 = 2'd2
  } out_fmt_e;

  typedef enum logic {
    DEST_MEM    = 1'b0,
    DEST_STREAM = 1'b1
  } dest_e;

  typedef enum logic {
    OOR_POISON = 1'b0,
    OOR_SKIP   = 1'b1
  } oor_e;

  typedef enum logic [3:0] {
    OP_JOB = 4'd1,
    OP_INV_RANGE = 4'd2,
    OP_INV_ALL = 4'd3,
    OP_PREFETCH = 4'd4,
    OP_UPDATE = 4'd5
  } opcode_e;

  typedef enum logic [1:0] {
    STATUS_OK = 2'd0,
    STATUS_ERROR = 2'd1,
    STATUS_REJECTED = 2'd2,
    STATUS_ABORTED = 2'd3
  } job_status_e;

  // Outcome of one read, kept per ROB slot and per control response
  typedef enum logic [1:0] {
    RD_OK = 2'd0,
    RD_SLVERR = 2'd1,
    RD_DECERR = 2'd2,
    RD_TIMEOUT = 2'd3
  } rd_err_e;

  // Error reasons, as counted and logged
  typedef enum logic [4:0] {
    ERR_NONE           = 5'd0,
    ERR_RING_READ      = 5'd1,
    ERR_RING_TIMEOUT   = 5'd2,
    ERR_BAD_FIELD      = 5'd3,
    ERR_TABLE_INVALID  = 5'd4,
    ERR_TABLE_ECC      = 5'd5,
    ERR_CSR_READ       = 5'd6,
    ERR_CSR_TIMEOUT    = 5'd7,
    ERR_CSR_ECC        = 5'd8,
    ERR_OFFSET_ORDER   = 5'd9,
    ERR_OFFSET_RANGE   = 5'd10,
    ERR_BAG_TOO_LONG   = 5'd11,
    ERR_NO_WEIGHTS     = 5'd12,
    ERR_INDEX_OOR      = 5'd13,
    ERR_INDEX_SKIPPED  = 5'd14,
    ERR_ROW_SLVERR     = 5'd15,
    ERR_ROW_DECERR     = 5'd16,
    ERR_ROW_TIMEOUT    = 5'd17,
    ERR_ROB_ECC        = 5'd18,
    ERR_ACC_ECC        = 5'd19,
    ERR_CACHE_TAG_ECC  = 5'd20,
    ERR_CACHE_DATA_ECC = 5'd21,
    ERR_LRU_ECC        = 5'd22,
    ERR_OUT_WRITE      = 5'd23,
    ERR_OUT_TIMEOUT    = 5'd24,
    ERR_CPL_WRITE      = 5'd25,
    ERR_ABORTED        = 5'd26,
    ERR_LATE_RESPONSE  = 5'd27,
    ERR_META_ECC       = 5'd28,
    ERR_ERRLOG_ECC     = 5'd29,
    ERR_ROWS_BAD       = 5'd30,
    ERR_TABLE_BAD      = 5'd31
  } err_reason_e;

  localparam int NUM_REASONS = 32;

  // RAMs with SECDED, for counters and error injection
  typedef enum logic [3:0] {
    RAM_DESC   = 4'd0,
    RAM_ERRLOG = 4'd1,
    RAM_CSRBUF = 4'd2,
    RAM_TAG    = 4'd3,
    RAM_LRU    = 4'd4,
    RAM_DATA   = 4'd5,
    RAM_ROB    = 4'd6,
    RAM_ACC    = 4'd7,
    RAM_META   = 4'd8,
    RAM_UPD    = 4'd9
  } ram_id_e;

  localparam int NUM_RAMS = 10;

  // Error event sources into nh_regs
  typedef enum logic [3:0] {
    SRC_QMGR  = 4'd0,
    SRC_CSR   = 4'd1,
    SRC_AGEN  = 4'd2,
    SRC_CACHE = 4'd3,
    SRC_MSHR  = 4'd4,
    SRC_DEQ   = 4'd5,
    SRC_RED   = 4'd6,
    SRC_OUT   = 4'd7,
    SRC_PF    = 4'd8,
    SRC_UPD   = 4'd9
  } err_src_e;

  localparam int NUM_ERR_SRCS = 10;

  // Table descriptor as held in the descriptor RAM
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [ROW_NUM_W-1:0] last_row;
    logic [STRIDE_W-1:0] stride;
    logic [DIM_W-1:0] dim;
    row_fmt_e fmt;
  } table_desc_t;

  // Job settings, one per job slot, snapshot taken at dispatch
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [JOB_TAG_W-1:0] tag;
    logic [TABLE_W-1:0] table_id;
    table_desc_t tdesc;
    pool_e pool;
    out_fmt_e out_fmt;
    dest_e dest;
    oor_e oor;
    logic idx64;
    logic delta;
    code_w_e code_w;
    logic [BAG_W-1:0] num_bags;
    logic [ADDR_W-1:0] offsets_addr;
    logic [ADDR_W-1:0] indices_addr;
    logic [ADDR_W-1:0] weights_addr;
    logic [ADDR_W-1:0] bases_addr;
    logic [ADDR_W-1:0] out_base;
    logic [OUT_STRIDE_W-1:0] out_stride;
    logic [CACHE_WAYS-1:0] cache_ways;
    logic update;
    logic [ADDR_W-1:0] grad_addr;
    logic [GRAD_STRIDE_W-1:0] grad_stride;
    logic [ROW_NUM_W-1:0] grad_rows;
    logic [FP_W-1:0] lr;
    logic [FP_W-1:0] eps;
  } job_ctx_t;

  // Dispatch to nh_csr; a job rejected at dispatch still flows as one end-of-job token
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] slot;
    logic reject;
    err_reason_e reason;
  } dispatch_t;

  // How nh_csr ended a job
  typedef struct packed {
    job_status_e status;
    err_reason_e reason;
    logic [INDEX_W-1:0] position;
    logic [BAG_W:0] bags;
  } job_end_t;

  // Bag counts from nh_fin
  typedef struct packed {
    logic [BAG_W:0] bags;
    logic [BAG_W:0] poisoned;
    err_reason_e first_reason;
    logic [BAG_W-1:0] first_bag;
    logic [INDEX_W-1:0] first_index;
    logic first_row_bag;
  } fin_job_t;

  // Job done from nh_out
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] slot;
    err_reason_e write_reason;
    logic [BAG_W-1:0] write_bag;
  } job_done_t;

  // Row token from nh_csr to nh_agen. In an UPDATE, bag is the entry number
  // and row_bag marks the row bag W(u), whose one token reads the trained
  // table; the gradient bag G(u) reads the gradient matrix.
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [WINDOW_W-1:0] win_slot;
    logic [BAG_W-1:0] bag;
    logic [INDEX_W-1:0] index;
    logic [WEIGHT_W-1:0] weight;
    logic first;
    logic last;
    logic no_row;
    logic poison;
    err_reason_e reason;
    logic eoj;
    logic row_bag;
  } token_t;

  // Sector request from nh_agen to one cache bank, with the job's queue and
  // the ways it may allocate
  typedef struct packed {
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic [QUEUE_W-1:0] queue;
    logic [CACHE_WAYS-1:0] ways;
  } sector_req_t;

  // Demand lookup outcome of one cache bank in one cycle, for the counters
  typedef struct packed {
    logic hit;
    logic miss;
    logic [QUEUE_W-1:0] queue;
  } lookup_count_t;

  // Row metadata from nh_agen to nh_deq, in token order
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [WINDOW_W-1:0] win_slot;
    logic [BAG_W-1:0] bag;
    logic [INDEX_W-1:0] index;
    logic [WEIGHT_W-1:0] weight;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic [ROW_SECTORS_W-1:0] sectors;
    logic [SECTOR_OFFSET_W-1:0] start;
    logic first;
    logic last;
    logic no_row;
    logic poison;
    err_reason_e reason;
    logic eoj;
    logic row_bag;
  } row_meta_t;

  // One sector into one ROB slot (cache hit or fill)
  typedef struct packed {
    logic [ROB_SLOT_W-1:0] slot;
    logic [SECTOR_W-1:0] data;
    rd_err_e err;
  } rob_write_t;

  // One reducer beat of up to 32 FP32 lanes. The last beat of a row bag's row
  // carries the row's momentum word in weight.
  typedef struct packed {
    logic [LANES-1:0][FP_W-1:0] data;
    logic [LANES-1:0] lane_valid;
    logic [CHUNK_W-1:0] chunk;
    logic last_chunk;
    logic [WEIGHT_W-1:0] weight;
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [WINDOW_W-1:0] win_slot;
    logic [BAG_W-1:0] bag;
    logic [INDEX_W-1:0] index;
    logic first_row;
    logic last_row;
    logic no_row;
    logic poison;
    err_reason_e reason;
    logic eoj;
    logic row_bag;
  } lane_beat_t;

  // One pooled chunk of a finished bag, in bag order. Into nh_upd a row bag
  // carries its momentum and, unless poisoned, its row number in index. Out of
  // nh_upd a training row carries m' in momentum, its row number in index
  // unless poisoned, and row_bag set when its first error was of W(u).
  typedef struct packed {
    logic [LANES-1:0][FP_W-1:0] data;
    logic [LANES-1:0] lane_valid;
    logic [CHUNK_W-1:0] chunk;
    logic last_chunk;
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [BAG_W-1:0] bag;
    logic [BAG_LEN_W-1:0] count;
    logic has_data;
    logic poison;
    err_reason_e reason;
    logic [INDEX_W-1:0] index;
    logic eoj;
    logic row_bag;
    logic [FP_W-1:0] momentum;
  } final_beat_t;

  // One output beat in the output format. A training row has its row number
  // in row, and poison means the row is not written.
  typedef struct packed {
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_STRB_W-1:0] keep;
    logic last;
    logic [OUT_BEAT_W-1:0] beat;
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [BAG_W-1:0] bag;
    logic poison;
    logic eoj;
    logic [ROW_NUM_W-1:0] row;
  } out_beat_t;

  // Error event into nh_regs
  typedef struct packed {
    err_reason_e reason;
    logic [QUEUE_W-1:0] queue;
    logic [JOB_TAG_W-1:0] job_tag;
    logic [BAG_W-1:0] bag;
    logic [TABLE_W-1:0] table_id;
    logic [INDEX_W-1:0] index;
    logic row_bag;
  } err_event_t;

  // Per-RAM SECDED outcome counts in one cycle
  typedef struct packed {
    logic [1:0] single;
    logic [1:0] double;
  } ecc_count_t;

  // Error injection, armed per RAM, consumed by the next write
  typedef struct packed {
    logic [NUM_RAMS-1:0] arm;
    logic double;
    logic [10:0] bit_pos;
  } ecc_inject_t;

  // Table descriptor lookup at dispatch. end_at_limit marks a table whose last
  // row ends exactly at 2^48, so an UPDATE finds no room for its momentum word.
  typedef struct packed {
    table_desc_t desc;
    logic ok;
    err_reason_e reason;
    logic end_at_limit;
  } tdesc_rsp_t;

  // Queue settings from nh_regs
  typedef struct packed {
    logic [ADDR_W-1:0] ring_base;
    logic [RING_SIZE_W-1:0] ring_size_log2;
    logic [RING_PTR_W-1:0] ring_tail;
    logic [ADDR_W-1:0] cpl_base;
    logic [RING_SIZE_W-1:0] cpl_size_log2;
    logic [RING_PTR_W-1:0] cpl_head;
    logic [WRR_WEIGHT_W-1:0] weight;
    logic enable;
    logic pause;
    logic [CACHE_WAYS-1:0] cache_ways;
  } queue_cfg_t;

  // Queue state to nh_regs
  typedef struct packed {
    logic [RING_PTR_W-1:0] ring_head;
    logic [RING_PTR_W-1:0] cpl_tail;
    logic [2:0] jobs_in_flight;
    logic paused;
    logic resetting;
    logic busy;
  } queue_status_t;

  // Control-master read request of nh_csr
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [CTRL_TAG_W-1:0] tag;
  } ctrl_rd_req_t;

  // Control-master read beat back to nh_csr
  typedef struct packed {
    logic [CTRL_DATA_W-1:0] data;
    logic [CTRL_TAG_W-1:0] tag;
    logic last;
    rd_err_e err;
  } ctrl_rd_rsp_t;

  // PREFETCH command handed from nh_qmgr to nh_pf, with the snapshots taken at
  // dispatch. dropped marks a command whose snapshot a CACHE_WAYS write, a
  // descriptor commit, an abort or a reset of its queue overtook before
  // hand-off: nh_pf counts all its rows as dropped and never runs it.
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [JOB_TAG_W-1:0] tag;
    logic [TABLE_W-1:0] table_id;
    table_desc_t tdesc;
    logic idx64;
    logic [ADDR_W-1:0] list_addr;
    logic [PF_COUNT_W-1:0] count;
    logic [CACHE_WAYS-1:0] cache_ways;
    logic dropped;
  } pf_cmd_t;

  // The running command, held steady by nh_pf from its start until it has
  // finished, for nh_agen's range check and sector split and for the records
  // of nh_agen and nh_mshr
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [JOB_TAG_W-1:0] tag;
    logic [TABLE_W-1:0] table_id;
    table_desc_t tdesc;
    logic [CACHE_WAYS-1:0] cache_ways;
  } pf_ctx_t;

  // One hint row from nh_pf to nh_agen: the list element, sign-extended to 64
  // bits for an int32 list, and its list position
  typedef struct packed {
    logic [INDEX_W-1:0] row;
    logic [PF_COUNT_W-1:0] pos;
  } hint_row_t;

  // One hint sector from nh_agen to one cache bank
  typedef struct packed {
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [QUEUE_W-1:0] queue;
    logic [CACHE_WAYS-1:0] ways;
  } hint_req_t;

  // How one bank decided a hint lookup, one-hot when valid
  typedef struct packed {
    logic present;
    logic fetched;
    logic dropped;
  } hint_outcome_t;

  // Row and sector accounting of nh_agen for the running command, per cycle
  typedef struct packed {
    logic looked_up;
    logic skipped;
    logic [1:0] sectors_sent;
    logic [ROW_SECTORS_W-1:0] sectors_flushed;
  } hint_acct_t;

  // Counter increments from nh_pf to nh_regs, per cycle
  typedef struct packed {
    logic rows;
    logic skipped;
    logic [PF_COUNT_W:0] rows_dropped;
    logic [1:0] present;
    logic [1:0] fetched;
    logic [ROW_SECTORS_W:0] dropped;
  } pf_count_t;

  // Cache invalidate command
  typedef struct packed {
    logic all;
    logic [SECTOR_ADDR_W-1:0] start;
    logic [SECTOR_ADDR_W-1:0] limit;
  } inv_req_t;

  // Bytes of one row in the table's format
  function automatic logic [11:0] row_bytes(input row_fmt_e fmt, input logic [DIM_W-1:0] dim);
    logic [11:0] dim12;
    dim12 = {2'b00, dim};
    unique case (fmt)
      FMT_FP32: row_bytes = dim12 << 2;
      FMT_FP16, FMT_BF16: row_bytes = dim12 << 1;
      FMT_INT8: row_bytes = ((dim12 + 12'd3) & ~12'd3) + 12'd8;
      FMT_INT4: row_bytes = (((dim12 >> 1) + 12'd3) & ~12'd3) + 12'd8;
      FMT_FP8_E4M3, FMT_FP8_E5M2: row_bytes = dim12;
      default: row_bytes = '0;
    endcase
  endfunction

  // Bytes of one output element
  function automatic logic [2:0] out_elem_bytes(input out_fmt_e fmt);
    out_elem_bytes = (fmt == OUT_FP32) ? 3'd4 : 3'd2;
  endfunction

  // Bytes of one index or delta code, as a power of two
  function automatic logic [1:0] index_size_log(input logic idx64, input logic delta,
                                                input code_w_e code_w);
    if (delta) begin
      unique case (code_w)
        CODE_8:  return 2'd0;
        CODE_16: return 2'd1;
        default: return 2'd2;
      endcase
    end
    return idx64 ? 2'd3 : 2'd2;
  endfunction

endpackage
