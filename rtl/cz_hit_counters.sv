// Hit counters

module cz_hit_counters
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Hits from the resolvers at stage 20
  input logic [LANES-1:0]                      hit_valid,
  input logic [LANES-1:0][COUNTER_INDEX_W-1:0] hit_index,
  input logic [LANES-1:0][       LENGTH_W-1:0] hit_length,

  // Host read and clear
  input  logic             request_valid,
  input  counter_request_t request,
  output logic             request_ready,
  output logic             response_valid,
  output counter_value_t   response,

  input  logic scrub_enable,
  input  logic scrub_tick,
  output logic init_done,

  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  // Host side
  logic                         host_bank_request_start;
  counter_request_t             host_bank_request;
  logic             [LANES-1:0] bank_host_request_done;
  counter_value_t   [LANES-1:0] bank_host_request_value;
  logic             [LANES-1:0] bank_host_init_done;
  logic             [LANES-1:0] bank_host_inject_taken;
  ecc_event_t       [LANES-1:0] bank_host_event;

  cz_hit_counter_host u_host (
    .clk               (clk),
    .rst_n             (rst_n),
    .request_valid     (request_valid),
    .request           (request),
    .request_ready     (request_ready),
    .response_valid    (response_valid),
    .response          (response),
    .init_done         (init_done),
    .inject_taken      (inject_taken),
    .ecc_event         (ecc_event),
    .bank_request_start(host_bank_request_start),
    .bank_request      (host_bank_request),
    .bank_request_done (bank_host_request_done),
    .bank_request_value(bank_host_request_value),
    .bank_init_done    (bank_host_init_done),
    .bank_inject_taken (bank_host_inject_taken),
    .bank_event        (bank_host_event)
  );

  // One bank per lane, with its sixteen RAM groups of 1,024 words beside it
  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    logic [COUNTER_GROUPS-1:0]                     bank_group_read_load_p0;
    logic [COUNTER_WORD_W-1:0]                     bank_group_read_address_p0;
    logic [COUNTER_GROUPS-1:0]                     bank_group_write_load_p5;
    logic [COUNTER_WORD_W-1:0]                     bank_group_write_address_p5;
    logic [COUNTER_CODE_W-1:0]                     bank_group_write_code_p5;
    logic [COUNTER_GROUPS-1:0][COUNTER_CODE_W-1:0] group_bank_read_code_p2;

    cz_hit_counter_bank u_bank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .bank_memory           (memory_id(MEMORY_COUNTER, lane, 0, 0)),
      .hit_valid             (hit_valid[lane]),
      .hit_index             (hit_index[lane]),
      .hit_length            (hit_length[lane]),
      .request_start         (host_bank_request_start),
      .request               (host_bank_request),
      .request_done          (bank_host_request_done[lane]),
      .request_value         (bank_host_request_value[lane]),
      .scrub_enable          (scrub_enable),
      .scrub_tick            (scrub_tick),
      .init_done             (bank_host_init_done[lane]),
      .inject                (inject),
      .inject_taken          (bank_host_inject_taken[lane]),
      .ecc_event             (bank_host_event[lane]),
      .group_read_load_p0    (bank_group_read_load_p0),
      .group_read_address_p0 (bank_group_read_address_p0),
      .group_write_load_p5   (bank_group_write_load_p5),
      .group_write_address_p5(bank_group_write_address_p5),
      .group_write_code_p5   (bank_group_write_code_p5),
      .group_read_code_p2    (group_bank_read_code_p2)
    );

    for (genvar group = 0; group < COUNTER_GROUPS; group++) begin : g_group
      cz_hit_counter_group #(
        .WIDTH(COUNTER_CODE_W),
        .DEPTH(COUNTER_GROUP_WORDS)
      ) u_group (
        .clk          (clk),
        .rst_n        (rst_n),
        .read_load    (bank_group_read_load_p0[group]),
        .read_address (bank_group_read_address_p0),
        .read_data    (group_bank_read_code_p2[group]),
        .write_load   (bank_group_write_load_p5[group]),
        .write_address(bank_group_write_address_p5),
        .write_data   (bank_group_write_code_p5)
      );
    end
  end

endmodule
