// Types shared by the parts of nh_csr
package nh_csr_pkg;
  import nh_pkg::*;

  // Control beats are 32 bytes
  localparam int BEAT_BYTES_W = 5;
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_BYTES_W;
  localparam int LANE_W = 3;
  localparam int LANES_32 = 8;
  localparam int LANES_64 = 4;

  // Index lanes go down to single bytes for 8-bit delta codes
  localparam int IDX_LANE_W = 5;
  localparam int BURST_MAX = 16;
  localparam int BURST_W = 5;
  localparam int BEATS_W = 15;
  localparam int PAGE_BEATS = 128;
  localparam int PAGE_BEAT_W = 7;

  // Positions: in the index array (32 bits) and in the offsets (0 to 65,535)
  localparam int POS_W = 32;
  localparam int OFF_POS_W = BAG_W + 1;
  localparam int OFF_COUNT_W = BAG_W + 1;

  // Control read tags
  localparam int NUM_TAGS = 1 << CTRL_TAG_W;
  localparam int OUTSTANDING_W = CTRL_TAG_W + 1;

  // Index and weight buffers, one ring of beats per window slot
  localparam int SLOT_BEATS = 16;
  localparam int SLOT_ENTRY_W = 4;
  localparam int SLOT_USED_W = SLOT_ENTRY_W + 1;
  localparam int BUF_DEPTH = WINDOW_SLOTS * SLOT_BEATS;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);

  // Short bags share one stream of index beats and one of weight beats, each
  // with a ring of its own, read ahead for the bags waiting to open. The
  // queue of waiting bags stays in flops, so it is kept below the synthesis
  // limit for a flop memory (16 bags of 246 bits).
  localparam int SHORT_LEN_MAX = 8;
  localparam int SHORT_BEATS = 8;
  localparam int SHORT_ENTRY_W = 3;
  localparam int SHORT_COUNT_W = SHORT_ENTRY_W + 1;
  localparam int LOOKAHEAD = 16;

  // Offset buffer, one ring per pass and one for an UPDATE's rows in the first
  localparam int OFF_BEATS = 32;
  localparam int OFF_ENTRY_W = 5;
  localparam int OFF_USED_W = OFF_ENTRY_W + 1;
  localparam int OFF_DEPTH = 3 * OFF_BEATS;

  // Buffer words carry one control beat with SECDED per 64 bits
  localparam int WORD_W = CTRL_DATA_W;
  localparam int GRANULE_W = 64;
  localparam int CODE_W = WORD_W + nh_secded_pkg::nh_secded_wide_check_w(WORD_W, GRANULE_W);

  // Largest gap between two offsets
  localparam logic [31:0] BAG_LEN_MAX = 32'd65535;

  // ECC words counted in one cycle, with the carry from the cycle before
  localparam int ECC_SUM_W = 3;

  typedef enum logic [2:0] {
    KIND_CHECK = 3'd0,
    KIND_OPEN = 3'd1,
    KIND_INDEX = 3'd2,
    KIND_WEIGHT = 3'd3,
    KIND_BASE = 3'd4,
    KIND_SHORT_INDEX = 3'd5,
    KIND_SHORT_WEIGHT = 3'd6,
    KIND_ROWS = 3'd7
  } read_kind_e;

  // One burst wanted by a reader
  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BURST_W-1:0] beats;
    read_kind_e kind;
    logic [JOB_SLOT_W-1:0] job;
    logic [WINDOW_W-1:0] win;
    logic [OFF_ENTRY_W-1:0] entry;
    logic [POS_W-1:0] pos;
  } read_req_t;

  // One outstanding burst and the entry its next beat lands in
  typedef struct packed {
    read_kind_e kind;
    logic [JOB_SLOT_W-1:0] job;
    logic [WINDOW_W-1:0] win;
    logic [OFF_ENTRY_W-1:0] entry;
    logic [POS_W-1:0] pos;
  } tag_entry_t;

  // One beat landing in a buffer
  typedef struct packed {
    read_kind_e kind;
    logic [JOB_SLOT_W-1:0] job;
    logic [WINDOW_W-1:0] win;
    logic [OFF_ENTRY_W-1:0] entry;
    logic last;
    rd_err_e err;
    logic [CODE_W-1:0] code;
  } land_t;

  // One beat of offsets, in order, with its valid lanes
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [LANE_W-1:0] lane_lo;
    logic [LANE_W-1:0] lane_hi;
    logic [OFF_POS_W-1:0] pos;
    logic last;
    logic corrected;
    logic uncorrectable;
  } off_beat_t;

  // A bag as opened, with where its indices and weights sit
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job;
    logic [BAG_W-1:0] bag;
    logic [BAG_LEN_W-1:0] len;
    logic [POS_W-1:0] pos;
    logic idx64;
    logic delta;
    code_w_e code_w;
    logic [ROW_NUM_W-1:0] base;
    logic wsum;
    logic [BEAT_ADDR_W-1:0] idx_addr;
    logic [BEATS_W-1:0] idx_beats;
    logic [IDX_LANE_W-1:0] idx_lane;
    logic [BEAT_ADDR_W-1:0] wgt_addr;
    logic [BEATS_W-1:0] wgt_beats;
    logic [LANE_W-1:0] wgt_lane;
    logic short_bag;
    logic [SHORT_ENTRY_W-1:0] idx_entry;
    logic [SHORT_ENTRY_W-1:0] wgt_entry;
    // An UPDATE's gradient bag G(u) carries its row number r in base, and
    // the window adds the row bag W(u) behind it
    logic update;
    logic row_bag;
  } bag_t;

  // Short-bag ring entries that a close hands back, all those before each mark
  typedef struct packed {
    logic valid;
    logic [SHORT_COUNT_W-1:0] idx;
    logic [SHORT_COUNT_W-1:0] wgt;
  } freed_t;

  // From the opener to the window: a bag, or the end of a job
  typedef struct packed {
    logic   eoj;
    freed_t freed;
    bag_t   bag;
  } open_item_t;

  // Order in which bags close, and where each job's end falls
  typedef struct packed {
    logic eoj;
    freed_t freed;
    logic [JOB_SLOT_W-1:0] job;
    logic [WINDOW_W-1:0] win;
  } close_t;

  // A token on its way through the buffer read
  typedef struct packed {
    token_t token;
    logic [IDX_LANE_W-1:0] idx_lane;
    logic [LANE_W-1:0] wgt_lane;
    logic idx64;
    logic delta;
    code_w_e code_w;
    logic [ROW_NUM_W-1:0] base;
    logic read_idx;
    logic read_wgt;
    logic idx_first_use;
    logic wgt_first_use;
    logic short_bag;
    logic idx_fail;
    logic wgt_fail;
    logic idx_timeout;
    logic wgt_timeout;
    logic [POS_W-1:0] pos;
  } pick_t;

  // A bag's base on its way to the window
  typedef struct packed {
    logic [ROW_NUM_W-1:0] value;
    logic [BAG_W-1:0] bag;
  } base_t;

  // A request to end a job early
  typedef struct packed {
    logic valid;
    logic [JOB_SLOT_W-1:0] job;
    err_reason_e reason;
    logic [POS_W-1:0] pos;
  } end_req_t;

  // One ECC count, clamped to the three a cycle reports, and the rest
  typedef struct packed {
    logic [1:0] count;
    logic [1:0] carry;
  } ecc_split_t;

  // The row bag W(u) behind a gradient bag: one token of row r, read from no buffer
  function automatic bag_t row_bag_of(input logic [JOB_SLOT_W-1:0] job,
                                      input logic [BAG_W-1:0] entry,
                                      input logic [ROW_NUM_W-1:0] row);
    row_bag_of = '0;
    row_bag_of.job = job;
    row_bag_of.bag = entry;
    row_bag_of.len = BAG_LEN_W'(1);
    row_bag_of.base = row;
    row_bag_of.update = 1'b1;
    row_bag_of.row_bag = 1'b1;
  endfunction

  function automatic ecc_split_t ecc_split(input logic [ECC_SUM_W-1:0] sum);
    ecc_split = '0;
    if (sum > ECC_SUM_W'(3)) begin
      ecc_split.count = 2'd3;
      ecc_split.carry = 2'(sum - ECC_SUM_W'(3));
    end else begin
      ecc_split.count = sum[1:0];
    end
  endfunction

endpackage
