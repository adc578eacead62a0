// Ring fetch to update engine handshake checker

module cz_ring_checker
  import cz_acl_pkg::*;
(
  input logic         clk,
  input logic         rst_sync_n,
  input logic         command_valid,
  input command_t     command,
  input logic         command_ready,
  input logic [15:0]  command_head,
  input logic         completion_valid,
  input completion_t  completion,
  input logic         completion_ready,
  input logic         completion_drop,
  input logic [127:0] m_axi_wdata,
  input logic         m_axi_wvalid,
  input logic         m_axi_wready
);

  default clocking @(posedge clk); endclocking

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_sync_n);

  assert_quiet_in_reset: assert property (disable iff (1'b0)
    !rst_sync_n |-> !command_valid && !command_ready && !completion_valid && !completion_ready)
    else $error("command or completion handshake active in reset");
  /* verilator lint_on SYNCASYNCNET */

  assert_handshake_known: assert property (
    !$isunknown({command_valid, command_ready, completion_valid, completion_ready}))
    else $error("command or completion handshake unknown");

  // Hold each transfer with its payload until taken
  assert_command_held: assert property (
    command_valid && !command_ready |=> command_valid && $stable(command))
    else $error("command changed or withdrawn before command_ready");

  assert_completion_held: assert property (
    completion_valid && !completion_ready |=> completion_valid && $stable(completion))
    else $error("completion changed or withdrawn before completion_ready");

  // The command taken is the one CMD_HEAD names
  assert_command_index: assert property (
    command_valid && command_ready |-> command.ring_index == command_head)
    else $error("command for ring index %0d taken at CMD_HEAD %0d", command.ring_index,
                command_head);

  assert_head_advances: assert property (
    command_valid && command_ready |=> command_head == $past(command_head) + 16'd1)
    else $error("CMD_HEAD did not advance on a taken command");

  assert_head_steady: assert property (
    !(command_valid && command_ready) |=> $stable(command_head))
    else $error("CMD_HEAD moved with no command taken");

  // Each completion taken and kept is written as the next record
  logic [127:0] record_expected[$];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      record_expected.delete();
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        assert_record_expected: assert (record_expected.size() != 0)
          else $error("completion record written with no completion taken");
        if (record_expected.size() != 0) begin
          assert_record_data: assert (m_axi_wdata == record_expected[0])
            else $error("completion record 0x%032h, expected 0x%032h", m_axi_wdata,
                        record_expected[0]);
          void'(record_expected.pop_front());
        end
      end
      if (completion_valid && completion_ready && !completion_drop) begin
        record_expected.push_back(completion_pack(completion));
      end
    end
  end

endmodule

bind cz_acl_top cz_ring_checker u_ring_checker (
  .clk             (clk),
  .rst_sync_n      (rst_sync_n),
  .command_valid   (fetch_engine_valid),
  .command         (fetch_engine_command),
  .command_ready   (engine_fetch_ready),
  .command_head    (fetch_regs_command_head),
  .completion_valid(engine_fetch_valid),
  .completion      (engine_fetch_completion),
  .completion_ready(fetch_engine_ready),
  .completion_drop (u_ring_fetch.completion_drop),
  .m_axi_wdata     (m_axi_wdata),
  .m_axi_wvalid    (m_axi_wvalid),
  .m_axi_wready    (m_axi_wready)
);
