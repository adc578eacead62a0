// Lane write queue checker

module cz_write_queue_checker #(
  parameter int unsigned WIDTH = 32
) (
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             full,
  input logic             empty,
  input logic             pop,
  input logic [WIDTH-1:0] head_data
);

  // The queue's depth is not visible at its ports, so the shadow copy is
  // sized well past any lane queue and a fill beyond it is an error.
  localparam int unsigned SHADOW_DEPTH = 64;
  localparam int unsigned POINTER_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned COUNT_W = POINTER_W + 1;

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
  logic [SHADOW_DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic [   POINTER_W-1:0]            shadow_read_q;
  logic [   POINTER_W-1:0]            shadow_write_q;
  logic [     COUNT_W-1:0]            shadow_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q <= '0;
      shadow_write_q <= '0;
      shadow_count_q <= '0;
    end else begin
      shadow_read_q <= shadow_read_q + POINTER_W'(pop);
      shadow_write_q <= shadow_write_q + POINTER_W'(push);
      shadow_count_q <= shadow_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) shadow_q[shadow_write_q] <= push_data;
  end

  // Handshake rules of the pushers and the lanes
  assert_push_not_full: assert property (push |-> !full)
    else $error("write queue pushed while full");

  assert_pop_not_empty: assert property (pop |-> !empty)
    else $error("write queue popped while empty");

  // Nothing lost, duplicated or reordered
  assert_empty_count: assert property (empty == (shadow_count_q == '0))
    else $error("write queue empty flag %0d with %0d entries pushed and not popped", empty, shadow_count_q);

  assert_full_holds: assert property (full |-> shadow_count_q != '0)
    else $error("write queue full with no entry held");

  assert_shadow_room: assert property (shadow_count_q < COUNT_W'(SHADOW_DEPTH))
    else $error("write queue holds %0d entries without reporting full", shadow_count_q);

  assert_head_order: assert property (!empty |-> head_data == shadow_q[shadow_read_q])
    else $error("write queue head is not the oldest entry pushed and not popped");

endmodule
