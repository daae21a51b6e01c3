// SECDED code widths and the Hsiao check matrix
package nh_secded_pkg;

  // Check widths up to this cover data words of 32,752 bits
  localparam int CHECK_MAX_W = 16;

  typedef logic [CHECK_MAX_W-1:0] column_t;

  // Hsiao needs one distinct odd-weight column of weight three or more per data bit
  function automatic int nh_secded_check_w(int data_w);
    int check_w;
    check_w = 3;
    while ((1 << (check_w - 1)) - check_w < data_w) begin
      check_w++;
    end
    return check_w;
  endfunction

  // Column of one data bit. Columns are taken by rising weight (3, 5, ...) and,
  // within a weight, by rising value, so every code width has one fixed matrix.
  function automatic column_t nh_secded_column(int data_w, int index);
    int check_w;
    int seen;
    check_w = nh_secded_check_w(data_w);
    seen = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int value = 1; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (seen == index) begin
            return column_t'(value);
          end
          seen++;
        end
      end
    end
    return '0;
  endfunction

  // Wide words are cut into granules of granule_w bits, the last one may be short
  function automatic int nh_secded_granules(int data_w, int granule_w);
    return (data_w + granule_w - 1) / granule_w;
  endfunction

  function automatic int nh_secded_last_granule_w(int data_w, int granule_w);
    return data_w - (nh_secded_granules(data_w, granule_w) - 1) * granule_w;
  endfunction

  function automatic int nh_secded_wide_check_w(int data_w, int granule_w);
    int granules;
    granules = nh_secded_granules(data_w, granule_w);
    return (granules - 1) * nh_secded_check_w(
        granule_w
    ) + nh_secded_check_w(
        nh_secded_last_granule_w(data_w, granule_w)
    );
  endfunction

endpackage
