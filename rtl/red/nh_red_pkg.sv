// Reducer types: accumulator geometry, pipeline operations and bag state
package nh_red_pkg;
  import nh_pkg::*;

  // Accumulator: one word per window slot and chunk, 32 lanes, SECDED per 64 bits
  localparam int ACC_DEPTH = WINDOW_SLOTS * CHUNKS;
  localparam int ACC_ADDR_W = WINDOW_W + CHUNK_W;
  localparam int ACC_DATA_W = LANES * FP_W;
  localparam int ACC_GRANULE_W = 64;
  localparam int LANE_COUNT_W = $clog2(LANES);

  // Pipeline depths
  localparam int FMA_LATENCY = 5;
  localparam int CLOSE_QUEUE_DEPTH = 16;
  localparam int ERR_QUEUE_DEPTH = 2;

  localparam logic [FP_W-1:0] FP32_ONE = 32'h3F80_0000;

  // What one pipeline slot does
  typedef enum logic [2:0] {
    OP_ROW    = 3'd0,  // accumulate one chunk of a row
    OP_CHECK  = 3'd1,  // read a closing bag's word for its ECC check only
    OP_OUTPUT = 3'd2,  // read a closing bag's word and send it out
    OP_ZERO   = 3'd3,  // send out a chunk of an empty or poisoned bag
    OP_EOJ    = 3'd4   // send out an end-of-job marker
  } red_op_e;

  // Bags to close and end-of-job markers, in token order
  typedef struct packed {
    logic                  is_eoj;
    logic [WINDOW_W-1:0]   win_slot;
    logic [JOB_SLOT_W-1:0] job_slot;
  } close_entry_t;

  typedef enum logic [1:0] {
    CLOSE_START  = 2'd0,
    CLOSE_CHECK  = 2'd1,
    CLOSE_OUTPUT = 2'd2,
    CLOSE_ZERO   = 2'd3
  } close_phase_e;

  // Per window slot: the open bag's state, kept until its close is sent out. A
  // row bag of an UPDATE also keeps its row's momentum word.
  typedef struct packed {
    logic                    has_data;
    logic                    poison;
    err_reason_e             reason;
    logic [INDEX_W-1:0]      index;
    logic [BAG_LEN_W-1:0]    count;
    logic                    closing;
    logic [JOB_SLOT_W-1:0]   job_slot;
    logic [BAG_W-1:0]        bag;
    logic [CHUNK_W-1:0]      last_chunk;
    logic [LANE_COUNT_W-1:0] last_lanes;
    logic                    row_bag;
    logic [FP_W-1:0]         momentum;
  } slot_state_t;

  // One operation in the read and decode stages
  typedef struct packed {
    red_op_e               kind;
    logic [WINDOW_W-1:0]   win_slot;
    logic [CHUNK_W-1:0]    chunk;
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [BAG_W-1:0]      bag;
    logic                  read;
    logic                  maximum;
    logic [FP_W-1:0]       factor;
    logic                  close_last;
    logic                  row_bag;
  } red_op_t;

  function automatic logic [ACC_ADDR_W-1:0] acc_addr(input logic [WINDOW_W-1:0] win_slot,
                                                     input logic [CHUNK_W-1:0] chunk);
    acc_addr = {win_slot, chunk};
  endfunction

endpackage
