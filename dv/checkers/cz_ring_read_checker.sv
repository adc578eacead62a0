// Ring fetch read descriptor count checker

module cz_ring_read_checker
  import cz_acl_pkg::*;
#(
  // Descriptors requested and not yet received, interface specification
  // section Memory port
  parameter int unsigned DESCRIPTORS_OPEN_MAX = 32
) (
  input logic       clk,
  input logic       rst_n,
  input logic [7:0] m_axi_arlen,
  input logic       m_axi_arvalid,
  input logic       m_axi_arready,
  input logic       m_axi_rvalid,
  input logic       m_axi_rready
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
  /* verilator lint_on SYNCASYNCNET */

  // Find the cycle a read request's valid rises
  logic ar_waiting_q;
  logic ar_new;
  logic r_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  assign ar_new = m_axi_arvalid && !ar_waiting_q;
  assign r_taken = m_axi_rvalid && m_axi_rready;

  // Count descriptors from the cycle their burst's valid rises until their
  // own last beat, every eighth beat of the read data
  logic [15:0] descriptors_open_q;
  logic [15:0] descriptors_open;
  logic [ 2:0] beat_q;
  logic        descriptor_last;

  assign descriptor_last = r_taken && beat_q == 3'(DESCRIPTOR_BEATS - 1);
  assign descriptors_open = descriptors_open_q + (ar_new ? 16'(m_axi_arlen[7:3]) + 16'd1 : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      descriptors_open_q <= '0;
      beat_q <= '0;
    end else begin
      descriptors_open_q <= descriptors_open - 16'(descriptor_last);
      if (r_taken) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  assert_descriptors_open: assert property (descriptors_open <= 16'(DESCRIPTORS_OPEN_MAX))
    else $error("%0d read descriptors open", descriptors_open);

  assert_descriptor_received: assert property (descriptor_last |-> descriptors_open != '0)
    else $error("read descriptor received with none requested");

endmodule

bind cz_ring_fetch cz_ring_read_checker u_ring_read_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .m_axi_arlen  (m_axi_arlen),
  .m_axi_arvalid(m_axi_arvalid),
  .m_axi_arready(m_axi_arready),
  .m_axi_rvalid (m_axi_rvalid),
  .m_axi_rready (m_axi_rready)
);
