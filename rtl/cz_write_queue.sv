// Lane write queue

module cz_write_queue
  import cz_acl_pkg::*;
#(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = WRITE_QUEUE_DEPTH,
  localparam int unsigned POINTER_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W   = POINTER_W + 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  output logic             full,
  output logic             empty,
  input  logic             pop,
  output logic [WIDTH-1:0] head_data
);

  // The pointers wrap by overflow, so the depth must fill them exactly
  if (DEPTH < 2 || DEPTH != 2 ** POINTER_W) begin : g_depth_check
    $fatal(1, "cz_write_queue: DEPTH %0d is not a power of two of at least 2", DEPTH);
  end

  logic [    DEPTH-1:0][WIDTH-1:0] entry_q;
  logic [  COUNT_W-1:0]            count_q;
  logic [POINTER_W-1:0]            head_q;
  logic [POINTER_W-1:0]            tail;

  assign full = count_q == COUNT_W'(DEPTH);
  assign empty = count_q == '0;
  assign tail = head_q + count_q[POINTER_W-1:0];
  assign head_data = entry_q[head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // Store at the tail
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[tail] <= push_data;
    end
  end

endmodule
