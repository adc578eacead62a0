// Ring fetch order and accounting checker

module cz_ring_order_checker
  import cz_acl_pkg::*;
#(
  // Records the block can hold, interface specification section Completion ring
  parameter  int unsigned RECORDS_HELD_MAX = 16,
  localparam int unsigned BEAT_BYTES       = 16
) (
  input logic         clk,
  input logic         rst_n,

  // Ring registers
  input logic [63:0]  command_base,
  input logic [3:0]   command_size,
  input logic [15:0]  command_tail,
  input logic [15:0]  command_head,
  input logic [63:0]  completion_base,
  input logic [3:0]   completion_size,
  input logic [15:0]  completion_head,
  input logic [15:0]  completion_tail,

  // Update engine
  input logic         command_valid,
  input command_t     command,
  input logic         command_ready,
  input logic         completion_valid,
  input logic         completion_ready,

  // AXI4 manager
  input logic [63:0]  m_axi_awaddr,
  input logic [7:0]   m_axi_awlen,
  input logic         m_axi_awvalid,
  input logic         m_axi_awready,
  input logic         m_axi_wlast,
  input logic         m_axi_wvalid,
  input logic         m_axi_wready,
  input logic [1:0]   m_axi_bresp,
  input logic         m_axi_bvalid,
  input logic         m_axi_bready,
  input logic [63:0]  m_axi_araddr,
  input logic [7:0]   m_axi_arlen,
  input logic         m_axi_arvalid,
  input logic         m_axi_arready,
  input logic [127:0] m_axi_rdata,
  input logic [1:0]   m_axi_rresp,
  input logic         m_axi_rlast,
  input logic         m_axi_rvalid,
  input logic         m_axi_rready
);

  // Descriptor bits compared: the opcode in beat 0 and the low byte of
  // word 23 in beat 5
  localparam int unsigned LATE_BEAT = 5;
  localparam int unsigned LATE_BIT = 96;
  localparam int unsigned MASK_BIT = 288;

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

  logic [15:0] command_mask;
  logic [15:0] completion_mask;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      command_mask[bit_index] = bit_index < 32'(command_size);
      completion_mask[bit_index] = bit_index < 32'(completion_size);
    end
  end

  logic ar_taken;
  logic r_taken;
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  logic command_taken;
  logic completion_taken;

  assign ar_taken = m_axi_arvalid && m_axi_arready;
  assign r_taken = m_axi_rvalid && m_axi_rready;
  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign w_taken = m_axi_wvalid && m_axi_wready;
  assign b_taken = m_axi_bvalid && m_axi_bready;
  assign command_taken = command_valid && command_ready;
  assign completion_taken = completion_valid && completion_ready;

  // Offer only a descriptor that is waiting
  assert_command_waiting: assert property (command_valid |-> command_tail != command_head)
    else $error("command offered at CMD_HEAD %0d with CMD_TAIL equal", command_head);

  // Remember the bits each slot returned last, per read burst in order
  logic [15:0] read_slot[$];
  logic [ 7:0] read_length[$];
  logic [ 7:0] read_beat;
  logic [ 7:0] slot_opcode[logic [15:0]];
  logic [ 7:0] slot_late[logic [15:0]];
  logic [15:0] beat_slot;
  logic [15:0] taken_slot;

  assign beat_slot = read_slot.size() != 0 ? (read_slot[0] + 16'(read_beat >> 3)) & command_mask : '0;
  assign taken_slot = command.ring_index & command_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      read_slot.delete();
      read_length.delete();
      slot_opcode.delete();
      slot_late.delete();
      read_beat <= '0;
    end else begin
      if (r_taken && read_slot.size() != 0) begin
        if (!m_axi_rresp[1] && read_beat[2:0] == 3'd0) begin
          slot_opcode[beat_slot] = m_axi_rdata[7:0];
        end
        if (!m_axi_rresp[1] && read_beat[2:0] == 3'(LATE_BEAT)) begin
          slot_late[beat_slot] = m_axi_rdata[LATE_BIT+:8];
        end
        if (m_axi_rlast) begin
          void'(read_slot.pop_front());
          void'(read_length.pop_front());
        end
      end
      if (r_taken) begin
        read_beat <= m_axi_rlast ? '0 : read_beat + 1'b1;
      end
      if (ar_taken) begin
        read_slot.push_back(16'((m_axi_araddr - command_base) >> $clog2(DESCRIPTOR_BYTES)) & command_mask);
        read_length.push_back(m_axi_arlen);
      end

      // The descriptor taken carries what memory returned for its slot. One
      // read back from the buffer with an uncorrectable error is marked so and
      // carries any data, so it is not compared.
      if (command_taken && !command.reserved_nonzero && !command.uncorrectable) begin
        assert_descriptor_read: assert (slot_opcode.exists(taken_slot) && slot_late.exists(taken_slot))
          else $error("command for ring index %0d taken before its slot was read", command.ring_index);
        if (slot_opcode.exists(taken_slot)) begin
          assert_descriptor_opcode: assert (command.opcode == slot_opcode[taken_slot])
            else $error("command for ring index %0d has opcode 0x%02h, memory returned 0x%02h",
                        command.ring_index, command.opcode, slot_opcode[taken_slot]);
        end
        if (slot_late.exists(taken_slot)) begin
          assert_descriptor_late: assert (command.rule.mask[MASK_BIT+:8] == slot_late[taken_slot])
            else $error("command for ring index %0d has word 23 byte 0x%02h, memory returned 0x%02h",
                        command.ring_index, command.rule.mask[MASK_BIT+:8], slot_late[taken_slot]);
        end
      end
    end
  end

  // CPL_TAIL model. An OKAY response moves it by the burst's records,
  // except for bursts still open after a write error.
  logic [ 7:0] answer_length[$];
  logic [15:0] completion_tail_q;
  logic [15:0] writes_open_q;
  logic        aw_waiting_q;
  logic        aw_new;
  logic        write_failed_q;
  logic        write_error_seen_q;

  assign aw_new = m_axi_awvalid && !aw_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      answer_length.delete();
      completion_tail_q <= '0;
      writes_open_q <= '0;
      aw_waiting_q <= 1'b0;
      write_failed_q <= 1'b0;
      write_error_seen_q <= 1'b0;
    end else begin
      aw_waiting_q <= m_axi_awvalid && !m_axi_awready;
      writes_open_q <= writes_open_q + 16'(aw_new) - 16'(b_taken);
      if (b_taken && answer_length.size() != 0) begin
        if (!m_axi_bresp[1] && !write_failed_q) begin
          completion_tail_q <= completion_tail_q + 16'(answer_length[0]) + 16'd1;
        end
        void'(answer_length.pop_front());
      end
      if (aw_taken) begin
        answer_length.push_back(m_axi_awlen);
      end
      if (b_taken && m_axi_bresp[1]) begin
        write_failed_q <= 1'b1;
        write_error_seen_q <= 1'b1;
      end else if (writes_open_q == 16'(b_taken) && !aw_new) begin
        write_failed_q <= 1'b0;
      end
    end
  end

  assert_completion_tail: assert property (completion_tail == completion_tail_q)
    else $error("CPL_TAIL %0d, expected %0d from the write responses", completion_tail,
                completion_tail_q);

  // Until the first write error, record n goes to ring position n, is
  // written once in order, and never overwrites a record not yet consumed
  logic [15:0] records_kept_q;
  logic [15:0] records_written_q;
  logic [63:0] write_address_q;
  logic [ 7:0] write_beat_q;
  logic [63:0] beat_address;
  logic [63:0] record_address;

  assign beat_address = (aw_new ? m_axi_awaddr : write_address_q) +
                        64'({aw_new ? 8'd0 : write_beat_q, 4'b0000});
  assign record_address = completion_base + 64'({records_written_q & completion_mask, 4'b0000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      records_kept_q <= '0;
      records_written_q <= '0;
      write_address_q <= '0;
      write_beat_q <= '0;
    end else begin
      records_kept_q <= records_kept_q + 16'(completion_taken);
      records_written_q <= records_written_q + 16'(w_taken);
      if (aw_new) begin
        write_address_q <= m_axi_awaddr;
        write_beat_q <= '0;
      end
      if (w_taken) begin
        write_beat_q <= (aw_new ? 8'd0 : write_beat_q) + 8'd1;
      end
    end
  end

  assert_record_address: assert property (
    m_axi_wvalid && !write_error_seen_q |-> beat_address == record_address)
    else $error("record %0d written at 0x%0h, expected 0x%0h", records_written_q, beat_address,
                record_address);

  assert_records_held: assert property (
    !write_error_seen_q |-> records_kept_q - records_written_q <= 16'(RECORDS_HELD_MAX))
    else $error("%0d records held in the block", records_kept_q - records_written_q);

  assert_record_space: assert property (
    completion_taken && !write_error_seen_q |->
    {1'b0, 16'(records_kept_q - completion_head)} < (17'd1 << completion_size))
    else $error("completion %0d taken with the ring full to CPL_HEAD %0d", records_kept_q,
                completion_head);

  logic unused_signals;

  assign unused_signals = ^{m_axi_wlast, read_length.size()};

endmodule

bind cz_ring_fetch cz_ring_order_checker u_ring_order_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .command_base    (command_base),
  .command_size    (command_size),
  .command_tail    (command_tail),
  .command_head    (command_head),
  .completion_base (completion_base),
  .completion_size (completion_size),
  .completion_head (completion_head),
  .completion_tail (completion_tail),
  .command_valid   (command_valid),
  .command         (command),
  .command_ready   (command_ready),
  .completion_valid(completion_valid),
  .completion_ready(completion_ready),
  .m_axi_awaddr    (m_axi_awaddr),
  .m_axi_awlen     (m_axi_awlen),
  .m_axi_awvalid   (m_axi_awvalid),
  .m_axi_awready   (m_axi_awready),
  .m_axi_wlast     (m_axi_wlast),
  .m_axi_wvalid    (m_axi_wvalid),
  .m_axi_wready    (m_axi_wready),
  .m_axi_bresp     (m_axi_bresp),
  .m_axi_bvalid    (m_axi_bvalid),
  .m_axi_bready    (m_axi_bready),
  .m_axi_araddr    (m_axi_araddr),
  .m_axi_arlen     (m_axi_arlen),
  .m_axi_arvalid   (m_axi_arvalid),
  .m_axi_arready   (m_axi_arready),
  .m_axi_rdata     (m_axi_rdata),
  .m_axi_rresp     (m_axi_rresp),
  .m_axi_rlast     (m_axi_rlast),
  .m_axi_rvalid    (m_axi_rvalid),
  .m_axi_rready    (m_axi_rready)
);
