// Update engine holding FIFO

module cz_update_fifo #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 4,
  localparam int unsigned POINTER_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W   = POINTER_W + 1
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               push,
  input  logic [  WIDTH-1:0] push_data,
  input  logic               pop,
  output logic [  WIDTH-1:0] head_data,
  output logic               empty,
  output logic               full,
  output logic [COUNT_W-1:0] count
);

  // The pointers wrap by overflow, so the depth must fill them exactly
  if (DEPTH < 2 || DEPTH != 2 ** POINTER_W) begin : g_depth_check
    $fatal(1, "cz_update_fifo: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  logic [    DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [POINTER_W-1:0]            head_q;
  logic [POINTER_W-1:0]            tail_q;
  logic [  COUNT_W-1:0]            count_q;

  assign count = count_q;
  assign empty = count_q == '0;
  assign full = count_q == COUNT_W'(DEPTH);
  assign head_data = entry_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store at the tail
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[tail_q] <= push_data;
    end
  end

endmodule
