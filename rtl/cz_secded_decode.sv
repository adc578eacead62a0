// SECDED decoder

module cz_secded_decode #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = cz_acl_pkg::secded_check_bits(DATA_W)
) (
  input  logic [ DATA_W-1:0] data,
  input  logic [CHECK_W-1:0] check,
  output logic [ DATA_W-1:0] corrected_data,
  output logic [CHECK_W-1:0] corrected_check,
  output logic               corrected,
  output logic               uncorrectable
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  typedef logic [DATA_W-1:0][HAMMING_W-1:0] position_table_t;

  function automatic position_table_t build_positions();
    position_table_t table_value;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      table_value[index] = HAMMING_W'(cz_acl_pkg::secded_data_position(index));
    end
    return table_value;
  endfunction

  localparam position_table_t POSITION = build_positions();

  logic [  CHECK_W-1:0] expected_check;
  logic [HAMMING_W-1:0] syndrome;
  logic                 overall;
  logic [   DATA_W-1:0] flip;
  logic                 syndrome_is_check;

  // Recompute the check bits of the data as read. Only the Hamming bits
  // enter the syndrome; the overall parity is taken over the whole word.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 unused_expected_overall;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_expected_overall = expected_check[CHECK_W-1];

  cz_secded_encode #(
    .DATA_W(DATA_W)
  ) u_encode (
    .data (data),
    .check(expected_check)
  );

  assign syndrome = check[HAMMING_W-1:0] ^ expected_check[HAMMING_W-1:0];
  assign overall = ^{data, check};

  // Decode the syndrome into a data bit to flip
  always_comb begin
    for (int unsigned index = 0; index < DATA_W; index++) begin
      flip[index] = syndrome == POSITION[index];
    end
  end

  assign syndrome_is_check = (syndrome & (syndrome - 1'b1)) == '0;

  // A single error points at a data bit or a check bit; anything else is double
  assign corrected_data = data ^ (overall ? flip : '0);

  // Flip a single failed check bit too, so a scrubber can write back the code word
  assign corrected_check = check ^ (overall && syndrome_is_check ? {syndrome == '0, syndrome} : '0);
  assign corrected = overall && (|flip || syndrome_is_check);
  assign uncorrectable = (!overall && syndrome != '0) || (overall && !(|flip) && !syndrome_is_check);

endmodule
