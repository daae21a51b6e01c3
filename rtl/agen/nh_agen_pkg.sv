// Types of nh_agen
package nh_agen_pkg;
  import nh_pkg::*;

  localparam int META_DEPTH = 128;
  localparam int BANK_DEPTH = 4;
  localparam int HALF_INDEX_W = INDEX_W / 2;

  // Metadata fields that steer the ROB and name the bag, kept in flops. The
  // start offset is here too, so that a row from an uncorrectable RAM word is
  // still walked over exactly its own ROB slots.
  typedef struct packed {
    logic [JOB_SLOT_W-1:0] job_slot;
    logic [WINDOW_W-1:0] win_slot;
    logic [BAG_W-1:0] bag;
    logic [ROW_SECTORS_W-1:0] sectors;
    logic [SECTOR_OFFSET_W-1:0] start;
    logic first;
    logic last;
    logic no_row;
    logic eoj;
  } meta_ctrl_t;

  // The rest, kept in the metadata RAM. A row's index is in range, so its top
  // half is zero and the shared word carries the weight instead. A marker
  // reads no row and needs no weight, so the word carries the top half of its
  // index.
  typedef struct packed {
    logic [HALF_INDEX_W-1:0] index_low;
    logic [HALF_INDEX_W-1:0] shared;
    logic poison;
    err_reason_e reason;
  } meta_data_t;

endpackage
