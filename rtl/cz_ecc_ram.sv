// SECDED-protected single-port RAM

module cz_ecc_ram
  import cz_acl_pkg::*;
#(
  parameter  int unsigned DATA_W    = 64,
  parameter  int unsigned DEPTH     = 512,
  localparam int unsigned CHECK_W   = secded_check_bits(DATA_W),
  localparam int unsigned CODE_W    = DATA_W + CHECK_W,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic        [MEMORY_ID_W-1:0] memory,
  input  logic                          enable,
  input  logic                          write,
  input  logic        [  ADDRESS_W-1:0] address,
  input  logic        [     CODE_W-1:0] write_code,
  output logic                          read_valid,
  output logic        [     DATA_W-1:0] read_data,
  output logic        [    CHECK_W-1:0] read_check,
  output logic                          read_corrected,
  output logic                          read_uncorrectable,
  input  ecc_inject_t                   inject,
  output logic                          inject_taken
);

  logic [CODE_W-1:0] ram_write_code;
  logic [CODE_W-1:0] ram_read_code;

  cz_ecc_inject #(
    .CODE_W(CODE_W)
  ) u_inject (
    .write          (enable && write),
    .write_code     (write_code),
    .inject_selected(inject.memory == memory),
    .inject         (inject),
    .inject_taken   (inject_taken),
    .ram_write_code (ram_write_code)
  );

  cz_ram_1p #(
    .WIDTH(CODE_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk       (clk),
    .enable    (enable),
    .write     (write),
    .address   (address),
    .write_data(ram_write_code),
    .read_data (ram_read_code)
  );

  cz_ecc_read_decode #(
    .DATA_W(DATA_W)
  ) u_decode (
    .clk               (clk),
    .rst_n             (rst_n),
    .read              (enable && !write),
    .ram_read_code     (ram_read_code),
    .read_valid        (read_valid),
    .read_data         (read_data),
    .read_check        (read_check),
    .read_corrected    (read_corrected),
    .read_uncorrectable(read_uncorrectable)
  );

endmodule
