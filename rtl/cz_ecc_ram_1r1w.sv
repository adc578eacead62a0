// SECDED-protected RAM, one read and one write port

module cz_ecc_ram_1r1w
  import cz_acl_pkg::*;
#(
  parameter int unsigned DATA_W = 64,
  parameter int unsigned DEPTH = 512,
  parameter logic [MEMORY_ID_W-1:0] MEMORY = '0,
  localparam int unsigned ADDRESS_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 read_enable,
  input  logic [ADDRESS_W-1:0] read_address,
  output logic                 read_valid,
  output logic [DATA_W-1:0]    read_data,
  output logic                 read_corrected,
  output logic                 read_uncorrectable,
  input  logic                 write_enable,
  input  logic [ADDRESS_W-1:0] write_address,
  input  logic [DATA_W-1:0]    write_data,
  input  ecc_inject_t          inject,
  output logic                 inject_taken
);

  localparam int unsigned CHECK_W = secded_check_bits(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  logic [CHECK_W-1:0] write_check;
  logic [CODE_W-1:0]  write_code;
  logic [CODE_W-1:0]  inject_mask;
  logic [CODE_W-1:0]  ram_read_code;
  logic [CODE_W-1:0]  read_code_q;
  logic               read_issued_q;
  logic               read_data_valid_q;
  logic               decode_corrected;
  logic               decode_uncorrectable;

  cz_secded_encode #(
    .DATA_W(DATA_W)
  ) u_encode (
    .data (write_data),
    .check(write_check)
  );

  // Flip the chosen bits on the next write to this memory
  assign inject_taken = write_enable && inject.armed && inject.memory == MEMORY;

  always_comb begin
    inject_mask = '0;
    for (int unsigned index = 0; index < CODE_W; index++) begin
      inject_mask[index] = inject_taken && (inject.bit_first == CODE_BIT_W'(index) ||
                                            (inject.double_bit && inject.bit_second == CODE_BIT_W'(index)));
    end
  end

  assign write_code = {write_check, write_data} ^ inject_mask;

  cz_ram_1r1w #(
    .WIDTH(CODE_W),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk          (clk),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (ram_read_code),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_code)
  );

  // Register the macro output before the decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      read_data_valid_q <= 1'b0;
    end else begin
      read_issued_q <= read_enable;
      read_data_valid_q <= read_issued_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued_q) begin
      read_code_q <= ram_read_code;
    end
  end

  cz_secded_decode #(
    .DATA_W(DATA_W)
  ) u_decode (
    .data          (read_code_q[DATA_W-1:0]),
    .check         (read_code_q[CODE_W-1:DATA_W]),
    .corrected_data(read_data),
    .corrected     (decode_corrected),
    .uncorrectable (decode_uncorrectable)
  );

  assign read_valid = read_data_valid_q;
  assign read_corrected = read_data_valid_q && decode_corrected;
  assign read_uncorrectable = read_data_valid_q && decode_uncorrectable;

endmodule
