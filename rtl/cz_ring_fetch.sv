// Command and completion ring manager

module cz_ring_fetch
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic init_done,

  // Ring registers
  input  logic        ring_enable,
  input  logic [63:0] command_base,
  input  logic [ 3:0] command_size,
  input  logic [15:0] command_tail,
  input  logic [63:0] completion_base,
  input  logic [ 3:0] completion_size,
  input  logic [15:0] completion_head,
  input  logic        error_clear,
  output logic [15:0] command_head,
  output logic [15:0] completion_tail,
  output logic        running,
  output logic        stopped,
  output logic [ 3:0] error,
  output logic [63:0] error_address,
  output logic        completion_written,

  // Update engine
  output logic        command_valid,
  output command_t    command,
  input  logic        command_ready,
  input  logic        completion_valid,
  input  completion_t completion,
  output logic        completion_ready,

  // AXI4 manager
  output logic [ 63:0] m_axi_awaddr,
  output logic [  7:0] m_axi_awlen,
  output logic [  2:0] m_axi_awsize,
  output logic [  1:0] m_axi_awburst,
  output logic [  3:0] m_axi_awcache,
  output logic [  2:0] m_axi_awprot,
  output logic         m_axi_awvalid,
  input  logic         m_axi_awready,
  output logic [127:0] m_axi_wdata,
  output logic [ 15:0] m_axi_wstrb,
  output logic         m_axi_wlast,
  output logic         m_axi_wvalid,
  input  logic         m_axi_wready,
  input  logic [  1:0] m_axi_bresp,
  input  logic         m_axi_bvalid,
  output logic         m_axi_bready,
  output logic [ 63:0] m_axi_araddr,
  output logic [  7:0] m_axi_arlen,
  output logic [  2:0] m_axi_arsize,
  output logic [  1:0] m_axi_arburst,
  output logic [  3:0] m_axi_arcache,
  output logic [  2:0] m_axi_arprot,
  output logic         m_axi_arvalid,
  input  logic         m_axi_arready,
  input  logic [127:0] m_axi_rdata,
  input  logic [  1:0] m_axi_rresp,
  input  logic         m_axi_rlast,
  input  logic         m_axi_rvalid,
  output logic         m_axi_rready
);

  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned BEAT_W = 8 * BEAT_BYTES;
  localparam int unsigned BEAT_INDEX_W = $clog2(DESCRIPTOR_BEATS);
  localparam int unsigned DESCRIPTOR_WORDS = DESCRIPTOR_BYTES / 4;
  localparam int unsigned DESCRIPTOR_SHIFT = $clog2(DESCRIPTOR_BYTES);
  localparam int unsigned COMPLETION_SHIFT = $clog2(COMPLETION_BYTES);

  // Descriptor buffer and completion write depth
  localparam int unsigned READS_MAX = 4;
  localparam int unsigned READ_SLOT_W = $clog2(READS_MAX);
  localparam int unsigned READ_COUNT_W = $clog2(READS_MAX + 1);
  localparam int unsigned WRITES_MAX = 4;
  localparam int unsigned WRITE_SLOT_W = $clog2(WRITES_MAX);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES_MAX + 1);

  // Fixed AXI attributes: INCR bursts of full beats, normal non-cacheable
  // non-bufferable, so a completion's B response means the record is in memory
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [3:0] CACHE_NORMAL = 4'b0010;
  localparam logic [2:0] PROT_DATA = 3'b000;

  // Descriptor word offsets
  localparam int unsigned WORD_HEADER = 0;
  localparam int unsigned WORD_RULE = 1;
  localparam int unsigned WORD_ACTION = 2;
  localparam int unsigned WORD_VALUE = 4;
  localparam int unsigned WORD_MASK = 14;
  localparam int unsigned WORD_RULE_END = 24;
  localparam int unsigned WORD_CUT_POSITION = 4;
  localparam int unsigned WORD_CUT_END = WORD_CUT_POSITION + CUT_BITS_MAX / 2;

  typedef logic [DESCRIPTOR_WORDS-1:0][31:0] descriptor_t;

  // Ring offset of a free-running index, masked to 2^size entries
  function automatic logic [15:0] ring_offset(input logic [15:0] index, input logic [3:0] size);
    logic [15:0] mask;
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      mask[bit_index] = bit_index < 32'(size);
    end
    return index & mask;
  endfunction

  // Parse a descriptor; reserved bits depend on the layout of the opcode
  function automatic command_t parse_descriptor(input descriptor_t words, input logic [15:0] ring_index);
    command_t parsed;
    logic     tree_cut;
    logic     reserved;

    parsed.opcode = words[WORD_HEADER][7:0];
    parsed.ring_index = ring_index;
    parsed.rule.profile = words[WORD_HEADER][8];
    parsed.rule.priority_level = words[WORD_HEADER][31:16];
    parsed.rule.rule_id = words[WORD_RULE][RULE_ID_W-1:0];
    parsed.rule.counter_index = words[WORD_RULE][16+:COUNTER_INDEX_W];
    parsed.rule.action = {words[WORD_ACTION+1], words[WORD_ACTION]};
    parsed.rule.value = words[WORD_MASK-1:WORD_VALUE];
    parsed.rule.mask = words[WORD_RULE_END-1:WORD_MASK];
    parsed.cut_tree = words[WORD_RULE][TREE_W-1:0];
    parsed.cut_profile = words[WORD_RULE][8];
    parsed.cut_count = words[WORD_RULE][16+:CUT_COUNT_W];
    for (int unsigned position = 0; position < CUT_BITS_MAX; position++) begin
      parsed.cut_position[position] = words[WORD_CUT_POSITION+position/2][16*(position%2)+:CUT_POSITION_W];
    end

    tree_cut = words[WORD_HEADER][7:0] == OPCODE_TREE_CUT;
    if (tree_cut) begin
      reserved = |words[WORD_HEADER][31:8];
      reserved |= |words[WORD_RULE][7:TREE_W];
      reserved |= |words[WORD_RULE][15:9];
      reserved |= |words[WORD_RULE][31:16+CUT_COUNT_W];
      reserved |= |{words[WORD_ACTION+1], words[WORD_ACTION]};
      for (int unsigned position = 0; position < CUT_BITS_MAX; position++) begin
        reserved |= |words[WORD_CUT_POSITION+position/2][16*(position%2)+CUT_POSITION_W+:16-CUT_POSITION_W];
      end
      for (int unsigned word = WORD_CUT_END; word < DESCRIPTOR_WORDS; word++) begin
        reserved |= |words[word];
      end
    end else begin
      reserved = |words[WORD_HEADER][15:9];
      reserved |= words[WORD_RULE][RULE_ID_W];
      reserved |= |words[WORD_RULE][31:16+COUNTER_INDEX_W];
      for (int unsigned word = WORD_RULE_END; word < DESCRIPTOR_WORDS; word++) begin
        reserved |= |words[word];
      end
    end
    parsed.reserved_nonzero = reserved;
    return parsed;
  endfunction

  // Ports open one cycle after reset
  logic port_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
    end else begin
      port_open_q <= 1'b1;
    end
  end

  // Handshakes
  logic read_beat;
  logic read_last;
  logic read_error;
  logic write_response;
  logic write_error;
  logic command_taken;
  logic completion_taken;

  assign m_axi_rready = port_open_q;
  assign m_axi_bready = port_open_q;
  assign read_beat = m_axi_rvalid && m_axi_rready;
  assign read_last = read_beat && m_axi_rlast;
  assign read_error = read_beat && m_axi_rresp[1];
  assign write_response = m_axi_bvalid && m_axi_bready;
  assign write_error = write_response && m_axi_bresp[1];
  assign command_taken = command_valid && command_ready;
  assign completion_taken = completion_valid && completion_ready;

  // Ring state
  logic                    running_q;
  logic                    command_valid_q;
  logic                    stopped_q;
  logic                    restart_blocked_q;
  logic [             3:0] error_q;
  logic [            63:0] error_address_q;
  logic [READ_COUNT_W-1:0] reads_in_flight_q;
  logic                    start;
  logic                    stop;
  logic [            63:0] read_error_address;
  logic [            63:0] write_error_address;

  // Fetch starts afresh from CMD_HEAD once every earlier burst has drained and
  // the command on offer has been taken. A stop never withdraws that command,
  // so the engine's handshake stays stable and CMD_HEAD counts it.
  // After a bus error the host must clear BUS_ERROR and toggle ring_enable.
  assign start = !running_q && ring_enable && init_done && !stopped_q && !restart_blocked_q &&
                 reads_in_flight_q == '0 && !command_valid_q;
  assign stop = running_q && (!ring_enable || read_error || write_error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      stopped_q <= 1'b0;
      restart_blocked_q <= 1'b0;
      error_q <= '0;
      error_address_q <= '0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
      end else if (stop) begin
        running_q <= 1'b0;
      end

      if (read_error || write_error) begin
        restart_blocked_q <= 1'b1;
      end else if (!ring_enable) begin
        restart_blocked_q <= 1'b0;
      end

      // Keep the response and address of the first error
      if (read_error || write_error) begin
        stopped_q <= 1'b1;
        if (read_error) begin
          error_q[0] <= 1'b1;
        end
        if (write_error) begin
          error_q[1] <= 1'b1;
        end
        if (error_q[1:0] == 2'b00) begin
          error_q[3:2] <= read_error ? m_axi_rresp : m_axi_bresp;
          error_address_q <= read_error ? read_error_address : write_error_address;
        end
      end else if (error_clear) begin
        stopped_q <= 1'b0;
        error_q <= '0;
      end
    end
  end

  assign running = running_q;
  assign stopped = stopped_q;
  assign error = error_q;
  assign error_address = error_address_q;

  // Descriptor read issue
  logic [            15:0]       fetch_index_q;
  logic [READ_COUNT_W-1:0]       descriptors_filled_q;
  logic [ READ_SLOT_W-1:0]       issue_slot_q;
  logic [ READ_SLOT_W-1:0]       fill_slot_q;
  logic [ READ_SLOT_W-1:0]       take_slot_q;
  logic [BEAT_INDEX_W-1:0]       beat_q;
  logic                          read_issue;
  logic                          descriptor_available;
  logic [  READ_COUNT_W:0]       buffer_used;
  logic [            63:0]       read_address;
  logic                          arvalid_q;
  logic [            63:0]       araddr_q;
  logic [   READS_MAX-1:0][15:0] slot_index_q;
  logic [   READS_MAX-1:0][63:0] slot_address_q;

  assign descriptor_available = command_tail != fetch_index_q;
  assign buffer_used = {1'b0, reads_in_flight_q} + {1'b0, descriptors_filled_q};
  assign read_issue = running_q && !stop && descriptor_available &&
                      buffer_used < (READ_COUNT_W + 1)'(READS_MAX) &&
                      (!arvalid_q || m_axi_arready);
  // The register file keeps the base aligned
  assign read_address = command_base +
                        64'({ring_offset(fetch_index_q, command_size), {DESCRIPTOR_SHIFT{1'b0}}});
  assign read_error_address = slot_address_q[fill_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
      fetch_index_q <= '0;
      issue_slot_q <= '0;
    end else begin
      if (start) begin
        fetch_index_q <= command_head;
        issue_slot_q <= '0;
      end else if (read_issue) begin
        fetch_index_q <= fetch_index_q + 16'd1;
        issue_slot_q <= issue_slot_q + 1'b1;
      end
      if (read_issue) begin
        arvalid_q <= 1'b1;
      end else if (m_axi_arready) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      araddr_q <= read_address;
      slot_index_q[issue_slot_q] <= fetch_index_q;
      slot_address_q[issue_slot_q] <= read_address;
    end
  end

  assign m_axi_arvalid = arvalid_q;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = 8'(DESCRIPTOR_BEATS - 1);
  assign m_axi_arsize = SIZE_BEAT;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arcache = CACHE_NORMAL;
  assign m_axi_arprot = PROT_DATA;

  // Descriptor buffer. Data is kept only while the ring runs; bursts that
  // drain after a stop are counted and dropped.
  logic [READS_MAX-1:0][DESCRIPTOR_BEATS-1:0][BEAT_W-1:0] buffer_q;
  logic                                                   descriptor_filled;
  logic                                                   descriptor_load;

  assign descriptor_filled = read_last && running_q && !stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight_q <= '0;
      descriptors_filled_q <= '0;
      fill_slot_q <= '0;
      take_slot_q <= '0;
      beat_q <= '0;
    end else begin
      reads_in_flight_q <= reads_in_flight_q + READ_COUNT_W'(read_issue) - READ_COUNT_W'(read_last);

      if (start || stop) begin
        descriptors_filled_q <= '0;
      end else begin
        descriptors_filled_q <= descriptors_filled_q + READ_COUNT_W'(descriptor_filled) -
                                READ_COUNT_W'(descriptor_load);
      end

      if (start) begin
        fill_slot_q <= '0;
        take_slot_q <= '0;
      end else begin
        if (read_last) begin
          fill_slot_q <= fill_slot_q + 1'b1;
        end
        if (descriptor_load) begin
          take_slot_q <= take_slot_q + 1'b1;
        end
      end

      if (read_last) begin
        beat_q <= '0;
      end else if (read_beat) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  for (genvar slot = 0; slot < READS_MAX; slot++) begin : g_slot
    for (genvar beat = 0; beat < DESCRIPTOR_BEATS; beat++) begin : g_beat
      always_ff @(posedge clk) begin
        if (read_beat && running_q && fill_slot_q == READ_SLOT_W'(slot) && beat_q == BEAT_INDEX_W'(beat)) begin
          buffer_q[slot][beat] <= m_axi_rdata;
        end
      end
    end
  end

  // Command register toward the engine
  command_t        command_q;
  logic     [15:0] command_head_q;

  assign descriptor_load = running_q && !stop && descriptors_filled_q != '0 && (!command_valid_q || command_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
      command_head_q <= '0;
    end else begin
      if (descriptor_load) begin
        command_valid_q <= 1'b1;
      end else if (command_taken) begin
        command_valid_q <= 1'b0;
      end
      if (command_taken) begin
        command_head_q <= command_head_q + 16'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (descriptor_load) begin
      command_q <= parse_descriptor(descriptor_t'(buffer_q[take_slot_q]), slot_index_q[take_slot_q]);
    end
  end

  assign command_valid = command_valid_q;
  assign command = command_q;
  assign command_head = command_head_q;

  // Completion writes
  logic [             15:0]       write_index_q;
  logic [             15:0]       completion_tail_q;
  logic [WRITE_COUNT_W-1:0]       writes_outstanding_q;
  logic                           write_failed_q;
  logic                           write_drain_q;
  logic                           awvalid_q;
  logic                           wvalid_q;
  logic [             63:0]       awaddr_q;
  logic [       BEAT_W-1:0]       wdata_q;
  logic [             15:0]       ring_occupancy;
  logic                           ring_full;
  logic                           write_issue;
  logic                           completion_drop;
  logic                           record_written;
  logic [             63:0]       write_address;
  logic [   WRITES_MAX-1:0][63:0] write_address_q;
  logic [ WRITE_SLOT_W-1:0]       write_push_q;
  logic [ WRITE_SLOT_W-1:0]       write_pop_q;

  // Count issued records against the host's head, so that records still in
  // flight hold their place in the ring
  assign ring_occupancy = write_index_q - completion_head;
  assign ring_full = {1'b0, ring_occupancy} >= (17'd1 << completion_size);

  // After a write error the engine's completions are taken and dropped, so
  // the engine never hangs on a stopped ring
  assign completion_drop = write_failed_q;
  assign write_issue = completion_taken && !completion_drop;
  // Ready comes from flops only, so no port input reaches the engine's
  // completion logic in the same cycle
  assign completion_ready = port_open_q &&
                            (completion_drop ||
                             (!write_drain_q && !ring_full &&
                              writes_outstanding_q < WRITE_COUNT_W'(WRITES_MAX) &&
                              !awvalid_q && !wvalid_q));

  assign write_address = completion_base +
                         64'({ring_offset(write_index_q, completion_size), {COMPLETION_SHIFT{1'b0}}});
  assign write_error_address = write_address_q[write_pop_q];
  assign record_written = write_response && !m_axi_bresp[1] && !write_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      completion_tail_q <= '0;
      writes_outstanding_q <= '0;
      write_failed_q <= 1'b0;
      write_drain_q <= 1'b0;
      awvalid_q <= 1'b0;
      wvalid_q <= 1'b0;
      write_push_q <= '0;
      write_pop_q <= '0;
      completion_written <= 1'b0;
    end else begin
      writes_outstanding_q <= writes_outstanding_q + WRITE_COUNT_W'(write_issue) - WRITE_COUNT_W'(write_response);

      if (write_issue) begin
        awvalid_q <= 1'b1;
        wvalid_q <= 1'b1;
        write_push_q <= write_push_q + 1'b1;
      end else begin
        if (m_axi_awready) begin
          awvalid_q <= 1'b0;
        end
        if (m_axi_wready) begin
          wvalid_q <= 1'b0;
        end
      end

      if (write_response) begin
        write_pop_q <= write_pop_q + 1'b1;
      end

      // Writes resume at CPL_TAIL once the host clears the error
      if (write_error) begin
        write_failed_q <= 1'b1;
      end else if (error_clear && write_failed_q) begin
        write_failed_q <= 1'b0;
        write_index_q <= completion_tail_q;
      end else if (write_issue) begin
        write_index_q <= write_index_q + 16'd1;
      end

      if (write_error) begin
        write_drain_q <= 1'b1;
      end else if (writes_outstanding_q == WRITE_COUNT_W'(write_response)) begin
        write_drain_q <= 1'b0;
      end

      if (record_written) begin
        completion_tail_q <= completion_tail_q + 16'd1;
      end
      completion_written <= record_written;
    end
  end

  always_ff @(posedge clk) begin
    if (write_issue) begin
      awaddr_q <= write_address;
      wdata_q <= completion_pack(completion);
      write_address_q[write_push_q] <= write_address;
    end
  end

  assign completion_tail = completion_tail_q;

  assign m_axi_awvalid = awvalid_q;
  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_NORMAL;
  assign m_axi_awprot = PROT_DATA;
  assign m_axi_wvalid = wvalid_q;
  assign m_axi_wdata = wdata_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = 1'b1;

endmodule
