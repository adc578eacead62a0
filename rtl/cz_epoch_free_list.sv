// Action entry free list pointers and prefetch

module cz_epoch_free_list
  import cz_acl_pkg::*;
#(
  parameter  int unsigned ACTION_DEPTH   = ACTION_ENTRIES,
  localparam int unsigned FREE_ADDRESS_W = $clog2(ACTION_DEPTH),
  localparam int unsigned FREE_COUNT_W   = $clog2(ACTION_DEPTH + 1)
) (
  input logic clk,
  input logic rst_n,

  // Every entry is on the list once the sweep has written it
  input logic fill,

  // Returned entries
  input logic                      push,
  input logic [ACTION_INDEX_W-1:0] push_index,

  // Prefetched head for the update engine
  output logic                      free_available,
  output logic [ACTION_INDEX_W-1:0] free_index,
  input  logic                      free_pop,

  // List RAM port, read data two cycles after the read
  output logic                      ram_enable,
  output logic                      ram_write,
  output logic [FREE_ADDRESS_W-1:0] ram_address,
  output logic [ACTION_INDEX_W-1:0] ram_write_data,
  input  logic [ACTION_INDEX_W-1:0] ram_read_data,
  input  logic                      ram_read_uncorrectable
);

  localparam int unsigned PREFETCH_DEPTH = FREE_LIST_READ_AHEAD;
  localparam int unsigned PREFETCH_POINTER_W = $clog2(PREFETCH_DEPTH);
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam logic [FREE_ADDRESS_W-1:0] LAST_ADDRESS = FREE_ADDRESS_W'(ACTION_DEPTH - 1);

  // Check that the read-ahead buffer wraps with its pointers
  if (PREFETCH_DEPTH < 2 || PREFETCH_DEPTH != 1 << PREFETCH_POINTER_W) begin : g_prefetch_depth
    $error("FREE_LIST_READ_AHEAD must be a power of two from 2");
  end

  logic                                              filled_q;
  logic [    FREE_ADDRESS_W-1:0]                     head_q;
  logic [    FREE_ADDRESS_W-1:0]                     tail_q;
  logic [      FREE_COUNT_W-1:0]                     stored_q;
  logic [                   1:0]                     read_pending_q;
  logic                                              read_issue;
  logic [  PREFETCH_COUNT_W-1:0]                     reads_outstanding;

  logic [    PREFETCH_DEPTH-1:0][ACTION_INDEX_W-1:0] prefetch_q;
  logic [PREFETCH_POINTER_W-1:0]                     prefetch_head_q;
  logic [PREFETCH_POINTER_W-1:0]                     prefetch_tail_q;
  logic [  PREFETCH_COUNT_W-1:0]                     prefetch_used_q;
  logic                                              prefetch_push;
  logic                                              prefetch_pop;

  // Returns win the port; prefetch reads wait a cycle
  assign reads_outstanding = PREFETCH_COUNT_W'(read_pending_q[0]) + PREFETCH_COUNT_W'(read_pending_q[1]);
  assign read_issue = filled_q && !push && stored_q != '0 &&
                      prefetch_used_q + reads_outstanding < PREFETCH_COUNT_W'(PREFETCH_DEPTH);

  assign ram_enable = push || read_issue;
  assign ram_write = push;
  assign ram_address = push ? tail_q : head_q;
  assign ram_write_data = push_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= 1'b0;
      head_q <= '0;
      tail_q <= '0;
      stored_q <= '0;
      read_pending_q <= '0;
    end else begin
      if (fill && !filled_q) begin
        filled_q <= 1'b1;
        head_q <= '0;
        tail_q <= '0;
        stored_q <= FREE_COUNT_W'(ACTION_DEPTH);
      end else begin
        if (push) begin
          tail_q <= tail_q == LAST_ADDRESS ? '0 : tail_q + 1'b1;
        end
        if (read_issue) begin
          head_q <= head_q == LAST_ADDRESS ? '0 : head_q + 1'b1;
        end
        stored_q <= stored_q + FREE_COUNT_W'(push) - FREE_COUNT_W'(read_issue);
      end
      read_pending_q <= {read_pending_q[0], read_issue};
    end
  end

  // An index that arrives uncorrectable is dropped; the fatal flag stops the engine.
  assign prefetch_push = read_pending_q[1] && !ram_read_uncorrectable;
  assign prefetch_pop = free_pop && prefetch_used_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_head_q <= '0;
      prefetch_tail_q <= '0;
      prefetch_used_q <= '0;
    end else begin
      if (prefetch_push) begin
        prefetch_tail_q <= prefetch_tail_q + 1'b1;
      end
      if (prefetch_pop) begin
        prefetch_head_q <= prefetch_head_q + 1'b1;
      end
      prefetch_used_q <= prefetch_used_q + PREFETCH_COUNT_W'(prefetch_push) - PREFETCH_COUNT_W'(prefetch_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_push) begin
      prefetch_q[prefetch_tail_q] <= ram_read_data;
    end
  end

  assign free_available = prefetch_used_q != '0;
  assign free_index = prefetch_q[prefetch_head_q];

endmodule
