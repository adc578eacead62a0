// Pipelined priority reduction, one compare level per cycle

module cz_priority_tree
  import cz_acl_pkg::*;
#(
  parameter int unsigned INPUTS  = 16,
  // Cycles from input to output; the levels need clog2(INPUTS), the rest is delay
  parameter int unsigned LATENCY = INPUTS > 1 ? $clog2(INPUTS) : 1
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    in_valid,
  input  candidate_t [INPUTS-1:0] in_candidate,
  input  logic       [INPUTS-1:0] in_error,
  output logic                    out_valid,
  output candidate_t              out_candidate,
  output logic                    out_error
);

  localparam int unsigned LEVELS = INPUTS > 1 ? $clog2(INPUTS) : 1;
  localparam int unsigned WIDTH = 1 << LEVELS;
  localparam int unsigned DELAY = LATENCY - LEVELS;

  candidate_t [WIDTH-1:0] padded_candidate;
  logic       [WIDTH-1:0] padded_error;

  // Pad the input to a power of two with empty candidates
  always_comb begin
    for (int unsigned index = 0; index < WIDTH; index++) begin
      padded_candidate[index] = index < INPUTS ? in_candidate[index] : '0;
      padded_error[index] = index < INPUTS ? in_error[index] : 1'b0;
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = WIDTH >> (level + 1);

    candidate_t [2*COUNT-1:0] source_candidate;
    logic       [2*COUNT-1:0] source_error;
    logic                     source_valid;
    candidate_t [  COUNT-1:0] winner;
    logic       [  COUNT-1:0] error_merged;
    candidate_t [  COUNT-1:0] stage_candidate_q;
    logic       [  COUNT-1:0] stage_error_q;
    logic                     stage_valid_q;

    if (level == 0) begin : g_first
      assign source_candidate = padded_candidate;
      assign source_error = padded_error;
      assign source_valid = in_valid;
    end else begin : g_next
      assign source_candidate = g_level[level-1].stage_candidate_q;
      assign source_error = g_level[level-1].stage_error_q;
      assign source_valid = g_level[level-1].stage_valid_q;
    end

    // Compare pairs
    always_comb begin
      for (int unsigned index = 0; index < COUNT; index++) begin
        winner[index] = candidate_wins(source_candidate[2*index+1], source_candidate[2*index]) ?
                        source_candidate[2*index+1] : source_candidate[2*index];
        error_merged[index] = source_error[2*index] || source_error[2*index+1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= source_valid;
      end
    end

    // Register the winners of this level
    always_ff @(posedge clk) begin
      if (source_valid) begin
        stage_candidate_q <= winner;
        stage_error_q <= error_merged;
      end
    end
  end

  // Pad to the requested latency
  if (DELAY > 0) begin : g_delay
    candidate_t [DELAY-1:0] delay_candidate_q;
    logic       [DELAY-1:0] delay_error_q;
    logic       [DELAY-1:0] delay_valid_q;
    candidate_t [DELAY-1:0] delay_candidate_d;
    logic       [DELAY-1:0] delay_error_d;
    logic       [DELAY-1:0] delay_valid_d;

    always_comb begin
      delay_candidate_d[0] = g_level[LEVELS-1].stage_candidate_q[0];
      delay_error_d[0] = g_level[LEVELS-1].stage_error_q[0];
      delay_valid_d[0] = g_level[LEVELS-1].stage_valid_q;
      for (int unsigned index = 1; index < DELAY; index++) begin
        delay_candidate_d[index] = delay_candidate_q[index-1];
        delay_error_d[index] = delay_error_q[index-1];
        delay_valid_d[index] = delay_valid_q[index-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_valid_q <= '0;
      end else begin
        delay_valid_q <= delay_valid_d;
      end
    end

    // Shift each stage only when it carries a lookup
    always_ff @(posedge clk) begin
      for (int unsigned index = 0; index < DELAY; index++) begin
        if (delay_valid_d[index]) begin
          delay_candidate_q[index] <= delay_candidate_d[index];
          delay_error_q[index] <= delay_error_d[index];
        end
      end
    end

    assign out_valid = delay_valid_q[DELAY-1];
    assign out_candidate = delay_candidate_q[DELAY-1];
    assign out_error = delay_error_q[DELAY-1];
  end else begin : g_direct
    assign out_valid = g_level[LEVELS-1].stage_valid_q;
    assign out_candidate = g_level[LEVELS-1].stage_candidate_q[0];
    assign out_error = g_level[LEVELS-1].stage_error_q[0];
  end

endmodule
