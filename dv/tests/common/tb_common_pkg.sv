// Helpers shared by the library testbench
package tb_common_pkg;

  localparam int WIDE_MAX = 2048;

  typedef logic [WIDE_MAX-1:0] wide_t;

  function automatic wide_t random_wide();
    wide_t value;
    for (int word = 0; word < WIDE_MAX / 32; word++) begin
      value[word*32+:32] = $urandom();
    end
    return value;
  endfunction

  // True with the given chance in percent
  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

endpackage
