// Types and row arithmetic of nh_agen
package nh_agen_pkg;
  import nh_pkg::*;

  localparam int META_DEPTH = 128;
  localparam int BANK_DEPTH = 4;
  localparam int HALF_INDEX_W = INDEX_W / 2;

  // Row address widths
  localparam int HALF_STRIDE_W = 16;
  localparam int PRODUCT_W = ROW_NUM_W + STRIDE_W;
  localparam int PARTIAL_W = HALF_STRIDE_W + STRIDE_W;
  localparam int ROW_BYTES_W = 12;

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
    logic row_bag;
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

  // Where a token's rows live: the job's table or, for a gradient bag of an
  // UPDATE, the gradient matrix
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [STRIDE_W-1:0] stride;
    logic [ROW_BYTES_W-1:0] bytes;
  } read_table_t;

  // Two 16 x 16 partial products of row x stride
  typedef struct packed {
    logic [PARTIAL_W-1:0] high;
    logic [PARTIAL_W-1:0] low;
  } row_partials_t;

  // Row steps shared by demand tokens and hint rows

  // A negative 64-bit row has its top half set, so it falls out here too
  function automatic logic index_out_of_range(input logic [INDEX_W-1:0] index,
                                              input logic [ROW_NUM_W-1:0] last_row);
    return index[INDEX_W-1:ROW_NUM_W] != '0 || index[ROW_NUM_W-1:0] > last_row;
  endfunction

  // A contribution c is in range when 0 <= c < B, so with B = 0 none is
  function automatic logic contribution_out_of_range(input logic [INDEX_W-1:0] index,
                                                     input logic [ROW_NUM_W-1:0] grad_rows);
    return index[INDEX_W-1:ROW_NUM_W] != '0 || index[ROW_NUM_W-1:0] >= grad_rows;
  endfunction

  function automatic row_partials_t row_partials(input logic [ROW_NUM_W-1:0] row,
                                                 input logic [STRIDE_W-1:0] stride);
    row_partials_t partials;
    partials.low  = PARTIAL_W'(row[HALF_STRIDE_W-1:0]) * PARTIAL_W'(stride);
    partials.high = PARTIAL_W'(row[ROW_NUM_W-1:HALF_STRIDE_W]) * PARTIAL_W'(stride);
    return partials;
  endfunction

  function automatic logic [PRODUCT_W-1:0] row_product(input row_partials_t partials);
    return PRODUCT_W'(partials.low) + (PRODUCT_W'(partials.high) << HALF_STRIDE_W);
  endfunction

  function automatic logic [ADDR_W-1:0] row_address(input logic [ADDR_W-1:0] base,
                                                    input logic [PRODUCT_W-1:0] product);
    return base + ADDR_W'(product);
  endfunction

  // Sectors from the row's first byte to its last
  function automatic logic [ROW_SECTORS_W-1:0] row_sector_count(
      input logic [SECTOR_OFFSET_W-1:0] start, input logic [ROW_BYTES_W-1:0] bytes);
    logic [ROW_BYTES_W:0] span;
    span = (ROW_BYTES_W + 1)'(start) + (ROW_BYTES_W + 1)'(bytes) - 1'b1;
    return ROW_SECTORS_W'(span >> SECTOR_OFFSET_W) + 1'b1;
  endfunction

endpackage
