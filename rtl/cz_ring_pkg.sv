// Ring fetch constants and index functions

package cz_ring_pkg;
  import cz_acl_pkg::RING_INDEX_W;
  import cz_acl_pkg::RING_SIZE_W;

  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned PAGE_BYTES = 4096;

  // Fixed AXI attributes: INCR bursts of full beats, normal non-cacheable
  // non-bufferable, so a completion's B response means the record is in memory
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [3:0] CACHE_NORMAL = 4'b0010;
  localparam logic [2:0] PROT_DATA = 3'b000;

  // Ring offset of a free-running index, masked to 2^size entries
  function automatic logic [RING_INDEX_W-1:0] ring_offset(input logic [RING_INDEX_W-1:0] index,
                                                          input logic [RING_SIZE_W-1:0] size);
    logic [RING_INDEX_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < RING_INDEX_W; bit_index++) begin
      mask[bit_index] = bit_index < 32'(size);
    end
    return index & mask;
  endfunction

  // Entries from a ring offset to the ring end
  function automatic logic [RING_INDEX_W:0] ring_remaining(input logic [RING_INDEX_W-1:0] index,
                                                           input logic [RING_SIZE_W-1:0] size);
    return ((RING_INDEX_W + 1)'(1) << size) - {1'b0, ring_offset(index, size)};
  endfunction

endpackage
