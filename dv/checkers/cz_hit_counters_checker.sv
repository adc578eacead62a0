// Hit counter checker

module cz_hit_counters_checker
  import cz_acl_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [LANES-1:0]                      hit_valid,
  input logic [LANES-1:0][COUNTER_INDEX_W-1:0] hit_index,
  input logic                                  request_valid,
  input counter_request_t                      request,
  input logic                                  request_ready,
  input logic                                  response_valid,
  input counter_value_t                        response,
  input logic                                  init_done,
  input logic                                  ecc_corrected,
  input logic                                  ecc_uncorrectable
);

  // A lane inserts the request in its next cycle without a hit, which the
  // idle rule bounds, then the read-modify-write and the sum follow.
  localparam int unsigned RESPONSE_BOUND = 48;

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

  // The requester holds a request and its payload until it is taken
  cz_handshake_checker #(
    .WIDTH($bits(request)),
    .NAME ("counter request")
  ) u_request_held (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (request_valid),
    .ready  (request_ready),
    .payload(request)
  );

  // One request at a time, one response each
  logic outstanding;

  cz_response_checker #(
    .BOUND(RESPONSE_BOUND),
    .NAME ("counter request")
  ) u_response (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request_valid && request_ready),
    .response   (response_valid),
    .outstanding(outstanding)
  );

  assert_ready_idle: assert property (outstanding && !response_valid |-> !request_ready)
    else $error("counter request_ready while a request is outstanding");

  assert_ready_after_init: assert property (request_ready |-> init_done)
    else $error("counter request_ready during the initialization sweep");

  // Hits arrive only after the sweep, which would overwrite them
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assert_hit_after_init: assert property (hit_valid[lane] |-> init_done)
      else $error("lane %0d counter hit during the initialization sweep", lane);

    assert_hit_valid_known: assert property (!$isunknown(hit_valid[lane]))
      else $error("lane %0d counter hit valid unknown", lane);

    assert_hit_index_known: assert property (hit_valid[lane] |-> !$isunknown(hit_index[lane]))
      else $error("lane %0d counter hit index unknown", lane);
  end

  assert_outputs_known: assert property (
    !$isunknown({request_ready, response_valid, init_done, ecc_corrected, ecc_uncorrectable}))
    else $error("unknown hit counter output");

  assert_response_known: assert property (response_valid |-> !$isunknown(response))
    else $error("counter response unknown while valid");

  assert_event_one_class: assert property (!(ecc_corrected && ecc_uncorrectable))
    else $error("ECC event both corrected and uncorrectable");

endmodule

bind cz_hit_counters cz_hit_counters_checker u_hit_counters_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .hit_valid        (hit_valid),
  .hit_index        (hit_index),
  .request_valid    (request_valid),
  .request          (request),
  .request_ready    (request_ready),
  .response_valid   (response_valid),
  .response         (response),
  .init_done        (init_done),
  .ecc_corrected    (ecc_event.corrected),
  .ecc_uncorrectable(ecc_event.uncorrectable)
);
