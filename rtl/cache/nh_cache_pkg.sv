// Cache and MSHR records shared by nh_cache, nh_cache_bank and nh_mshr
package nh_cache_pkg;
  import nh_pkg::*;
  import nh_secded_pkg::*;

  // Bank geometry: set bit 0 picks the bank, set bit 1 the data RAM half
  localparam int BANK_SETS = CACHE_SETS / CACHE_BANKS;
  localparam int BANK_SET_W = SET_W - 1;
  localparam int HALVES = 2;
  localparam int HALF_LINES = BANK_SETS / HALVES * CACHE_WAYS;
  localparam int HALF_ADDR_W = $clog2(HALF_LINES);
  localparam int WAITER_COUNT_W = $clog2(MAX_WAITERS + 1);

  // Tag RAM entry, one SECDED code per way
  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [MSHR_W-1:0] mshr;
  } tag_entry_t;

  localparam int TAG_ENTRY_W = $bits(tag_entry_t);

  typedef tag_entry_t [CACHE_WAYS-1:0] tag_set_t;

  // Stored words
  localparam int TAG_CODE_W = TAG_ENTRY_W + nh_secded_check_w(TAG_ENTRY_W);
  localparam int TAG_RAM_W = CACHE_WAYS * TAG_CODE_W;
  localparam int LRU_CODE_W = LRU_W + nh_secded_check_w(LRU_W);
  localparam int DATA_GRANULE_W = 64;
  localparam int DATA_CODE_W = SECTOR_W + nh_secded_wide_check_w(SECTOR_W, DATA_GRANULE_W);

  // Tags are read three cycles before the decision on them, so the four
  // decisions made since are forwarded
  localparam int FWD_DEPTH = 4;

  // A read port whose AR has waited this many cycles takes no new reads. Half
  // the smallest watchdog limit, so the mark comes before any retirement.
  localparam int AR_BLOCK_CYCLES = 32;
  localparam int AR_WAIT_W = $clog2(AR_BLOCK_CYCLES + 1);

  // Reads waiting for a port's AR before allocation holds off. A port takes
  // at most one read a cycle, so without a bound the working port of a
  // blocked pair collects two reads a cycle and ages them out.
  localparam int AR_QUEUE_READS = 16;

  // Ops in a bank's lookup pipeline
  typedef enum logic [2:0] {
    OP_LOOKUP,
    OP_TAG,
    OP_INV,
    OP_SCRUB,
    OP_HINT
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [BANK_SET_W-1:0] set;
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic retry;  // data double error seen, take a bypass miss
    logic [MSHR_W-1:0] mshr;
    logic [WAY_W-1:0] way;
    logic last;
    logic [QUEUE_W-1:0] queue;
    logic [CACHE_WAYS-1:0] ways;  // ways the lookup may allocate
  } op_t;

  // A lookup that goes around the bank pipeline again
  typedef struct packed {
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [ROB_SLOT_W-1:0] rob_slot;
    logic retry;
    logic [QUEUE_W-1:0] queue;
    logic [CACHE_WAYS-1:0] ways;
  } replay_t;

  // The three hint outcomes follow the demand kinds, so the demand encodings
  // keep their values
  typedef enum logic [3:0] {
    DEC_NONE,
    DEC_HIT,
    DEC_MERGE,
    DEC_ALLOC,
    DEC_BYPASS,
    DEC_REPLAY,
    DEC_TAG,
    DEC_INV,
    DEC_PRESENT,
    DEC_FETCH,
    DEC_DROP
  } dec_kind_e;

  // A decision's set contents, forwarded to younger lookups of that set
  typedef struct packed {
    logic valid;
    logic [BANK_SET_W-1:0] set;
    tag_set_t tags;
    logic [LRU_W-1:0] ages;
  } fwd_t;

  // Allocation of an MSHR by a bank's write stage
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [SECTOR_ADDR_W-1:0] sector;
    logic [WAY_W-1:0] way;
    logic bypass;
    logic refetch;  // data double error, loads AR without waiting for the pick
    logic hint;  // no waiter, the read only fills the line
    logic [ROB_SLOT_W-1:0] rob_slot;
  } mshr_alloc_t;

  // Merge of a lookup into the MSHR named by a filling line
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [BANK_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [ROB_SLOT_W-1:0] rob_slot;
  } mshr_merge_t;

  // Error-fill tag update of one line, nh_mshr to a bank
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [BANK_SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } tag_op_t;

  // Fill data for one line, nh_mshr to the cache; set is the whole set index
  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [SECTOR_W-1:0] data;
  } fill_write_t;

  // Age-matrix LRU. Bit (i, j) for i < j is set when way i was used after way j.
  // The all-zero word is the reset order: way 0 least recent, way 7 most.
  function automatic int lru_bit(int first, int second);
    int index;
    index = 0;
    for (int i = 0; i < CACHE_WAYS; i++) begin
      for (int j = i + 1; j < CACHE_WAYS; j++) begin
        if (i == first && j == second) begin
          return index;
        end
        index++;
      end
    end
    return 0;
  endfunction

  function automatic logic [LRU_W-1:0] lru_touch(input logic [LRU_W-1:0] ages,
                                                 input logic [WAY_W-1:0] way);
    logic [LRU_W-1:0] result;
    result = ages;
    for (int i = 0; i < CACHE_WAYS; i++) begin
      for (int j = i + 1; j < CACHE_WAYS; j++) begin
        if (int'(way) == i) begin
          result[lru_bit(i, j)] = 1'b1;
        end else if (int'(way) == j) begin
          result[lru_bit(i, j)] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Way of the candidates used least recently; zero when there is none
  function automatic logic [CACHE_WAYS-1:0] lru_oldest(input logic [LRU_W-1:0] ages,
                                                       input logic [CACHE_WAYS-1:0] candidates);
    logic [CACHE_WAYS-1:0] oldest;
    for (int i = 0; i < CACHE_WAYS; i++) begin
      oldest[i] = candidates[i];
      for (int j = 0; j < CACHE_WAYS; j++) begin
        if (j < i && candidates[j] && !ages[lru_bit(j, i)]) begin
          oldest[i] = 1'b0;
        end
        if (j > i && candidates[j] && ages[lru_bit(i, j)]) begin
          oldest[i] = 1'b0;
        end
      end
    end
    return oldest;
  endfunction

  // Whether way first was used before way second
  function automatic logic lru_before(input logic [LRU_W-1:0] ages, input int first,
                                      input int second);
    if (first < second) begin
      return !ages[lru_bit(first, second)];
    end
    return ages[lru_bit(second, first)];
  endfunction

endpackage
