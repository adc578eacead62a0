// AXI4-Lite register port checker

module cz_axil_checker #(
  localparam int unsigned COUNT_W = 16,
  // Cycles from a complete request to its response valid
  localparam int unsigned RESPONSE_CYCLES = 2
) (
  input logic        clk,
  input logic        rst_n,
  input logic        rst_sync_n,
  input logic        s_axil_awvalid,
  input logic        s_axil_awready,
  input logic        s_axil_wvalid,
  input logic        s_axil_wready,
  input logic [1:0]  s_axil_bresp,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic        s_axil_arvalid,
  input logic        s_axil_arready,
  input logic [31:0] s_axil_rdata,
  input logic [1:0]  s_axil_rresp,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready
);

  localparam logic [1:0] RESPONSE_EXOKAY = 2'b01;
  localparam logic [1:0] RESPONSE_DECERR = 2'b11;

  default clocking @(posedge clk); endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .reset_seen(reset_seen)
  );

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_sync_n || !reset_seen);

  // Keep every ready and valid low in reset, also in the cycle rst_n falls
  assert_quiet_in_reset: assert property (disable iff (!reset_seen)
    !(rst_n && rst_sync_n) |->
    !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
    else $error("AXI4-Lite ready or response valid high in reset");
  /* verilator lint_on SYNCASYNCNET */

  assert_outputs_known: assert property (
    !$isunknown({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid}))
    else $error("AXI4-Lite ready or response valid unknown");

  // Hold each response with its payload until taken
  logic [33:0] r_payload;

  assign r_payload = {s_axil_rdata, s_axil_rresp};

  cz_handshake_checker #(
    .WIDTH(2),
    .NAME ("B response")
  ) u_b_held (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .valid  (s_axil_bvalid),
    .ready  (s_axil_bready),
    .payload(s_axil_bresp)
  );

  cz_handshake_checker #(
    .WIDTH(34),
    .NAME ("R response")
  ) u_r_held (
    .clk    (clk),
    .rst_n  (rst_sync_n),
    .valid  (s_axil_rvalid),
    .ready  (s_axil_rready),
    .payload(r_payload)
  );

  assert_b_code: assert property (
    s_axil_bvalid |-> s_axil_bresp != RESPONSE_EXOKAY && s_axil_bresp != RESPONSE_DECERR)
    else $error("B response code %0d", s_axil_bresp);

  assert_r_code: assert property (
    s_axil_rvalid |-> s_axil_rresp != RESPONSE_EXOKAY && s_axil_rresp != RESPONSE_DECERR)
    else $error("R response code %0d", s_axil_rresp);

  // Count requests and responses
  logic               write_address_taken;
  logic               write_data_taken;
  logic               write_response_taken;
  logic               read_address_taken;
  logic               read_response_taken;
  logic [COUNT_W-1:0] write_addresses_q;
  logic [COUNT_W-1:0] write_data_q;
  logic [COUNT_W-1:0] write_responses_q;
  logic [COUNT_W-1:0] read_addresses_q;
  logic [COUNT_W-1:0] read_responses_q;
  logic [COUNT_W-1:0] writes_complete;
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] reads_open;

  assign write_address_taken = s_axil_awvalid && s_axil_awready;
  assign write_data_taken = s_axil_wvalid && s_axil_wready;
  assign write_response_taken = s_axil_bvalid && s_axil_bready;
  assign read_address_taken = s_axil_arvalid && s_axil_arready;
  assign read_response_taken = s_axil_rvalid && s_axil_rready;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      write_addresses_q <= '0;
      write_data_q <= '0;
      write_responses_q <= '0;
      read_addresses_q <= '0;
      read_responses_q <= '0;
    end else begin
      write_addresses_q <= write_addresses_q + COUNT_W'(write_address_taken);
      write_data_q <= write_data_q + COUNT_W'(write_data_taken);
      write_responses_q <= write_responses_q + COUNT_W'(write_response_taken);
      read_addresses_q <= read_addresses_q + COUNT_W'(read_address_taken);
      read_responses_q <= read_responses_q + COUNT_W'(read_response_taken);
    end
  end

  // A write is complete once both its address and its data are in
  assign writes_complete = (write_addresses_q - write_data_q) < (COUNT_W'(1) << (COUNT_W - 1)) ?
                           write_data_q : write_addresses_q;
  assign writes_open = writes_complete - write_responses_q;
  assign reads_open = read_addresses_q - read_responses_q;

  // One response per request, never ahead of it and never lost
  assert_b_requested: assert property (s_axil_bvalid |-> writes_open != '0)
    else $error("B response with no complete write outstanding");

  assert_r_requested: assert property (s_axil_rvalid |-> reads_open != '0)
    else $error("R response with no read outstanding");

  assert_b_follows: assert property (
    writes_open != '0 && !s_axil_bvalid |-> ##[1:RESPONSE_CYCLES] s_axil_bvalid)
    else $error("write outstanding without a B response");

  assert_r_follows: assert property (
    reads_open != '0 && !s_axil_rvalid |-> ##[1:RESPONSE_CYCLES] s_axil_rvalid)
    else $error("read outstanding without an R response");

endmodule

bind cz_acl_top cz_axil_checker u_axil_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .rst_sync_n    (rst_sync_n),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_wvalid (s_axil_wvalid),
  .s_axil_wready (s_axil_wready),
  .s_axil_bresp  (s_axil_bresp),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_bready (s_axil_bready),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_rdata  (s_axil_rdata),
  .s_axil_rresp  (s_axil_rresp),
  .s_axil_rvalid (s_axil_rvalid),
  .s_axil_rready (s_axil_rready)
);
