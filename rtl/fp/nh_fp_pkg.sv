// Floating-point formats and constants shared by the FP32 datapath
package nh_fp_pkg;

  // FP32 fields
  localparam int FP32_W = 32;
  localparam int FP32_EXP_W = 8;
  localparam int FP32_FRAC_W = 23;
  localparam int FP32_SIG_W = FP32_FRAC_W + 1;
  localparam int FP32_BIAS = 127;

  // FP16 and BF16 fields
  localparam int FP16_W = 16;
  localparam int FP16_EXP_W = 5;
  localparam int FP16_FRAC_W = 10;
  localparam int FP16_BIAS = 15;
  localparam int BF16_W = 16;
  localparam int BF16_EXP_W = 8;
  localparam int BF16_FRAC_W = 7;

  // FP8 fields, E4M3 and E5M2 of OFP8
  localparam int FP8_W = 8;
  localparam int E4M3_EXP_W = 4;
  localparam int E4M3_FRAC_W = 3;
  localparam int E4M3_BIAS = 7;
  localparam int E5M2_EXP_W = 5;
  localparam int E5M2_FRAC_W = 2;
  localparam int E5M2_BIAS = 15;

  // Canonical quiet NaNs and infinities
  localparam logic [FP32_W-1:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [FP16_W-1:0] FP16_QNAN = 16'h7E00;
  localparam logic [BF16_W-1:0] BF16_QNAN = 16'h7FC0;
  localparam logic [FP32_EXP_W-1:0] FP32_EXP_MAX = '1;
  localparam logic [FP16_EXP_W-1:0] FP16_EXP_MAX = '1;

  // Exponent field of the rounding tail, wide enough for every producer's bias
  localparam int RND_EXP_W = 10;

  typedef struct packed {
    logic                   sign;
    logic [FP32_EXP_W-1:0]  exponent;
    logic [FP32_FRAC_W-1:0] fraction;
  } fp32_t;

  typedef struct packed {
    logic                   sign;
    logic [FP16_EXP_W-1:0]  exponent;
    logic [FP16_FRAC_W-1:0] fraction;
  } fp16_t;

  typedef struct packed {
    logic                   sign;
    logic [BF16_EXP_W-1:0]  exponent;
    logic [BF16_FRAC_W-1:0] fraction;
  } bf16_t;

  typedef struct packed {
    logic is_nan;
    logic is_inf;
    logic is_zero;
  } fp_class_t;

  // The sign plays no part in these
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp32_is_nan(input fp32_t value);
    fp32_is_nan = (value.exponent == FP32_EXP_MAX) && (value.fraction != '0);
  endfunction

  function automatic fp_class_t fp32_class(input fp32_t value);
    fp32_class.is_nan  = fp32_is_nan(value);
    fp32_class.is_inf  = (value.exponent == FP32_EXP_MAX) && (value.fraction == '0);
    fp32_class.is_zero = (value.exponent == '0) && (value.fraction == '0);
  endfunction

  // Significand with the hidden bit, zero for subnormals
  function automatic logic [FP32_SIG_W-1:0] fp32_significand(input fp32_t value);
    fp32_significand = {value.exponent != '0, value.fraction};
  endfunction

  // Biased exponent as used for arithmetic, 1 for subnormals and zeros
  function automatic logic [FP32_EXP_W-1:0] fp32_exponent(input fp32_t value);
    fp32_exponent = (value.exponent == '0) ? FP32_EXP_W'(1) : value.exponent;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
