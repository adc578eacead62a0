// SECDED error injection

module cz_ecc_inject
  import cz_acl_pkg::*;
#(
  parameter int unsigned CODE_W = 72
) (
  input  logic                     write,
  input  logic        [CODE_W-1:0] write_code,
  input  logic                     inject_selected,
  // The memory field is compared by the caller
  /* verilator lint_off UNUSEDSIGNAL */
  input  ecc_inject_t              inject,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                     inject_taken,
  output logic        [CODE_W-1:0] ram_write_code
);

  logic              inject_armed;
  logic [CODE_W-1:0] inject_mask;

  // Flip the chosen bits on the next write to this memory
  assign inject_armed = inject.armed && inject_selected;
  assign inject_taken = write && inject_armed;

  // Build the mask without the write enable, because the RAM ignores its
  // data when it does not write. Gating it would put every write enable on
  // every write-data pin.
  always_comb begin
    inject_mask = '0;
    if (inject_armed) begin
      inject_mask = (CODE_W'(1) << inject.bit_first) | (inject.double_bit ? CODE_W'(1) << inject.bit_second : '0);
    end
  end

  assign ram_write_code = write_code ^ inject_mask;

endmodule
