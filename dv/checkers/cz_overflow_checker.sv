// Overflow array checker

module cz_overflow_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned OVERFLOW = OVERFLOW_DEFAULT
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic [LANES-1:0]         in_valid_s3,
  input lookup_t [LANES-1:0]      in_lookup_s3,
  input logic [LANES-1:0]         out_valid,
  input candidate_t [LANES-1:0]   out_candidate,
  input logic                     write_valid,
  input logic [ENTRY_W-1:0]       write_entry,
  input logic                     write_pair,
  input logic                     write_word,
  input logic [OVERFLOW-1:0][1:0] visibility
);

  localparam int unsigned OVERFLOW_LATENCY = STAGE_RESOLVE - STAGE_OVERFLOW_COMPARE;

  default clocking @(posedge clk); endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Writes stay inside the array and pairs are aligned. The bound is
  // compared at 32 bits because OVERFLOW 256 does not fit ENTRY_W.
  assert_write_in_range: assert property (
    write_valid |-> 32'(write_entry) < OVERFLOW && (!write_pair || write_entry[0] == 1'b0))
    else $error("overflow write to entry %0d outside the array or misaligned", write_entry);

  // A rule word is written only into free entries. The array builds its
  // candidates from the stored words one cycle after the compare and relies
  // on this.
  assert_word_into_free: assert property (
    write_valid && write_word && 32'(write_entry) < OVERFLOW |->
      visibility[write_entry] == 2'b00 && (!write_pair || visibility[{write_entry[ENTRY_W-1:1], 1'b1}] == 2'b00))
    else $error("overflow rule word written over a visible entry %0d", write_entry);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [OVERFLOW_LATENCY-1:0] expected_valid_q;
    logic [OVERFLOW_LATENCY-1:0] expected_bypass_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_valid_q <= '0;
      end else begin
        expected_valid_q <= {expected_valid_q[OVERFLOW_LATENCY-2:0], in_valid_s3[lane]};
      end
    end

    always_ff @(posedge clk) begin
      expected_bypass_q <= {expected_bypass_q[OVERFLOW_LATENCY-2:0], in_lookup_s3[lane].bypass};
    end

    // Every lookup leaves at the resolve stage, and nothing else does
    assert_latency: assert property (out_valid[lane] == expected_valid_q[OVERFLOW_LATENCY-1])
      else $error("lane %0d overflow result not exactly %0d cycles after stage 3", lane,
                  OVERFLOW_LATENCY);

    assert_bypass_empty: assert property (
      out_valid[lane] && expected_bypass_q[OVERFLOW_LATENCY-1] |-> !out_candidate[lane].valid)
      else $error("lane %0d bypass lookup produced an overflow candidate", lane);

    assert_candidate_known: assert property (out_valid[lane] |-> !$isunknown(out_candidate[lane]))
      else $error("lane %0d overflow candidate unknown", lane);
  end

endmodule

bind cz_overflow_array cz_overflow_checker #(
  .OVERFLOW(OVERFLOW)
) u_overflow_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .in_valid_s3  (in_valid_s3),
  .in_lookup_s3 (in_lookup_s3),
  .out_valid    (out_valid),
  .out_candidate(out_candidate),
  .write_valid  (write_valid),
  .write_entry  (write.entry),
  .write_pair   (write.pair),
  .write_word   (write.word_write),
  .visibility   (visibility)
);
