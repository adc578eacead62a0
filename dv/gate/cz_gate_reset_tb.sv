// Gate-level reset bench

`timescale 1ns / 1ps

module cz_gate_reset_tb;

  localparam int RESET_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n;
  always #1.5 clk = ~clk;

  // Parser and AXI inputs held idle
  logic [1:0]   parser_acl_valid = '0;
  logic [639:0] parser_acl_key = '0;
  logic [1:0]   parser_acl_profile = '0;
  logic [27:0]  parser_acl_length = '0;
  logic [31:0]  parser_acl_tag = '0;
  logic [15:0]  s_axil_awaddr = '0;
  logic [2:0]   s_axil_awprot = '0;
  logic         s_axil_awvalid = 1'b0;
  logic [31:0]  s_axil_wdata = '0;
  logic [3:0]   s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_bready = 1'b0;
  logic [15:0]  s_axil_araddr = '0;
  logic [2:0]   s_axil_arprot = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_rready = 1'b0;
  logic         m_axi_awready = 1'b0;
  logic         m_axi_wready = 1'b0;
  logic [1:0]   m_axi_bresp = '0;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_arready = 1'b0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0]   m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_rvalid = 1'b0;

  // Outputs
  wire          acl_parser_ready;
  wire [1:0]    acl_action_valid;
  wire [31:0]   acl_action_tag;
  wire [1:0]    acl_action_hit;
  wire [29:0]   acl_action_rule_id;
  wire [127:0]  acl_action_action;
  wire [1:0]    acl_action_error;
  wire [15:0]   acl_action_epoch;
  wire          s_axil_awready;
  wire          s_axil_wready;
  wire [1:0]    s_axil_bresp;
  wire          s_axil_bvalid;
  wire          s_axil_arready;
  wire [31:0]   s_axil_rdata;
  wire [1:0]    s_axil_rresp;
  wire          s_axil_rvalid;
  wire [63:0]   m_axi_awaddr;
  wire [7:0]    m_axi_awlen;
  wire [2:0]    m_axi_awsize;
  wire [1:0]    m_axi_awburst;
  wire [3:0]    m_axi_awcache;
  wire [2:0]    m_axi_awprot;
  wire          m_axi_awvalid;
  wire [127:0]  m_axi_wdata;
  wire [15:0]   m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_bready;
  wire [63:0]   m_axi_araddr;
  wire [7:0]    m_axi_arlen;
  wire [2:0]    m_axi_arsize;
  wire [1:0]    m_axi_arburst;
  wire [3:0]    m_axi_arcache;
  wire [2:0]    m_axi_arprot;
  wire          m_axi_arvalid;
  wire          m_axi_rready;
  wire          irq;

  cz_acl_top u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .acl_parser_ready  (acl_parser_ready),
    .parser_acl_valid  (parser_acl_valid),
    .parser_acl_key    (parser_acl_key),
    .parser_acl_profile(parser_acl_profile),
    .parser_acl_length (parser_acl_length),
    .parser_acl_tag    (parser_acl_tag),
    .acl_action_valid  (acl_action_valid),
    .acl_action_tag    (acl_action_tag),
    .acl_action_hit    (acl_action_hit),
    .acl_action_rule_id(acl_action_rule_id),
    .acl_action_action (acl_action_action),
    .acl_action_error  (acl_action_error),
    .acl_action_epoch  (acl_action_epoch),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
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
    .irq               (irq)
  );

  int check_cycles;
  int errors = 0;

  // Count an unknown control output
  task automatic check_known(input string name, input logic value, input int cycle);
    if (value !== 1'b0 && value !== 1'b1) begin
      if (errors < 20) $display("gate reset: cycle %0d, %s is %b", cycle, name, value);
      errors++;
    end
  endtask

  // Hold reset from X, release it and watch the control outputs
  initial begin
    if (!$value$plusargs("CZ_GATE_CYCLES=%d", check_cycles)) check_cycles = 200;
    rst_n = 1'b0;
    $display("gate reset: reset asserted for %0d cycles, every flop starts at X", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("gate reset: reset released, checking %0d cycles", check_cycles);

    for (int cycle = 0; cycle < check_cycles; cycle++) begin
      @(negedge clk);
      check_known("acl_parser_ready", acl_parser_ready, cycle);
      check_known("acl_action_valid[0]", acl_action_valid[0], cycle);
      check_known("acl_action_valid[1]", acl_action_valid[1], cycle);
      check_known("s_axil_awready", s_axil_awready, cycle);
      check_known("s_axil_wready", s_axil_wready, cycle);
      check_known("s_axil_bvalid", s_axil_bvalid, cycle);
      check_known("s_axil_arready", s_axil_arready, cycle);
      check_known("s_axil_rvalid", s_axil_rvalid, cycle);
      check_known("m_axi_awvalid", m_axi_awvalid, cycle);
      check_known("m_axi_wvalid", m_axi_wvalid, cycle);
      check_known("m_axi_bready", m_axi_bready, cycle);
      check_known("m_axi_arvalid", m_axi_arvalid, cycle);
      check_known("m_axi_rready", m_axi_rready, cycle);
      check_known("irq", irq, cycle);
      if (cycle % 50 == 0) $display("gate reset: cycle %0d, parser ready %b, irq %b", cycle, acl_parser_ready, irq);
    end

    if (errors == 0) $display("gate reset: PASS, every control output known for %0d cycles after reset", check_cycles);
    else $display("gate reset: FAIL, %0d unknown control output samples", errors);
    $finish;
  end

endmodule
