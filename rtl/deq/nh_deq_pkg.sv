// nh_deq sector buffer geometry and internal records
package nh_deq_pkg;
  import nh_pkg::*;

  // Sector buffer between the ROB and the lane extraction
  localparam int BUF_SECTORS = 16;
  localparam int BUF_IDX_W = $clog2(BUF_SECTORS);

  // Sectors are numbered by ROB slot with one wrap bit, bytes by sector and offset
  localparam int SEQ_W = ROB_SLOT_W + 1;
  localparam int POS_W = SEQ_W + SECTOR_OFFSET_W;

  localparam int SECTOR_WORDS = SECTOR_W / FP_W;
  localparam int WORD_W = $clog2(SECTOR_WORDS);
  localparam int LANE_W = $clog2(LANES);
  localparam int WINDOW_SECTORS = 3;
  localparam int WINDOW_WORD_W = $clog2(WINDOW_SECTORS * SECTOR_WORDS);
  localparam int LANE_DATA_W = LANES * FP_W;
  localparam int BEAT_BYTES_W = $clog2(LANES * FP_W / 8) + 1;
  localparam int META_DEPTH = 8;

  // One row or marker, from intake to the walker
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
    logic data_row;
    row_fmt_e fmt;
    logic [CHUNK_W-1:0] last_chunk;
    logic [LANE_W-1:0] last_lanes_m1;
    logic [BEAT_BYTES_W-1:0] last_bytes;
    logic [POS_W-1:0] start_pos;
    logic [POS_W-1:0] need_pos;
    logic [SEQ_W-1:0] end_seq;
    logic [POS_W-1:0] scale_pos;
  } row_t;

  // Row layout of one job's table
  typedef struct packed {
    row_fmt_e fmt;
    logic [CHUNK_W-1:0] last_chunk;
    logic [LANE_W-1:0] last_lanes_m1;
    logic [BEAT_BYTES_W-1:0] last_bytes;
    logic [BEAT_BYTES_W-1:0] first_end;
    logic [DIM_W-1:0] scale_offset;
  } row_shape_t;

  // INT8 and INT4 row constants
  typedef struct packed {
    logic [FP_W-1:0] scale;
    logic [FP_W-1:0] bias;
  } quant_t;

  // One beat from the walker on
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
    logic data_row;
    row_fmt_e fmt;
    quant_t quant;
    logic [CHUNK_W-1:0] chunk;
    logic last_chunk;
    logic [LANES-1:0] lane_valid;
  } beat_ctl_t;

  // Where the walker's beat sits in the sector buffer
  typedef struct packed {
    logic [BUF_IDX_W-1:0] first;
    logic [WORD_W-1:0] word;
    logic [1:0] sectors;
    logic retire;
    logic [SEQ_W-1:0] retire_seq;
    logic [WINDOW_WORD_W-1:0] momentum_word;
  } beat_src_t;

  function automatic logic is_quantized(input row_fmt_e fmt);
    return fmt == FMT_INT8 || fmt == FMT_INT4;
  endfunction

  // Row bytes taken by one full beat of 32 lanes
  function automatic logic [BEAT_BYTES_W-1:0] beat_bytes(input row_fmt_e fmt);
    unique case (fmt)
      FMT_FP32: return BEAT_BYTES_W'(LANES * 4);
      FMT_FP16, FMT_BF16: return BEAT_BYTES_W'(LANES * 2);
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: return BEAT_BYTES_W'(LANES);
      FMT_INT4: return BEAT_BYTES_W'(LANES / 2);
      default: return '0;
    endcase
  endfunction

  // Beats, the bytes of the last one, the last byte of the first one and the
  // place of the scale. DIM is a multiple of 4, so INT4 rows hold whole bytes.
  // The last beat of a row bag's row also waits for the momentum word that
  // follows the elements.
  function automatic row_shape_t row_shape(input row_fmt_e fmt, input logic [DIM_W-1:0] dim,
                                           input logic momentum);
    row_shape_t shape;
    logic [DIM_W-1:0] dim_m1;
    logic [LANE_W:0] last_lanes;
    dim_m1 = dim - 1'b1;
    last_lanes = {1'b0, dim_m1[LANE_W-1:0]} + 1'b1;
    shape.fmt = fmt;
    shape.last_chunk = CHUNK_W'(dim_m1 >> LANE_W);
    shape.last_lanes_m1 = dim_m1[LANE_W-1:0];
    unique case (fmt)
      FMT_FP32: shape.last_bytes = BEAT_BYTES_W'(last_lanes) << 2;
      FMT_FP16, FMT_BF16: shape.last_bytes = BEAT_BYTES_W'(last_lanes) << 1;
      FMT_INT8, FMT_FP8_E4M3, FMT_FP8_E5M2: shape.last_bytes = BEAT_BYTES_W'(last_lanes);
      FMT_INT4: shape.last_bytes = BEAT_BYTES_W'(last_lanes) >> 1;
      default: shape.last_bytes = '0;
    endcase
    if (momentum) begin
      shape.last_bytes = shape.last_bytes + BEAT_BYTES_W'(FP_W / 8);
    end
    shape.first_end = ((shape.last_chunk == '0) ? shape.last_bytes : beat_bytes(fmt)) - 1'b1;
    unique case (fmt)
      FMT_INT8: shape.scale_offset = (dim + DIM_W'(3)) & ~DIM_W'(3);
      FMT_INT4: shape.scale_offset = ((dim >> 1) + DIM_W'(3)) & ~DIM_W'(3);
      default:  shape.scale_offset = '0;
    endcase
    return shape;
  endfunction

  // Error reason of one sector, a failed read before an uncorrectable word
  function automatic err_reason_e sector_reason(input rd_err_e err, input logic ecc_double);
    unique case (err)
      RD_SLVERR: return ERR_ROW_SLVERR;
      RD_DECERR: return ERR_ROW_DECERR;
      RD_TIMEOUT: return ERR_ROW_TIMEOUT;
      default: return ecc_double ? ERR_ROB_ECC : ERR_NONE;
    endcase
  endfunction

endpackage
