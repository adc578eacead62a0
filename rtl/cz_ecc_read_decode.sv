// SECDED read register and decoder

module cz_ecc_read_decode #(
  parameter  int unsigned DATA_W  = 64,
  localparam int unsigned CHECK_W = cz_acl_pkg::secded_check_bits(DATA_W),
  localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
  input  logic              clk,
  input  logic              rst_n,
  input  logic              read,
  input  logic [CODE_W-1:0] ram_read_code,
  output logic              read_valid,
  output logic [DATA_W-1:0] read_data,
  output logic [CHECK_W-1:0] read_check,
  output logic              read_corrected,
  output logic              read_uncorrectable
);

  logic [CODE_W-1:0] read_code_q;
  logic              read_issued_q;
  logic              read_data_valid_q;
  logic              decode_corrected;
  logic              decode_uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued_q <= 1'b0;
      read_data_valid_q <= 1'b0;
    end else begin
      read_issued_q <= read;
      read_data_valid_q <= read_issued_q;
    end
  end

  // Register the macro output before the decode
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
    .corrected_check(read_check),
    .corrected     (decode_corrected),
    .uncorrectable (decode_uncorrectable)
  );

  assign read_valid = read_data_valid_q;
  assign read_corrected = read_data_valid_q && decode_corrected;
  assign read_uncorrectable = read_data_valid_q && decode_uncorrectable;

endmodule
