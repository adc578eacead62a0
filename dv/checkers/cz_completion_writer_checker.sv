// Completion writer handshake and buffer checker

module cz_completion_writer_checker
  import cz_acl_pkg::*;
(
  input logic         clk,
  input logic         rst_n,

  // Update engine
  input logic         completion_valid,
  input completion_t  completion,
  input logic         completion_ready,
  input logic         completion_drop,

  // Completion data and responses
  input logic [127:0] m_axi_wdata,
  input logic         m_axi_wvalid,
  input logic         m_axi_wready,
  input logic [1:0]   m_axi_bresp,
  input logic         m_axi_bvalid,
  input logic         m_axi_bready,

  // Buffers
  input logic         record_push,
  input logic         record_pop,
  input logic         records_empty,
  input logic         records_full,
  input logic         write_issue,
  input logic         write_response,
  input logic         write_bursts_empty,
  input logic         write_bursts_full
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

  assert_quiet_in_reset: assert property (disable iff (!reset_seen)
    !rst_n |-> !completion_valid && !completion_ready)
    else $error("completion handshake active in reset");
  /* verilator lint_on SYNCASYNCNET */

  assert_handshake_known: assert property (!$isunknown({completion_valid, completion_ready}))
    else $error("completion handshake unknown");

  // Hold each completion with its payload until taken
  cz_handshake_checker #(
    .WIDTH($bits(completion)),
    .NAME ("completion")
  ) u_completion_held (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (completion_valid),
    .ready  (completion_ready),
    .payload(completion)
  );

  // Push only into room and pop only what is there
  assert_records_push: assert property (record_push |-> !records_full)
    else $error("record buffer pushed while full");

  assert_records_pop: assert property (record_pop |-> !records_empty)
    else $error("record buffer popped while empty");

  assert_write_bursts_push: assert property (write_issue |-> !write_bursts_full)
    else $error("write burst queue pushed while full");

  assert_write_bursts_pop: assert property (write_response |-> !write_bursts_empty)
    else $error("write response with the write burst queue empty");

  // Each completion taken and kept is written as the next record. After a
  // write error the records not yet written may be dropped, so until the
  // next record is kept a beat only has to match one still expected.
  logic [127:0] record_expected[$];
  logic         records_lossy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !reset_seen) begin
      record_expected.delete();
      records_lossy <= 1'b0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        assert_record_expected: assert (record_expected.size() != 0)
          else $error("completion record written with no completion taken");
        if (records_lossy) begin
          while (record_expected.size() != 0 && record_expected[0] != m_axi_wdata) begin
            void'(record_expected.pop_front());
          end
          assert_record_kept: assert (record_expected.size() != 0)
            else $error("completion record 0x%032h written after a write error was never taken",
                        m_axi_wdata);
        end else if (record_expected.size() != 0) begin
          assert_record_data: assert (m_axi_wdata == record_expected[0])
            else $error("completion record 0x%032h, expected 0x%032h", m_axi_wdata,
                        record_expected[0]);
        end
        if (record_expected.size() != 0) begin
          void'(record_expected.pop_front());
        end
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp[1]) begin
        records_lossy <= 1'b1;
      end
      if (completion_valid && completion_ready && !completion_drop) begin
        if (records_lossy) begin
          record_expected.delete();
          records_lossy <= 1'b0;
        end
        record_expected.push_back(completion_pack(completion));
      end
    end
  end

endmodule

bind cz_completion_writer cz_completion_writer_checker u_completion_writer_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .completion_valid  (completion_valid),
  .completion        (completion),
  .completion_ready  (completion_ready),
  .completion_drop   (completion_drop),
  .m_axi_wdata       (m_axi_wdata),
  .m_axi_wvalid      (m_axi_wvalid),
  .m_axi_wready      (m_axi_wready),
  .m_axi_bresp       (m_axi_bresp),
  .m_axi_bvalid      (m_axi_bvalid),
  .m_axi_bready      (m_axi_bready),
  .record_push       (record_push),
  .record_pop        (record_pop),
  .records_empty     (records_empty),
  .records_full      (records_full),
  .write_issue       (write_issue),
  .write_response    (write_response),
  .write_bursts_empty(write_bursts_empty),
  .write_bursts_full (write_bursts_full)
);
