// Overflow array proof

module cz_overflow_formal
  import cz_acl_pkg::*;
#(
  parameter int unsigned OVERFLOW = 32
) (
  input logic clk,
  input logic rst_n,

  input logic    [LANES-1:0] in_valid_s3,
  input lookup_t [LANES-1:0] in_lookup_s3,

  input logic            write_valid,
  input overflow_write_t write
);

  localparam int unsigned OVERFLOW_LATENCY = STAGE_RESOLVE - STAGE_OVERFLOW_COMPARE;

  logic       [LANES-1:0]         out_valid;
  candidate_t [LANES-1:0]         out_candidate;
  logic       [OVERFLOW-1:0][1:0] visibility;

  cz_overflow_array #(
    .OVERFLOW(OVERFLOW)
  ) u_overflow (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid_s3  (in_valid_s3),
    .in_lookup_s3 (in_lookup_s3),
    .out_valid    (out_valid),
    .out_candidate(out_candidate),
    .write_valid  (write_valid),
    .write        (write),
    .visibility   (visibility)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Writers stay inside the array and align pairs
  always_comb begin
    if (write_valid) begin
      assume (write.entry < ENTRY_W'(OVERFLOW));
      assume (!write.pair || !write.entry[0]);
    end
  end

  // Reference visibility bits, written only by entry writes
  logic [OVERFLOW-1:0][1:0] visibility_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visibility_q <= '0;
    end else if (write_valid) begin
      visibility_q[write.entry] <= write.visibility_low;
      if (write.pair) visibility_q[write.entry+1] <= write.visibility_high;
    end
  end

  // Record each lookup until its candidate is due
  logic [LANES-1:0][OVERFLOW_LATENCY-1:0] expected_valid_q;
  logic [LANES-1:0][OVERFLOW_LATENCY-1:0] expected_bypass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        expected_valid_q[lane] <= {expected_valid_q[lane], in_valid_s3[lane]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      expected_bypass_q[lane] <= {expected_bypass_q[lane], in_lookup_s3[lane].bypass};
    end
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
      assert (visibility == visibility_q);
      for (int lane = 0; lane < LANES; lane++) begin
        assert (out_valid[lane] == expected_valid_q[lane][OVERFLOW_LATENCY-1]);
        assert (!out_valid[lane] || !expected_bypass_q[lane][OVERFLOW_LATENCY-1] || !out_candidate[lane].valid);
      end
    end
  end

endmodule
