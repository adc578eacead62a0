// SECDED encoder

module cz_secded_encode #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = cz_acl_pkg::secded_check_bits(DATA_W)
) (
  input  logic [ DATA_W-1:0] data,
  output logic [CHECK_W-1:0] check
);

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  typedef logic [HAMMING_W-1:0][DATA_W-1:0] parity_table_t;

  // Data bits covered by each Hamming parity bit
  function automatic parity_table_t build_parity();
    parity_table_t table_value;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
        table_value[bit_index][index] = 1'((cz_acl_pkg::secded_data_position(index) >> bit_index) & 1);
      end
    end
    return table_value;
  endfunction

  localparam parity_table_t PARITY = build_parity();

  logic [HAMMING_W-1:0] hamming;

  // Hamming parity bits
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
      hamming[bit_index] = ^(data & PARITY[bit_index]);
    end
  end

  // Overall parity over data and Hamming bits
  assign check = {^{data, hamming}, hamming};

endmodule
