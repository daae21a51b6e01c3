// Hsiao SECDED encoder
module nh_secded_enc
  import nh_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = nh_secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  typedef logic [CHECK_W-1:0][DATA_W-1:0] rows_t;

  function automatic rows_t check_rows();
    rows_t   rows;
    column_t column;
    rows = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = nh_secded_column(DATA_W, bit_index);
      for (int row = 0; row < CHECK_W; row++) begin
        rows[row][bit_index] = column[row];
      end
    end
    return rows;
  endfunction

  localparam rows_t ROWS = check_rows();

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = ^(i_data & ROWS[row]);
    end
  end

  assign o_code = {check, i_data};

  if (DATA_W < 1 || CHECK_W > CHECK_MAX_W) begin : g_bad_width
    $fatal(1, "nh_secded_enc: DATA_W %0d out of range", DATA_W);
  end

endmodule
