// Prefetch unit sizes
package nh_pf_pkg;

  // List ring in flops: eight beats hold two reads of four beats in flight
  localparam int PF_RING_BEATS = 8;
  localparam int PF_BURST_BEATS = 4;
  localparam int PF_READS = 4;

  // Control-master beats and pages
  localparam int PF_BEAT_BYTES_W = 5;
  localparam int PF_PAGE_BEAT_W = 7;
  localparam int PF_PAGE_BEATS = 1 << PF_PAGE_BEAT_W;

  // Rows owed to PF_ROWS_DROPPED, and hint sectors between nh_agen and the
  // end of their lookup or read
  localparam int PF_OWED_W = nh_pkg::PF_COUNT_W + 5;
  localparam int PF_SECTORS_W = nh_pkg::MSHR_W + 2;

endpackage
