// Ring fetch memory port proof

// Unit internals read by the induction helpers
`define CZ_RING_READER u_fetch.u_reader
`define CZ_RING_WRITER u_fetch.u_writer
`define CZ_RING_BUFFER u_fetch.u_reader.u_descriptor_buffer

module cz_ring_fetch_formal
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Host registers
  input logic        init_done,
  input logic        ring_enable,
  input logic [11:0] command_base_offset,
  input logic [ 3:0] command_size,
  input logic [15:0] command_tail,
  input logic [11:0] completion_base_offset,
  input logic [ 3:0] completion_size,
  input logic [15:0] completion_head,
  input logic        error_clear,

  // Update engine
  input logic        command_ready,
  input logic        completion_valid,
  input completion_t completion,

  // Memory fabric
  input logic         m_axi_awready,
  input logic         m_axi_wready,
  input logic [  1:0] m_axi_bresp,
  input logic         m_axi_bvalid,
  input logic         m_axi_arready,
  input logic [127:0] m_axi_rdata,
  input logic [  1:0] m_axi_rresp,
  input logic         m_axi_rlast,
  input logic         m_axi_rvalid,

  // Descriptor buffer error injection
  input ecc_inject_t inject,

  // Followed ring slot and record
  input logic [14:0] tracked_slot,
  input logic [15:0] slot_value,
  input logic        pick
);

  // Memory port limits, interface specification section Memory port
  localparam int unsigned BURST_DESCRIPTORS_MAX = 4;
  localparam int unsigned DESCRIPTORS_OPEN_MAX = 32;
  localparam int unsigned BURST_RECORDS_MAX = 8;
  localparam int unsigned WRITES_OPEN_MAX = 8;

  // Records the block can hold, interface specification section Completion ring
  localparam int unsigned RECORDS_HELD_MAX = 16;

  // Descriptors the block can hold, interface specification section Command ring
  localparam int unsigned DESCRIPTORS_HELD_MAX = 128;

  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned WRITE_POINTER_W = $clog2(WRITES_OPEN_MAX);
  localparam int unsigned OPEN_W = 8;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Ring bases sit at any aligned offset in one page, with fixed high bits
  // so the address adders fold to constants above bit 11
  localparam logic [51:0] COMMAND_PAGE = 52'h0_0012_3400_0000 >> 12;
  localparam logic [51:0] COMPLETION_PAGE = 52'h0_0056_7800_0000 >> 12;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));

  // Descriptor bits followed: the opcode in beat 0 and the low byte of
  // word 23 in beat 5, the last beat the block keeps
  localparam int unsigned FOLLOW_LATE_BEAT = 5;
  localparam int unsigned FOLLOW_LATE_BIT = 96;
  localparam int unsigned FOLLOW_MASK_BIT = 288;

  logic [63:0] command_base;
  logic [63:0] completion_base;

  assign command_base = {COMMAND_PAGE, command_base_offset};
  assign completion_base = {COMPLETION_PAGE, completion_base_offset};

  logic             command_valid;
  command_t         command;
  logic     [ 15:0] command_head;
  logic     [ 15:0] completion_tail;
  logic             completion_ready;
  logic             running;
  logic             stopped;
  logic     [  3:0] error;
  logic     [ 63:0] error_address;
  logic             completion_written;

  logic     [ 63:0] m_axi_awaddr;
  logic     [  7:0] m_axi_awlen;
  logic     [  2:0] m_axi_awsize;
  logic     [  1:0] m_axi_awburst;
  logic     [  3:0] m_axi_awcache;
  logic     [  2:0] m_axi_awprot;
  logic             m_axi_awvalid;
  logic     [127:0] m_axi_wdata;
  logic     [ 15:0] m_axi_wstrb;
  logic             m_axi_wlast;
  logic             m_axi_wvalid;
  logic             m_axi_bready;
  logic     [ 63:0] m_axi_araddr;
  logic     [  7:0] m_axi_arlen;
  logic     [  2:0] m_axi_arsize;
  logic     [  1:0] m_axi_arburst;
  logic     [  3:0] m_axi_arcache;
  logic     [  2:0] m_axi_arprot;
  logic             m_axi_arvalid;
  logic             m_axi_rready;

  cz_ring_fetch u_fetch (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .ring_enable       (ring_enable),
    .command_base      (command_base),
    .command_size      (command_size),
    .command_tail      (command_tail),
    .completion_base   (completion_base),
    .completion_size   (completion_size),
    .completion_head   (completion_head),
    .error_clear       (error_clear),
    .command_head      (command_head),
    .completion_tail   (completion_tail),
    .running           (running),
    .stopped           (stopped),
    .error             (error),
    .error_address     (error_address),
    .completion_written(completion_written),
    .command_valid     (command_valid),
    .command           (command),
    .command_ready     (command_ready),
    .completion_valid  (completion_valid),
    .completion        (completion),
    .completion_ready  (completion_ready),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_awsize      (m_axi_awsize),
    .m_axi_awburst     (m_axi_awburst),
    .m_axi_awcache     (m_axi_awcache),
    .m_axi_awprot      (m_axi_awprot),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_arsize      (m_axi_arsize),
    .m_axi_arburst     (m_axi_arburst),
    .m_axi_arcache     (m_axi_arcache),
    .m_axi_arprot      (m_axi_arprot),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rdata       (m_axi_rdata),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .inject            (inject),
    .inject_taken      (),
    .ecc_event         ()
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Ring sizes as masks
  logic [15:0] command_mask;
  logic [15:0] completion_mask;
  logic [16:0] command_entries;
  logic [16:0] completion_entries;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      command_mask[bit_index] = bit_index < 32'(command_size);
      completion_mask[bit_index] = bit_index < 32'(completion_size);
    end
  end

  assign command_entries = 17'd1 << command_size;
  assign completion_entries = 17'd1 << completion_size;

  // Ring distance of two free-running indices
  function automatic logic [16:0] distance(input logic [15:0] from, input logic [15:0] to);
    return {1'b0, to - from};
  endfunction

  // Keep the ring layout fixed for the whole proof. The register block
  // ignores base and size writes while the ring is enabled.
  logic [63:0] command_base_q;
  logic [ 3:0] command_size_q;
  logic [63:0] completion_base_q;
  logic [ 3:0] completion_size_q;
  logic [14:0] tracked_slot_q;

  always_ff @(posedge clk) begin
    command_base_q <= command_base;
    command_size_q <= command_size;
    completion_base_q <= completion_base;
    completion_size_q <= completion_size;
    tracked_slot_q <= tracked_slot;
  end

  always_comb begin
    if (!first_q) begin
      assume (command_base == command_base_q);
      assume (command_size == command_size_q);
      assume (completion_base == completion_base_q);
      assume (completion_size == completion_size_q);
      assume (tracked_slot == tracked_slot_q);
    end
    assume (command_size != '0);
    assume (completion_size != '0);
    assume (command_base[$clog2(DESCRIPTOR_BYTES)-1:0] == '0);
    assume (completion_base[$clog2(COMPLETION_BYTES)-1:0] == '0);
    assume ((16'(tracked_slot) & ~command_mask) == '0);
  end

  // Host: the tail only moves forward and never more than a ring ahead of
  // the head, the completion head only moves forward up to CPL_TAIL, and
  // init_done stays set
  logic [15:0] command_tail_q;
  logic [15:0] completion_head_q;
  logic        init_done_q;
  logic        reset_q;

  always_ff @(posedge clk) begin
    command_tail_q <= command_tail;
    completion_head_q <= completion_head;
    init_done_q <= init_done;
    reset_q <= !rst_n;
  end

  always_comb begin
    assume (distance(command_head, command_tail) <= command_entries);
    assume (distance(completion_head, completion_tail) <= completion_entries);
    if (rst_n && !first_q && !reset_q) begin
      assume (command_tail - command_head >= command_tail_q - command_head);
      assume (completion_head - completion_head_q <= completion_tail - completion_head_q);
      assume (!init_done_q || init_done);
    end
  end

  // Engine: a completion stays offered with its data until it is taken
  logic        completion_waiting_q;
  completion_t completion_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_waiting_q <= 1'b0;
    end else begin
      completion_waiting_q <= completion_valid && !completion_ready;
    end
  end

  always_ff @(posedge clk) completion_q <= completion;

  always_comb begin
    if (rst_n && completion_waiting_q) begin
      assume (completion_valid);
      assume (completion == completion_q);
    end
  end

  // Handshakes
  logic ar_taken;
  logic r_taken;
  logic aw_taken;
  logic w_taken;
  logic w_last_taken;
  logic b_taken;
  logic b_error;
  logic command_taken;
  logic completion_taken;

  assign ar_taken = m_axi_arvalid && m_axi_arready;
  assign r_taken = m_axi_rvalid && m_axi_rready;
  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign w_taken = m_axi_wvalid && m_axi_wready;
  assign w_last_taken = w_taken && m_axi_wlast;
  assign b_taken = m_axi_bvalid && m_axi_bready;
  assign b_error = b_taken && m_axi_bresp[1];
  assign command_taken = command_valid && command_ready;
  assign completion_taken = completion_valid && completion_ready;

  // Request valids that rise in this cycle
  logic ar_waiting_q;
  logic aw_waiting_q;
  logic ar_new;
  logic aw_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid && !m_axi_arready;
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign ar_new = m_axi_arvalid && !ar_waiting_q;
  assign aw_new = m_axi_awvalid && !aw_waiting_q;

  // A ring slot belongs to the block while a waiting index maps to it. The
  // host rewrites a slot only while it does not.
  function automatic logic command_slot_owned(input logic [15:0] slot, input logic [15:0] head, input logic [15:0] tail,
                                              input logic [15:0] mask);
    return ((slot - head) & mask) < tail - head;
  endfunction

  // Read bursts: the first descriptor's slot and the followed slot's place
  logic [                     15:0] read_first_slot;
  logic [                     15:0] read_tracked_distance;
  logic [                      2:0] read_descriptors;
  logic [                     64:0] read_end;
  logic [BURST_DESCRIPTORS_MAX-1:0] read_slots_owned;

  assign read_descriptors = 3'(m_axi_arlen[4:3]) + 3'd1;
  assign read_first_slot = 16'((m_axi_araddr - command_base) >> $clog2(DESCRIPTOR_BYTES)) & command_mask;
  assign read_tracked_distance = (16'(tracked_slot) - read_first_slot) & command_mask;
  assign read_end = {1'b0, m_axi_araddr} + 65'((32'(m_axi_arlen) + 1) * BEAT_BYTES);

  always_comb begin
    for (int unsigned place = 0; place < BURST_DESCRIPTORS_MAX; place++) begin
      read_slots_owned[place] = place >= 32'(read_descriptors) ||
          command_slot_owned(read_first_slot + 16'(place), command_head, command_tail, command_mask);
    end
  end

  // Count read beats and descriptors. A descriptor counts from the cycle its
  // burst's valid rises until its own last beat, every eighth beat of the
  // data, because every burst is whole descriptors (the read form task).
  logic [OPEN_W+1:0] read_beats_open_q;
  logic [       2:0] read_phase_q;
  logic [       5:0] descriptors_asked_q;
  logic [       5:0] descriptors_read_q;
  logic              descriptor_last;
  logic [       5:0] descriptors_asked;
  logic [       6:0] descriptors_open;

  assign descriptor_last = r_taken && read_phase_q == 3'(DESCRIPTOR_BEATS - 1);
  assign descriptors_asked = descriptors_asked_q + (ar_new ? 6'(read_descriptors) : '0);
  assign descriptors_open = 7'(6'(descriptors_asked - descriptors_read_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beats_open_q <= '0;
      read_phase_q <= '0;
      descriptors_asked_q <= '0;
      descriptors_read_q <= '0;
    end else begin
      read_beats_open_q <= read_beats_open_q + (ar_taken ? (OPEN_W + 2)'(m_axi_arlen) + 1'b1 : '0) -
                           (OPEN_W + 2)'(r_taken);
      if (r_taken) begin
        read_phase_q <= read_phase_q + 1'b1;
      end
      descriptors_asked_q <= descriptors_asked;
      if (descriptor_last) begin
        descriptors_read_q <= descriptors_read_q + 1'b1;
      end
    end
  end

  // Fabric: read data only for accepted beats, held until taken. RLAST is
  // left free, because the unit uses it only to pick BUS_ERROR_ADDR, which
  // no property here checks.
  logic         r_waiting_q;
  logic [127:0] rdata_q;
  logic [  1:0] rresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_waiting_q <= 1'b0;
    end else begin
      r_waiting_q <= m_axi_rvalid && !m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    rdata_q <= m_axi_rdata;
    rresp_q <= m_axi_rresp;
  end

  always_comb begin
    if (rst_n) begin
      assume (!m_axi_rvalid || read_beats_open_q != '0);
      if (r_waiting_q) begin
        assume (m_axi_rvalid && m_axi_rdata == rdata_q && m_axi_rresp == rresp_q);
      end
    end
  end

  // Memory: the followed slot holds one value while the block owns it
  logic        tracked_owned;
  logic [15:0] slot_value_q;

  assign tracked_owned = command_slot_owned(16'(tracked_slot), command_head, command_tail, command_mask);

  always_ff @(posedge clk) begin
    if (!rst_n || !tracked_owned) begin
      slot_value_q <= slot_value;
    end
  end

  // Follow the request of the followed slot by its descriptor number, and
  // give its beats the slot's value
  logic       tracked_asked_q;
  logic [5:0] tracked_number_q;
  logic       tracked_beat;

  assign tracked_beat = tracked_asked_q && m_axi_rvalid && descriptors_read_q == tracked_number_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_asked_q <= 1'b0;
      tracked_number_q <= '0;
    end else begin
      if (ar_new && read_tracked_distance < 16'(read_descriptors)) begin
        tracked_asked_q <= 1'b1;
        tracked_number_q <= descriptors_asked_q + 6'(read_tracked_distance);
      end else if (tracked_beat && descriptor_last) begin
        tracked_asked_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n && tracked_beat && !m_axi_rresp[1]) begin
      if (read_phase_q == '0) begin
        assume (m_axi_rdata[7:0] == slot_value_q[7:0]);
      end
      if (read_phase_q == 3'(FOLLOW_LATE_BEAT)) begin
        assume (m_axi_rdata[FOLLOW_LATE_BIT+:8] == slot_value_q[15:8]);
      end
    end
  end

  // Commands taken since reset
  logic [15:0] commands_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commands_taken_q <= '0;
    end else if (command_taken) begin
      commands_taken_q <= commands_taken_q + 1'b1;
    end
  end

  // Write bursts: one W burst at a time, behind its own AW
  logic [         OPEN_W-1:0]      writes_open_q;
  logic                            write_active_q;
  logic [                7:0]      write_length_q;
  logic [               63:0]      write_address_q;
  logic [                7:0]      write_beat_q;
  logic                            write_current;
  logic [                7:0]      write_length;
  logic [               63:0]      write_address;
  logic [                7:0]      write_beat;
  logic [WRITES_OPEN_MAX-1:0][3:0] answer_records_q;
  logic [WRITE_POINTER_W-1:0]      answer_head_q;
  logic [WRITE_POINTER_W-1:0]      answer_tail_q;
  logic [         OPEN_W-1:0]      aw_unanswered_q;
  logic [         OPEN_W-1:0]      w_unanswered_q;

  assign write_current = write_active_q || aw_new;
  assign write_length = write_active_q ? write_length_q : m_axi_awlen;
  assign write_address = write_active_q ? write_address_q : m_axi_awaddr;
  assign write_beat = write_active_q ? write_beat_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      write_active_q <= 1'b0;
      write_length_q <= '0;
      write_address_q <= '0;
      write_beat_q <= '0;
      answer_head_q <= '0;
      answer_tail_q <= '0;
      aw_unanswered_q <= '0;
      w_unanswered_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + OPEN_W'(aw_new) - OPEN_W'(b_taken);
      if (aw_new) begin
        write_active_q <= 1'b1;
        write_length_q <= m_axi_awlen;
        write_address_q <= m_axi_awaddr;
        write_beat_q <= '0;
      end
      if (w_taken) begin
        write_beat_q <= write_beat + 1'b1;
        if (m_axi_wlast) begin
          write_active_q <= 1'b0;
        end
      end
      if (aw_taken) begin
        answer_tail_q <= answer_tail_q + 1'b1;
      end
      if (b_taken) begin
        answer_head_q <= answer_head_q + 1'b1;
      end
      aw_unanswered_q <= aw_unanswered_q + OPEN_W'(aw_taken) - OPEN_W'(b_taken);
      w_unanswered_q <= w_unanswered_q + OPEN_W'(w_last_taken) - OPEN_W'(b_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_taken) begin
      answer_records_q[answer_tail_q] <= 4'(m_axi_awlen) + 4'd1;
    end
  end

  // Fabric: a write response only after the burst's AW and last W, held
  // until taken
  logic       b_waiting_q;
  logic [1:0] bresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_waiting_q <= 1'b0;
    end else begin
      b_waiting_q <= m_axi_bvalid && !m_axi_bready;
    end
  end

  always_ff @(posedge clk) bresp_q <= m_axi_bresp;

  always_comb begin
    if (rst_n) begin
      assume (!m_axi_bvalid || (aw_unanswered_q != '0 && w_unanswered_q != '0));
      if (b_waiting_q) begin
        assume (m_axi_bvalid && m_axi_bresp == bresp_q);
      end
    end
  end

  // CPL_TAIL model: an OKAY response moves it by the burst's records,
  // except for the bursts still open after a write error
  logic [15:0] completion_tail_q;
  logic        write_failed_q;
  logic        write_error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_tail_q <= '0;
      write_failed_q <= 1'b0;
      write_error_seen_q <= 1'b0;
    end else begin
      if (b_taken && !b_error && !write_failed_q) begin
        completion_tail_q <= completion_tail_q + 16'(answer_records_q[answer_head_q]);
      end
      if (b_error) begin
        write_failed_q <= 1'b1;
        write_error_seen_q <= 1'b1;
      end else if (writes_open_q == OPEN_W'(b_taken) && !aw_new) begin
        write_failed_q <= 1'b0;
      end
    end
  end

  // Follow one completion, chosen freely, to its record beat. Records are
  // counted only up to the first write error, after which the host restarts
  // the ring at CPL_TAIL.
  logic [ 15:0] records_kept_q;
  logic [ 15:0] records_written_q;
  logic         record_tracked_q;
  logic         record_done_q;
  logic [  7:0] record_data_q;
  logic [ 15:0] record_index_q;
  logic [ 15:0] record_ahead_q;
  logic [127:0] completion_record;
  logic         record_beat;
  logic [ 63:0] record_address;
  logic [ 63:0] beat_address;

  assign completion_record = completion_pack(completion);
  assign record_beat = record_tracked_q && !record_done_q && w_taken && record_ahead_q == '0;
  assign record_address = completion_base + 64'({record_index_q & completion_mask, 4'b0000});
  assign beat_address = write_address + 64'({write_beat, 4'b0000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_kept_q <= '0;
      records_written_q <= '0;
      record_tracked_q <= 1'b0;
      record_done_q <= 1'b0;
      record_data_q <= '0;
      record_index_q <= '0;
      record_ahead_q <= '0;
    end else begin
      if (completion_taken) begin
        records_kept_q <= records_kept_q + 1'b1;
      end
      if (w_taken) begin
        records_written_q <= records_written_q + 1'b1;
      end
      if (!record_tracked_q) begin
        if (completion_taken && pick && !write_error_seen_q) begin
          record_tracked_q <= 1'b1;
          record_data_q <= completion_record[7:0];
          record_index_q <= records_kept_q;
          record_ahead_q <= records_kept_q - records_written_q - 16'(w_taken);
        end
      end else if (w_taken) begin
        if (record_ahead_q == '0) begin
          record_done_q <= 1'b1;
        end
        record_ahead_q <= record_ahead_q - 1'b1;
      end
    end
  end

`ifdef RING_WRITE_DATA_HELPERS
  // Records of the unit's bursts waiting for their response
  logic [15:0] records_issued;

  always_comb begin
    records_issued = '0;
    for (int unsigned entry = 0; entry < WRITES_OPEN_MAX; entry++) begin
      if (32'(WRITE_POINTER_W'(WRITE_POINTER_W'(entry) - `CZ_RING_WRITER.u_write_bursts.head_q)) <
          32'(`CZ_RING_WRITER.write_bursts_count)) begin
        records_issued += 16'(`CZ_RING_WRITER.u_write_bursts.entry_q[entry][3:0]);
      end
    end
  end
`endif

  // Request payloads of the previous cycle, for the hold rule
  logic [ 63:0] araddr_q;
  logic [  7:0] arlen_q;
  logic [ 63:0] awaddr_q;
  logic [  7:0] awlen_q;
  logic [127:0] wdata_q;
  logic         wlast_q;
  logic         w_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_waiting_q <= 1'b0;
    end else begin
      w_waiting_q <= m_axi_wvalid && !m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    araddr_q <= m_axi_araddr;
    arlen_q <= m_axi_arlen;
    awaddr_q <= m_axi_awaddr;
    awlen_q <= m_axi_awlen;
    wdata_q <= m_axi_wdata;
    wlast_q <= m_axi_wlast;
  end

  // Properties
  always_comb begin
    if (rst_n && !first_q) begin
`ifdef RING_READ_FORM
      // Read requests: INCR bursts of 1 to 4 whole descriptors, aligned, at
      // or above the ring base, inside one page, held until accepted
      if (m_axi_arvalid) begin
        assert (m_axi_arburst == BURST_INCR && m_axi_arsize == SIZE_BEAT);
        assert (m_axi_arlen[2:0] == 3'b111 && 32'(m_axi_arlen) < BURST_DESCRIPTORS_MAX * DESCRIPTOR_BEATS);
        assert (m_axi_araddr[$clog2(DESCRIPTOR_BYTES)-1:0] == '0);
        assert (m_axi_araddr >= command_base);
        assert ((read_end - 65'd1) >> $clog2(PAGE_BYTES) == {1'b0, m_axi_araddr} >> $clog2(PAGE_BYTES));
      end
      assert (!ar_waiting_q || (m_axi_arvalid && m_axi_araddr == araddr_q && m_axi_arlen == arlen_q));
`endif
`ifdef RING_READ_LIMITS
      // Read requests end inside the ring, read only waiting slots, and hold
      // no more than 32 descriptors open by the interface count. Six bits
      // carry the count, because it grows by at most four a cycle and so
      // passes 32 before it could wrap.
      if (m_axi_arvalid) begin
        assert (read_end <= {1'b0, command_base} + (65'(DESCRIPTOR_BYTES) << command_size));
      end
      if (ar_new) begin
        assert (&read_slots_owned);
      end
      assert (descriptors_open <= 7'(DESCRIPTORS_OPEN_MAX));
`endif
`ifdef RING_READ_ORDER
      // Commands reach the engine in ring order, each once, and only while
      // their slot is waiting
      assert (!command_valid || command_tail != command_head);
      assert (command_head == commands_taken_q);
      if (command_taken) begin
        assert (command.ring_index == commands_taken_q);
      end
`endif
`ifdef RING_READ_DATA
      // A command carries the data the memory held for its slot, unless the
      // descriptor buffer marked it uncorrectable
      if (command_taken && (command.ring_index & command_mask) == 16'(tracked_slot) &&
          !command.reserved_nonzero && !command.uncorrectable) begin
        assert (command.opcode == slot_value_q[7:0]);
        assert (command.rule.mask[FOLLOW_MASK_BIT+:8] == slot_value_q[15:8]);
      end
`endif
`ifdef RING_READ_HELPERS
      // Helpers for induction, which tie the beat and descriptor counts to
      // the unit's request count, and the ring indices to each other
      assert (32'(`CZ_RING_READER.requested_q) == 32'(descriptors_open));
      assert (32'(`CZ_RING_READER.requested_q) * DESCRIPTOR_BEATS - 32'(`CZ_RING_READER.beat_q) ==
              32'(read_beats_open_q) + (m_axi_arvalid ? 32'(m_axi_arlen) + 1 : 0));
      assert (`CZ_RING_READER.beat_q == read_phase_q);
      if (m_axi_arvalid) begin
        assert (m_axi_arlen[2:0] == 3'b111 && 32'(m_axi_arlen) < BURST_DESCRIPTORS_MAX * DESCRIPTOR_BEATS);
        assert (read_first_slot == ((`CZ_RING_READER.fetch_index_q - 16'(read_descriptors)) & command_mask));
        assert (`CZ_RING_READER.requested_q >= 6'(read_descriptors));
      end
      assert (`CZ_RING_READER.load_index_q - command_head == 16'(`CZ_RING_READER.command_valid_q));
      assert (`CZ_RING_READER.fetch_index_q - command_head <= command_tail - command_head);
      assert (`CZ_RING_READER.fetch_index_q - `CZ_RING_READER.load_index_q >= 16'(`CZ_RING_READER.requested_q));
      assert (`CZ_RING_READER.fetch_index_q - `CZ_RING_READER.load_index_q <= 16'(DESCRIPTORS_HELD_MAX));
      assert (!`CZ_RING_READER.running_q ||
              `CZ_RING_READER.fetch_index_q - `CZ_RING_READER.load_index_q ==
              16'(`CZ_RING_READER.requested_q) + 16'(`CZ_RING_READER.buffer_count));
      assert (!command_valid || command.ring_index == command_head);

      // Helpers for the descriptor buffer's read-ahead: reads in flight in
      // the RAM's two-cycle pipeline, the ones a flush discards, and the
      // head queue, against the entries held
      assert (`CZ_RING_BUFFER.in_flight_q ==
              3'(`CZ_RING_BUFFER.u_ram.u_decode.read_issued_q) +
              3'(`CZ_RING_BUFFER.u_ram.u_decode.read_data_valid_q));
      assert (`CZ_RING_BUFFER.discard_q <= 3'(`CZ_RING_BUFFER.u_ram.u_decode.read_data_valid_q));
      assert (`CZ_RING_BUFFER.discard_q == '0 || !`CZ_RING_BUFFER.u_ram.u_decode.read_issued_q);
      assert (32'(`CZ_RING_BUFFER.head_count_q) + 32'(`CZ_RING_BUFFER.in_flight_q) <= 4);
      assert (32'(`CZ_RING_BUFFER.head_count_q) + 32'(`CZ_RING_BUFFER.in_flight_q) -
              32'(`CZ_RING_BUFFER.discard_q) <= 32'(`CZ_RING_BUFFER.count_q));
`endif
`ifdef RING_WRITE_FORM
      // Write requests: INCR bursts of 1 to 8 records, aligned, at or above
      // the ring base, inside one page, held until accepted, and each
      // burst's data behind its own AW with exactly its beats
      if (m_axi_awvalid) begin
        assert (m_axi_awburst == BURST_INCR && m_axi_awsize == SIZE_BEAT);
        assert (32'(m_axi_awlen) < BURST_RECORDS_MAX);
        assert (m_axi_awaddr[$clog2(COMPLETION_BYTES)-1:0] == '0);
        assert (m_axi_awaddr >= completion_base);
        assert (({1'b0, m_axi_awaddr} + 65'(32'(m_axi_awlen) * BEAT_BYTES)) >> $clog2(
            PAGE_BYTES
        ) == {1'b0, m_axi_awaddr} >> $clog2(
            PAGE_BYTES
        ));
      end
      assert (!aw_waiting_q || (m_axi_awvalid && m_axi_awaddr == awaddr_q && m_axi_awlen == awlen_q));
      assert (!w_waiting_q || (m_axi_wvalid && m_axi_wlast == wlast_q));
      assert (!aw_new || !write_active_q);
      assert (!m_axi_wvalid || write_current);
      assert (!m_axi_wvalid || m_axi_wlast == (write_beat == write_length));
      assert (!m_axi_wvalid || m_axi_wstrb == '1);
`endif
`ifdef RING_WRITE_LIMITS
      // Write requests end inside the ring and stay within the outstanding
      // limit, and CPL_TAIL moves only by the records of bursts answered OKAY
      if (m_axi_awvalid) begin
        assert ({1'b0, m_axi_awaddr} + 65'((32'(m_axi_awlen) + 1) * BEAT_BYTES) <=
                {1'b0, completion_base} + (65'(COMPLETION_BYTES) << completion_size));
      end
      assert (writes_open_q <= OPEN_W'(WRITES_OPEN_MAX));
      assert (completion_tail == completion_tail_q);
`endif
`ifdef RING_WRITE_HELPERS
      // Helpers for induction, which tie the model to the unit's burst
      // queue and drain flag
      assert (32'(`CZ_RING_WRITER.write_bursts_count) == 32'(writes_open_q) + 32'(aw_new));
      assert (32'(`CZ_RING_WRITER.write_bursts_count) <= WRITES_OPEN_MAX);
      assert (32'(writes_open_q) == 32'(aw_unanswered_q) + 32'(m_axi_awvalid && !aw_new));
      assert (32'(writes_open_q) == 32'(w_unanswered_q) + 32'(write_active_q));
      assert (`CZ_RING_WRITER.wvalid_q == (write_active_q || aw_new));
      assert (WRITE_POINTER_W'(`CZ_RING_WRITER.u_write_bursts.tail_q - `CZ_RING_WRITER.u_write_bursts.head_q) ==
              WRITE_POINTER_W'(`CZ_RING_WRITER.write_bursts_count));
      assert (WRITE_POINTER_W'(answer_tail_q - answer_head_q) == WRITE_POINTER_W'(aw_unanswered_q));
      for (int unsigned index = 0; index < WRITES_OPEN_MAX; index++) begin
        if (index < 32'(aw_unanswered_q)) begin
          assert (32'(answer_records_q[WRITE_POINTER_W'(answer_head_q + WRITE_POINTER_W'(index))]) ==
                  32'(`CZ_RING_WRITER.u_write_bursts.entry_q[WRITE_POINTER_W'(`CZ_RING_WRITER.u_write_bursts.head_q +
                                                                       WRITE_POINTER_W'(index))][3:0]));
        end
      end
      if (m_axi_awvalid) begin
        assert (32'(`CZ_RING_WRITER.u_write_bursts.entry_q[WRITE_POINTER_W'(`CZ_RING_WRITER.u_write_bursts.head_q +
                                                                    WRITE_POINTER_W'(aw_unanswered_q))][3:0]) ==
                32'(m_axi_awlen) + 1);
      end
      if (writes_open_q != '0 || aw_new) begin
        assert (write_failed_q == `CZ_RING_WRITER.write_drain_q);
      end
      if (`CZ_RING_WRITER.wvalid_q) begin
        assert (`CZ_RING_WRITER.beats_left_q != '0 && 32'(`CZ_RING_WRITER.awlen_q) < BURST_RECORDS_MAX);
        assert (32'(`CZ_RING_WRITER.beats_left_q) == 32'(write_length) - 32'(write_beat) + 1);
        assert (write_address == `CZ_RING_WRITER.awaddr_q && write_length == `CZ_RING_WRITER.awlen_q);
      end
`endif
`ifdef RING_WRITE_ORDER
      // The block holds no more than 16 records before the first write
      // error, and a W beat's data is held until WREADY
      assert (!w_waiting_q || m_axi_wdata == wdata_q);
      if (!write_error_seen_q) begin
        assert (records_kept_q - records_written_q <= 16'(RECORDS_HELD_MAX));
      end
`endif
`ifdef RING_WRITE_DATA
      // Each completion is written once, in order, at its own ring record,
      // and never over a record the host has not consumed
      if (!write_error_seen_q) begin
        assert (!completion_taken || records_kept_q - completion_head < 16'(completion_entries));
        if (record_beat) begin
          assert (m_axi_wdata[7:0] == record_data_q);
          assert (beat_address == record_address);
        end
      end
`endif
`ifdef RING_WRITE_ORDER_HELPERS
      // Helpers for induction, which tie the record counts to the unit's
      // take and write indices and its record buffer
      assert (4'(`CZ_RING_WRITER.u_record_buffer.tail_q - `CZ_RING_WRITER.u_record_buffer.head_q) ==
              4'(`CZ_RING_WRITER.u_record_buffer.count_q));
      assert (32'(`CZ_RING_WRITER.u_record_buffer.count_q) <= RECORDS_HELD_MAX);
      assert (!`CZ_RING_WRITER.wvalid_q ||
              `CZ_RING_WRITER.records_count >= 5'(`CZ_RING_WRITER.beats_left_q));
      if (!write_error_seen_q) begin
        assert (!`CZ_RING_WRITER.write_failed_q && !`CZ_RING_WRITER.write_drain_q);
        assert (`CZ_RING_WRITER.take_index_q == records_kept_q);
        assert (records_kept_q - records_written_q == 16'(`CZ_RING_WRITER.records_count));
        assert (`CZ_RING_WRITER.write_index_q - records_written_q ==
                (`CZ_RING_WRITER.wvalid_q ? 16'(`CZ_RING_WRITER.beats_left_q) : '0));
      end
`endif
`ifdef RING_WRITE_DATA_HELPERS
      // Helpers for induction, which place the burst in flight in the ring,
      // keep CPL_TAIL between CPL_HEAD and the records taken, and follow the
      // chosen record through the record buffer
      if (!write_error_seen_q) begin
        if (`CZ_RING_WRITER.wvalid_q || `CZ_RING_WRITER.awvalid_q) begin
          assert (32'(`CZ_RING_WRITER.awlen_q) < BURST_RECORDS_MAX);
          assert (`CZ_RING_WRITER.awaddr_q == completion_base +
                  64'({(`CZ_RING_WRITER.write_index_q - 16'(`CZ_RING_WRITER.awlen_q) - 16'd1) & completion_mask,
                       4'b0000}));
          assert (17'((`CZ_RING_WRITER.write_index_q - 16'(`CZ_RING_WRITER.awlen_q) - 16'd1) & completion_mask) +
                  17'(`CZ_RING_WRITER.awlen_q) + 17'd1 <= completion_entries);
        end
        if (!reset_q) begin
          assert (`CZ_RING_WRITER.ring_full_q == (distance(completion_head_q, records_kept_q) >= completion_entries));
        end
        assert (distance(completion_head, records_kept_q) <= completion_entries);
        assert (distance(completion_head, completion_tail) <= distance(completion_head, records_kept_q));
        assert (completion_tail + records_issued == `CZ_RING_WRITER.write_index_q);
        for (int unsigned entry = 0; entry < WRITES_OPEN_MAX; entry++) begin
          if (32'(WRITE_POINTER_W'(WRITE_POINTER_W'(entry) - `CZ_RING_WRITER.u_write_bursts.head_q)) <
              32'(`CZ_RING_WRITER.write_bursts_count)) begin
            assert (`CZ_RING_WRITER.u_write_bursts.entry_q[entry][3:0] inside {[1:8]});
          end
        end
        if (record_tracked_q && !record_done_q) begin
          assert (record_ahead_q == record_index_q - records_written_q);
          assert (record_ahead_q < records_kept_q - records_written_q);
          assert (`CZ_RING_WRITER.u_record_buffer.entry_q[4'(`CZ_RING_WRITER.u_record_buffer.head_q +
                                                               4'(record_ahead_q))][7:0] == record_data_q);
        end
      end
`endif
    end
  end

endmodule
