// Hsiao SECDED decoder. We recompute the check bits of the received data and
// compare them with the stored ones. A syndrome that equals a data column flips
// that bit, a weight-one syndrome is a check-bit error, and anything else
// nonzero (even weight, or an odd weight that names no column) is uncorrectable.
module nh_secded_dec
  import nh_secded_pkg::*;
#(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = nh_secded_check_w(DATA_W),
    localparam int CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_single,
    output logic              o_double
);

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  function automatic columns_t data_columns();
    columns_t columns;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      columns[bit_index] = CHECK_W'(nh_secded_column(DATA_W, bit_index));
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = data_columns();

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] expected_check;
  logic [ DATA_W-1:0] unused_data_echo;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;
  logic               syndrome_zero;

  assign data = i_code[DATA_W-1:0];
  assign stored_check = i_code[CODE_W-1:DATA_W];

  // Syndrome
  nh_secded_enc #(
      .DATA_W(DATA_W)
  ) u_check (
      .i_data(data),
      .o_code({expected_check, unused_data_echo})
  );

  assign syndrome = stored_check ^ expected_check;
  assign syndrome_zero = (syndrome == '0);

  // Locate
  always_comb begin
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      data_flip[bit_index] = (syndrome == COLUMNS[bit_index]);
    end
    for (int row = 0; row < CHECK_W; row++) begin
      check_flip[row] = (syndrome == (CHECK_W'(1'b1) << row));
    end
  end

  // Correct
  assign o_data   = data ^ data_flip;
  assign o_single = |data_flip || |check_flip;
  assign o_double = !syndrome_zero && !o_single;

`ifndef SYNTHESIS
  // No clock here, so these are deferred immediate assertions
  a_flip_onehot :
  assert final ($isunknown(i_code) || $onehot0({data_flip, check_flip}))
  else $error("nh_secded_dec: more than one bit located");

  a_exclusive :
  assert final ($isunknown(i_code) || !(o_single && o_double))
  else $error("nh_secded_dec: single and double together");
`endif

endmodule
