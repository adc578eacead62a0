// SECDED encoder with error injection

module cz_ecc_encode_inject
  import cz_acl_pkg::*;
#(
  parameter  int unsigned DATA_W = 64,
  localparam int unsigned CODE_W = DATA_W + secded_check_bits(DATA_W)
) (
  input  logic                     write,
  input  logic        [DATA_W-1:0] write_data,
  input  logic                     inject_selected,
  // The memory field is compared by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  input  ecc_inject_t              inject,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                     inject_taken,
  output logic        [CODE_W-1:0] write_code
);

  localparam int unsigned CHECK_W = secded_check_bits(DATA_W);

  logic [CHECK_W-1:0] write_check;
  logic [ CODE_W-1:0] inject_mask;

  cz_secded_encode #(
    .DATA_W(DATA_W)
  ) u_encode (
    .data (write_data),
    .check(write_check)
  );

  // Flip the chosen bits on the next write to this memory
  assign inject_taken = write && inject.armed && inject_selected;

  always_comb begin
    inject_mask = '0;
    if (inject_taken) begin
      inject_mask = (CODE_W'(1) << inject.bit_first) | (inject.double_bit ? CODE_W'(1) << inject.bit_second : '0);
    end
  end

  assign write_code = {write_check, write_data} ^ inject_mask;

endmodule
