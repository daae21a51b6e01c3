// ASAP7 RAM macros and the tiling of RAM wrappers onto them
package nh_ram_pkg;

  // Arrays up to this many bits stay in flops
  localparam int FLOP_MAX_BITS = 4096;

  // Placement halo around every macro, in the 10 nm units of the sizes below
  localparam int HALO = 200;

  typedef enum logic [3:0] {
    FAKERAM7_256X256,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_128X64,
    FAKERAM7_64X256,
    FAKERAM7_64X28,
    FAKERAM7_64X25,
    FAKERAM7_64X21,
    FAKERAM7_2048X39,
    FAKEREGFILE_128X64,
    FAKEREGFILE_64X64,
    FAKEREGFILE_32X46
  } macro_e;

  localparam int MACRO_COUNT = 12;

  // A wrapper is ROWS = ceil(DEPTH / macro depth) rows of main_cols main macros
  // followed by rest_cols narrower macros of the same depth for the leftover bits.
  typedef struct packed {
    macro_e main;
    int     main_cols;
    macro_e rest;
    int     rest_cols;
  } plan_t;

  function automatic bit macro_two_port(macro_e macro);
    return macro inside {FAKEREGFILE_128X64, FAKEREGFILE_64X64, FAKEREGFILE_32X46};
  endfunction

  function automatic int macro_depth(macro_e macro);
    case (macro)
      FAKERAM7_256X256, FAKERAM7_256X32, FAKERAM7_256X34: return 256;
      FAKERAM7_128X64, FAKEREGFILE_128X64: return 128;
      FAKERAM7_64X256, FAKERAM7_64X28, FAKERAM7_64X25, FAKERAM7_64X21, FAKEREGFILE_64X64: return 64;
      FAKERAM7_2048X39: return 2048;
      FAKEREGFILE_32X46: return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int macro_width(macro_e macro);
    case (macro)
      FAKERAM7_256X256, FAKERAM7_64X256: return 256;
      FAKERAM7_256X32: return 32;
      FAKERAM7_256X34: return 34;
      FAKERAM7_128X64, FAKEREGFILE_128X64, FAKEREGFILE_64X64: return 64;
      FAKERAM7_64X28: return 28;
      FAKERAM7_64X25: return 25;
      FAKERAM7_64X21: return 21;
      FAKERAM7_2048X39: return 39;
      FAKEREGFILE_32X46: return 46;
      default: return 0;
    endcase
  endfunction

  // Footprint with halo, in (10 nm)^2. Sizes are the macros' LEF outlines.
  function automatic int macro_footprint(macro_e macro);
    int size_x;
    int size_y;
    case (macro)
      FAKERAM7_256X256: begin
        size_x = 3325;
        size_y = 8400;
      end
      FAKERAM7_256X32: begin
        size_x = 836;
        size_y = 4200;
      end
      FAKERAM7_256X34: begin
        size_x = 893;
        size_y = 4200;
      end
      FAKERAM7_128X64: begin
        size_x = 1672;
        size_y = 2160;
      end
      FAKERAM7_64X256: begin
        size_x = 3325;
        size_y = 4680;
      end
      FAKERAM7_64X28: begin
        size_x = 1463;
        size_y = 600;
      end
      FAKERAM7_64X25: begin
        size_x = 1311;
        size_y = 600;
      end
      FAKERAM7_64X21: begin
        size_x = 551;
        size_y = 1120;
      end
      FAKERAM7_2048X39: begin
        size_x = 2033;
        size_y = 16660;
      end
      FAKEREGFILE_128X64: begin
        size_x = 836;
        size_y = 3360;
      end
      FAKEREGFILE_64X64: begin
        size_x = 836;
        size_y = 2800;
      end
      FAKEREGFILE_32X46: begin
        size_x = 608;
        size_y = 1680;
      end
      default: begin
        size_x = 0;
        size_y = 0;
      end
    endcase
    return (size_x + 2 * HALO) * (size_y + 2 * HALO);
  endfunction

  // Cheapest tiling by footprint over every main and rest pair of one depth.
  // Ties keep the earlier macro in macro_e order.
  function automatic plan_t ram_plan(bit two_port, int depth, int width);
    plan_t  best;
    longint best_cost;
    longint cost;
    int     rows;
    int     main_cols;
    int     rest_bits;
    int     rest_cols;
    macro_e main;
    macro_e rest;
    best = '{main: FAKERAM7_256X256, main_cols: 0, rest: FAKERAM7_256X256, rest_cols: 0};
    best_cost = -1;
    for (int main_index = 0; main_index < MACRO_COUNT; main_index++) begin
      main = macro_e'(main_index);
      if (macro_two_port(main) != two_port) continue;
      rows = (depth + macro_depth(main) - 1) / macro_depth(main);
      main_cols = width / macro_width(main);
      rest_bits = width - main_cols * macro_width(main);
      for (int rest_index = 0; rest_index < MACRO_COUNT; rest_index++) begin
        rest = macro_e'(rest_index);
        if (macro_two_port(rest) != two_port || macro_depth(rest) != macro_depth(main)) continue;
        rest_cols = (rest_bits + macro_width(rest) - 1) / macro_width(rest);
        cost = longint'(rows) * (longint'(main_cols) * longint'(macro_footprint(main)) +
                                 longint'(rest_cols) * longint'(macro_footprint(rest)));
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          best = '{main: main, main_cols: main_cols, rest: rest, rest_cols: rest_cols};
        end
      end
    end

    // Fold a rest column of the main macro, and promote a lone rest column
    if (best.rest_cols == 0) begin
      best.rest = best.main;
    end else if (best.main_cols == 0) begin
      best.main = best.rest;
      best.main_cols = best.rest_cols;
      best.rest_cols = 0;
    end else if (best.rest == best.main) begin
      best.main_cols += best.rest_cols;
      best.rest_cols = 0;
    end
    return best;
  endfunction

endpackage
