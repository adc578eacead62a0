// Command and completion ring manager

module cz_ring_fetch
  import cz_acl_pkg::*;
  import cz_ring_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic init_done,

  // Ring registers
  input  logic                      ring_enable,
  input  logic [RING_ADDRESS_W-1:0] command_base,
  input  logic [   RING_SIZE_W-1:0] command_size,
  input  logic [  RING_INDEX_W-1:0] command_tail,
  input  logic [RING_ADDRESS_W-1:0] completion_base,
  input  logic [   RING_SIZE_W-1:0] completion_size,
  input  logic [  RING_INDEX_W-1:0] completion_head,
  input  logic                      error_clear,
  output logic [  RING_INDEX_W-1:0] command_head,
  output logic [  RING_INDEX_W-1:0] completion_tail,
  output logic                      running,
  output logic                      stopped,
  output logic [   BUS_ERROR_W-1:0] error,
  output logic [RING_ADDRESS_W-1:0] error_address,
  output logic                      completion_written,

  // Update engine
  output logic        command_valid,
  output command_t    command,
  input  logic        command_ready,
  input  logic        completion_valid,
  input  completion_t completion,
  output logic        completion_ready,

  // AXI4 manager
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
  output logic                      m_axi_bready,
  output logic [RING_ADDRESS_W-1:0] m_axi_araddr,
  output logic [               7:0] m_axi_arlen,
  output logic [               2:0] m_axi_arsize,
  output logic [               1:0] m_axi_arburst,
  output logic [               3:0] m_axi_arcache,
  output logic [               2:0] m_axi_arprot,
  output logic                      m_axi_arvalid,
  input  logic                      m_axi_arready,
  input  logic [        BEAT_W-1:0] m_axi_rdata,
  input  logic [               1:0] m_axi_rresp,
  input  logic                      m_axi_rlast,
  input  logic                      m_axi_rvalid,
  output logic                      m_axi_rready,

  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  logic [RING_ADDRESS_W-1:0] write_error_address;
  logic                      reader_bvalid;

  // Command ring, read channels and the descriptor buffer. The reader also
  // watches the B channel, because a write error stops the ring. The writer
  // hides from it the responses drained after a write error.

  cz_descriptor_reader u_reader (
    .clk                (clk),
    .rst_n              (rst_n),
    .init_done          (init_done),
    .ring_enable        (ring_enable),
    .command_base       (command_base),
    .command_size       (command_size),
    .command_tail       (command_tail),
    .error_clear        (error_clear),
    .command_head       (command_head),
    .running            (running),
    .stopped            (stopped),
    .error              (error),
    .error_address      (error_address),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (reader_bvalid),
    .write_error_address(write_error_address),
    .command_valid      (command_valid),
    .command            (command),
    .command_ready      (command_ready),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .inject             (inject),
    .inject_taken       (inject_taken),
    .ecc_event          (ecc_event)
  );

  // Completion ring and write channels
  cz_completion_writer u_writer (
    .clk                (clk),
    .rst_n              (rst_n),
    .completion_base    (completion_base),
    .completion_size    (completion_size),
    .completion_head    (completion_head),
    .error_clear        (error_clear),
    .completion_tail    (completion_tail),
    .completion_written (completion_written),
    .write_error_address(write_error_address),
    .reader_bvalid      (reader_bvalid),
    .completion_valid   (completion_valid),
    .completion         (completion),
    .completion_ready   (completion_ready),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bresp        (m_axi_bresp),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready)
  );

endmodule
