// Lookup latency proof on the top level

module cz_lookup_latency_formal
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREES    = 2,
  parameter int unsigned LEAVES   = 64,
  parameter int unsigned SLOTS    = 8,
  parameter int unsigned OVERFLOW = 32
) (
  input logic clk,
  input logic rst_n,

  input logic [LANES-1:0]               parser_acl_valid,
  input logic [LANES-1:0][   KEY_W-1:0] parser_acl_key,
  input logic [LANES-1:0]               parser_acl_profile,
  input logic [LANES-1:0][LENGTH_W-1:0] parser_acl_length,
  input logic [LANES-1:0][   TAG_W-1:0] parser_acl_tag,

  input logic [15:0] s_axil_awaddr,
  input logic [ 2:0] s_axil_awprot,
  input logic        s_axil_awvalid,
  input logic [31:0] s_axil_wdata,
  input logic [ 3:0] s_axil_wstrb,
  input logic        s_axil_wvalid,
  input logic        s_axil_bready,
  input logic [15:0] s_axil_araddr,
  input logic [ 2:0] s_axil_arprot,
  input logic        s_axil_arvalid,
  input logic        s_axil_rready,

  input logic         m_axi_awready,
  input logic         m_axi_wready,
  input logic [  1:0] m_axi_bresp,
  input logic         m_axi_bvalid,
  input logic         m_axi_arready,
  input logic [127:0] m_axi_rdata,
  input logic [  1:0] m_axi_rresp,
  input logic         m_axi_rlast,
  input logic         m_axi_rvalid
);

  logic                        acl_parser_ready;
  logic [LANES-1:0]            acl_action_valid;
  logic [LANES-1:0][TAG_W-1:0] acl_action_tag;

  cz_acl_top #(
    .TREES   (TREES),
    .LEAVES  (LEAVES),
    .SLOTS   (SLOTS),
    .OVERFLOW(OVERFLOW)
  ) u_top (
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
    .acl_action_hit    (),
    .acl_action_rule_id(),
    .acl_action_action (),
    .acl_action_error  (),
    .acl_action_epoch  (),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_awprot     (s_axil_awprot),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_wstrb      (s_axil_wstrb),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (),
    .s_axil_bresp      (),
    .s_axil_bvalid     (),
    .s_axil_bready     (s_axil_bready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_arprot     (s_axil_arprot),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (),
    .s_axil_rdata      (),
    .s_axil_rresp      (),
    .s_axil_rvalid     (),
    .s_axil_rready     (s_axil_rready),
    .m_axi_awaddr      (),
    .m_axi_awlen       (),
    .m_axi_awsize      (),
    .m_axi_awburst     (),
    .m_axi_awcache     (),
    .m_axi_awprot      (),
    .m_axi_awvalid     (),
    .m_axi_awready     (m_axi_awready),
    .m_axi_wdata       (),
    .m_axi_wstrb       (),
    .m_axi_wlast       (),
    .m_axi_wvalid      (),
    .m_axi_wready      (m_axi_wready),
    .m_axi_bresp       (m_axi_bresp),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (),
    .m_axi_araddr      (),
    .m_axi_arlen       (),
    .m_axi_arsize      (),
    .m_axi_arburst     (),
    .m_axi_arcache     (),
    .m_axi_arprot      (),
    .m_axi_arvalid     (),
    .m_axi_arready     (m_axi_arready),
    .m_axi_rdata       (m_axi_rdata),
    .m_axi_rresp       (m_axi_rresp),
    .m_axi_rlast       (m_axi_rlast),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (),
    .irq               ()
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  // Record every accepted lookup until its result is due
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic                                 accepted;
    logic [LOOKUP_LATENCY-1:0]            expected_valid_q;
    logic [LOOKUP_LATENCY-1:0][TAG_W-1:0] expected_tag_q;

    assign accepted = parser_acl_valid[lane] && acl_parser_ready;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_valid_q <= '0;
      end else begin
        expected_valid_q <= {expected_valid_q, accepted};
      end
    end

    always_ff @(posedge clk) begin
      expected_tag_q <= {expected_tag_q, parser_acl_tag[lane]};
    end

    // One result per lookup, exactly 24 cycles later, in order
    always_comb begin
      if (rst_n && !first_q) begin
        assert (acl_action_valid[lane] == expected_valid_q[LOOKUP_LATENCY-1]);
        assert (!expected_valid_q[LOOKUP_LATENCY-1] || acl_action_tag[lane] == expected_tag_q[LOOKUP_LATENCY-1]);
      end
    end
  end

endmodule
