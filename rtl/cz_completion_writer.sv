// Completion writer of the ring fetch

module cz_completion_writer
  import cz_acl_pkg::*;
  import cz_ring_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Ring registers
  input  logic [RING_ADDRESS_W-1:0] completion_base,
  input  logic [   RING_SIZE_W-1:0] completion_size,
  input  logic [  RING_INDEX_W-1:0] completion_head,
  input  logic                      error_clear,
  output logic [  RING_INDEX_W-1:0] completion_tail,
  output logic                      completion_written,

  // Address of the burst waiting for the next response, for BUS_ERROR_ADDR,
  // and the B channel as the reader sees it, without the drain after an error
  output logic [RING_ADDRESS_W-1:0] write_error_address,
  output logic                      reader_bvalid,

  // Update engine
  input  logic        completion_valid,
  input  completion_t completion,
  output logic        completion_ready,

  // AXI4 manager, write channels
  output logic [RING_ADDRESS_W-1:0] m_axi_awaddr,
  output logic [               7:0] m_axi_awlen,
  output logic [               2:0] m_axi_awsize,
  output logic [               1:0] m_axi_awburst,
  output logic [               3:0] m_axi_awcache,
  output logic [               2:0] m_axi_awprot,
  output logic                      m_axi_awvalid,
  input  logic                      m_axi_awready,
  output logic [        BEAT_W-1:0] m_axi_wdata,
  output logic [    BEAT_BYTES-1:0] m_axi_wstrb,
  output logic                      m_axi_wlast,
  output logic                      m_axi_wvalid,
  input  logic                      m_axi_wready,
  input  logic [               1:0] m_axi_bresp,
  input  logic                      m_axi_bvalid,
  output logic                      m_axi_bready
);

  localparam int unsigned COMPLETION_SHIFT = $clog2(COMPLETION_BYTES);
  localparam int unsigned PAGE_RECORDS = PAGE_BYTES / COMPLETION_BYTES;
  localparam int unsigned PAGE_OFFSET_W = $clog2(PAGE_RECORDS);
  localparam int unsigned PAGE_COUNT_W = PAGE_OFFSET_W + 1;

  // Completion write limits, in records and bursts
  localparam int unsigned BURST_RECORDS = 8;
  localparam int unsigned RECORD_BUFFER = 16;
  localparam int unsigned WRITE_BURSTS = 8;
  localparam int unsigned BURST_RECORDS_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_BUFFER + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITE_BURSTS + 1);

  localparam int unsigned AXI_BEATS_MAX = 2 ** $bits(m_axi_awlen);

  // Check the limits against each other and the AXI length field. Half the
  // bursts must leave room for at least one, or a short burst never goes out.
  if (BURST_RECORDS > RECORD_BUFFER || WRITE_BURSTS < 2) begin : g_write_limits
    $error("a write burst must fit the record buffer, and at least two bursts must be open");
  end
  if (BURST_RECORDS > PAGE_RECORDS || BURST_RECORDS > AXI_BEATS_MAX) begin : g_burst_length
    $error("a write burst must fit one page and one AXI burst");
  end

  typedef struct packed {
    logic [RING_ADDRESS_W-1:0]  address;
    logic [BURST_RECORDS_W-1:0] records;
  } write_burst_t;

  // Ports open one cycle after reset
  logic port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // Handshakes. Write responses are always taken, so B is never held back.
  logic write_response;
  logic write_error;
  logic write_drain_q;
  logic completion_taken;

  assign m_axi_bready = port_open_q;
  assign write_response = m_axi_bvalid && m_axi_bready;

  // Ignore the error responses of the bursts drained after a write error. The
  // host may restart the ring before the drain ends, and a late error would
  // then stop it again and drop the completions of the restarted ring.
  assign write_error = write_response && m_axi_bresp[1] && !write_drain_q;
  assign completion_taken = completion_valid && completion_ready;

  // Completion ring space. Records taken count against the host's head, so
  // records still buffered or in flight hold their place in the ring.
  logic [RING_INDEX_W-1:0] take_index_q;
  logic [RING_INDEX_W-1:0] take_index_next;
  logic [RING_INDEX_W-1:0] ring_occupancy_next;
  logic                    ring_full_q;
  logic [RING_INDEX_W-1:0] completion_tail_q;
  logic                    write_failed_q;
  logic                    completion_drop;
  logic                    record_push;
  logic                    records_full;

  // After a write error the engine's completions are taken and dropped, so
  // the engine never hangs on a stopped ring
  assign completion_drop = write_failed_q;
  assign record_push = completion_taken && !completion_drop;
  // Ready comes from flops only, so no port input reaches the engine's
  // completion logic in the same cycle
  assign completion_ready = port_open_q && (completion_drop || (!write_drain_q && !ring_full_q && !records_full));

  // Next take index, back at CPL_TAIL once the host clears a write error
  always_comb begin
    take_index_next = take_index_q;
    if (!write_error) begin
      if (error_clear && write_failed_q) begin
        take_index_next = completion_tail_q;
      end else if (record_push) begin
        take_index_next = take_index_q + RING_INDEX_W'(1);
      end
    end
  end

  // Register the full flag from the next take index and the host's head of
  // this cycle. A head that moves on meanwhile only frees space, so the flag
  // clears at worst one cycle late and never lets a record too many in.
  assign ring_occupancy_next = take_index_next - completion_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_index_q <= '0;
      ring_full_q <= 1'b0;
    end else begin
      take_index_q <= take_index_next;
      ring_full_q <= {1'b0, ring_occupancy_next} >= ((RING_INDEX_W + 1)'(1) << completion_size);
    end
  end

  // Record buffer
  logic                      record_pop;
  logic                      records_empty;
  logic [RECORD_COUNT_W-1:0] records_count;
  logic [        BEAT_W-1:0] record_head;

  cz_update_fifo #(
    .WIDTH(BEAT_W),
    .DEPTH(RECORD_BUFFER)
  ) u_record_buffer (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (record_push),
    .push_data(completion_pack(completion)),
    .pop      (record_pop),
    .head_data(record_head),
    .empty    (records_empty),
    .full     (records_full),
    .count    (records_count)
  );

  // Limit each write burst by the records buffered, the ring end, the 4 KB
  // page and the burst length
  logic [   RING_INDEX_W-1:0] write_index_q;
  logic [ RING_ADDRESS_W-1:0] write_address;
  logic [     RING_INDEX_W:0] records_to_end;
  logic [   PAGE_COUNT_W-1:0] records_to_page;
  logic [BURST_RECORDS_W-1:0] write_records;

  assign write_address = completion_base +
                         RING_ADDRESS_W'({ring_offset(write_index_q, completion_size), {COMPLETION_SHIFT{1'b0}}});
  assign records_to_end = ring_remaining(write_index_q, completion_size);
  assign records_to_page = PAGE_COUNT_W'(PAGE_RECORDS) - PAGE_COUNT_W'(write_address[COMPLETION_SHIFT+:PAGE_OFFSET_W]);

  always_comb begin
    write_records = BURST_RECORDS_W'(BURST_RECORDS);
    if (records_count < RECORD_COUNT_W'(BURST_RECORDS)) begin
      write_records = BURST_RECORDS_W'(records_count);
    end
    if (records_to_end < (RING_INDEX_W + 1)'(write_records)) begin
      write_records = BURST_RECORDS_W'(records_to_end);
    end
    if (records_to_page < PAGE_COUNT_W'(write_records)) begin
      write_records = BURST_RECORDS_W'(records_to_page);
    end
  end

  // Issue a write burst of every record buffered, up to the limits, once
  // the previous burst's data has gone. Records coalesce while responses are
  // slow, so the bursts grow with the latency.
  logic                               write_issue;
  logic                               awvalid_q;
  logic         [ RING_ADDRESS_W-1:0] awaddr_q;
  logic         [                7:0] awlen_q;
  logic                               wvalid_q;
  logic         [BURST_RECORDS_W-1:0] beats_left_q;
  logic                               write_beat;
  logic                               write_bursts_full;
  logic                               write_bursts_empty;
  logic         [  WRITE_COUNT_W-1:0] write_bursts_count;
  write_burst_t                       write_burst_issued;
  write_burst_t                       write_burst_head;
  logic                               record_written;

  // Once half the bursts are out, send only bursts that cannot grow. Single
  // records would otherwise take every burst and fill the record buffer
  // within one long write latency, stalling the engine.
  logic                               write_burst_whole;
  logic                               write_burst_room;

  assign write_burst_whole = write_records == BURST_RECORDS_W'(BURST_RECORDS) ||
                             RECORD_COUNT_W'(write_records) != records_count;
  assign write_burst_room = write_bursts_count < WRITE_COUNT_W'(WRITE_BURSTS / 2) || write_burst_whole;

  assign write_issue = port_open_q && !write_failed_q && !write_drain_q && !records_empty &&
                       !write_bursts_full && write_burst_room && !wvalid_q && (!awvalid_q || m_axi_awready);
  assign write_beat = wvalid_q && m_axi_wready;

  // Discard the buffered records after a write error, outside a burst
  assign record_pop = write_beat || ((write_failed_q || write_drain_q) && !wvalid_q && !records_empty);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q <= 1'b0;
      beats_left_q <= '0;
    end else begin
      if (write_issue) begin
        awvalid_q <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end

      if (write_issue) begin
        wvalid_q <= 1'b1;
        beats_left_q <= write_records;
      end else if (write_beat) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == BURST_RECORDS_W'(1)) begin
          wvalid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_issue) begin
      awaddr_q <= write_address;
      awlen_q <= 8'(write_records - 1'b1);
    end
  end

  // Bursts waiting for their write response
  assign write_burst_issued.address = write_address;
  assign write_burst_issued.records = write_records;
  assign write_error_address = write_burst_head.address;
  assign record_written = write_response && !m_axi_bresp[1] && !write_drain_q;

  cz_update_fifo #(
    .WIDTH($bits(write_burst_t)),
    .DEPTH(WRITE_BURSTS)
  ) u_write_bursts (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (write_issue),
    .push_data(write_burst_issued),
    .pop      (write_response),
    .head_data(write_burst_head),
    .empty    (write_bursts_empty),
    .full     (write_bursts_full),
    .count    (write_bursts_count)
  );

  // Ring indices and error recovery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      completion_tail_q <= '0;
      write_failed_q <= 1'b0;
      write_drain_q <= 1'b0;
      completion_written <= 1'b0;
    end else begin
      // Writes resume at CPL_TAIL once the host clears the error
      if (write_error) begin
        write_failed_q <= 1'b1;
      end else if (error_clear && write_failed_q) begin
        write_failed_q <= 1'b0;
        write_index_q <= completion_tail_q;
      end else if (write_issue) begin
        write_index_q <= write_index_q + RING_INDEX_W'(write_records);
      end

      // The drain ends once every burst has answered and no record is left
      if (write_error) begin
        write_drain_q <= 1'b1;
      end else if (write_bursts_empty && !wvalid_q && records_empty) begin
        write_drain_q <= 1'b0;
      end

      if (record_written) begin
        completion_tail_q <= completion_tail_q + RING_INDEX_W'(write_burst_head.records);
      end
      completion_written <= record_written;
    end
  end

  assign completion_tail = completion_tail_q;
  assign reader_bvalid = m_axi_bvalid && !write_drain_q;

  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = awlen_q;
  assign m_axi_awsize = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot = PROT_DATA;
  assign m_axi_wvalid = wvalid_q;
  assign m_axi_wdata = record_head;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = beats_left_q == BURST_RECORDS_W'(1);

  // The descriptor reader keeps the response code for BUS_ERROR
  logic unused_response;

  assign unused_response = m_axi_bresp[0];

endmodule
