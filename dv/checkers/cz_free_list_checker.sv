// Action free list checker

module cz_free_list_checker
  import cz_acl_pkg::*;
#(
  parameter  int unsigned ACTION_DEPTH     = ACTION_ENTRIES,
  localparam int unsigned FREE_COUNT_W     = $clog2(ACTION_DEPTH + 1),
  localparam int unsigned PREFETCH_COUNT_W = $clog2(FREE_LIST_READ_AHEAD + 1)
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        fill,
  input logic                        filled,
  input logic                        push,
  input logic [ACTION_INDEX_W-1:0]   push_index,
  input logic                        prefetch_pop,
  input logic [ACTION_INDEX_W-1:0]   free_index,
  input logic                        dropped,
  input logic [FREE_COUNT_W-1:0]     stored,
  input logic [1:0]                  read_pending,
  input logic [PREFETCH_COUNT_W-1:0] prefetch_used
);

  default clocking @(posedge clk); endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // Entries on the list: every entry from fill, cleared when handed out and
  // set again when returned
  logic                    listed_q       [ACTION_DEPTH];
  int unsigned             listed_count_q;
  int unsigned             dropped_count_q;
  longint unsigned         handed_out;
  longint unsigned         returned;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < ACTION_DEPTH; index++) listed_q[index] <= 1'b0;
      listed_count_q <= 0;
      dropped_count_q <= 0;
      handed_out <= 0;
      returned <= 0;
    end else if (fill && !filled) begin
      for (int unsigned index = 0; index < ACTION_DEPTH; index++) listed_q[index] <= 1'b1;
      listed_count_q <= ACTION_DEPTH;
    end else begin
      if (prefetch_pop && 32'(free_index) < ACTION_DEPTH) listed_q[free_index] <= 1'b0;
      if (push && 32'(push_index) < ACTION_DEPTH) listed_q[push_index] <= 1'b1;
      listed_count_q <= listed_count_q + 32'(push) - 32'(prefetch_pop);
      dropped_count_q <= dropped_count_q + 32'(dropped);
      handed_out <= handed_out + 64'(prefetch_pop);
      returned <= returned + 64'(push);
    end
  end

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Each entry is on the list at most once
  assert_handed_out_listed: assert property (
    prefetch_pop |-> 32'(free_index) < ACTION_DEPTH && listed_q[free_index])
    else $error("free entry %0d handed out while not on the list", free_index);

  assert_returned_not_listed: assert property (
    push |-> filled && 32'(push_index) < ACTION_DEPTH && !listed_q[push_index])
    else $error("entry %0d returned while already on the list", push_index);

  // The list RAM, the reads in flight and the prefetch buffer hold exactly
  // the listed entries, less those read with an uncorrectable error. A
  // dropped entry stays listed here, because its index is not known.
  assert_listed_count: assert property (
    filled |->
    32'(stored) + 32'(read_pending[0]) + 32'(read_pending[1]) + 32'(prefetch_used) + dropped_count_q ==
    listed_count_q)
    else $error("free list holds %0d entries and dropped %0d, %0d are listed", 32'(stored) +
                32'(read_pending[0]) + 32'(read_pending[1]) + 32'(prefetch_used), dropped_count_q,
                listed_count_q);

  // Copy the hand-outs since the last reset for the tests
  initial cz_checker_stats_pkg::free_list_bound = 1'b1;

  always @(posedge clk) cz_checker_stats_pkg::free_list_handed_out = handed_out;

  // Report the traffic the list carried since the last reset
  final $display("free list checker: %0d entries handed out and %0d returned", handed_out, returned);

endmodule
