// Update FIFO checker

module cz_update_fifo_checker #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 4,
  localparam int unsigned POINTER_W = $clog2(DEPTH),
  localparam int unsigned COUNT_W   = POINTER_W + 1
) (
  input logic               clk,
  input logic               rst_n,
  input logic               push,
  input logic [  WIDTH-1:0] push_data,
  input logic               pop,
  input logic [  WIDTH-1:0] head_data,
  input logic               empty,
  input logic               full,
  input logic [COUNT_W-1:0] count
);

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

  // Shadow copy of the entries held, in push order
  logic [DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic [POINTER_W-1:0]        shadow_read_q;
  logic [POINTER_W-1:0]        shadow_write_q;
  logic [  COUNT_W-1:0]        shadow_count_q;

  // Step a shadow pointer, wrapping at the depth
  function automatic logic [POINTER_W-1:0] pointer_next(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q <= '0;
      shadow_write_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (pop) shadow_read_q <= pointer_next(shadow_read_q);
      if (push) shadow_write_q <= pointer_next(shadow_write_q);
      shadow_count_q <= shadow_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) shadow_q[shadow_write_q] <= push_data;
  end

  // Handshake rules of the writer and the reader
  assert_push_not_full: assert property (push |-> !full)
    else $error("update FIFO pushed while full");

  assert_pop_not_empty: assert property (pop |-> !empty)
    else $error("update FIFO popped while empty");

  // Nothing lost, duplicated or reordered
  assert_count: assert property (count == shadow_count_q)
    else $error("update FIFO count %0d with %0d entries pushed and not popped", count, shadow_count_q);

  assert_flags: assert property (empty == (shadow_count_q == '0) && full == (shadow_count_q == COUNT_W'(DEPTH)))
    else $error("update FIFO flags empty %0d full %0d with %0d entries", empty, full, shadow_count_q);

  assert_head_order: assert property (!empty |-> head_data == shadow_q[shadow_read_q])
    else $error("update FIFO head is not the oldest entry pushed and not popped");

endmodule
