// Hit counter host side

module cz_hit_counter_host
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Host read and clear
  input  logic             request_valid,
  input  counter_request_t request,
  output logic             request_ready,
  output logic             response_valid,
  output counter_value_t   response,

  output logic       init_done,
  output logic       inject_taken,
  output ecc_event_t ecc_event,

  // Both banks, one per lane
  output logic                         bank_request_start,
  output counter_request_t             bank_request,
  input  logic             [LANES-1:0] bank_request_done,
  input  counter_value_t   [LANES-1:0] bank_request_value,
  input  logic             [LANES-1:0] bank_init_done,
  input  logic             [LANES-1:0] bank_inject_taken,
  input  ecc_event_t       [LANES-1:0] bank_event
);

  // Sum of two counter values, saturated at the field widths
  function automatic counter_value_t counter_sum(input counter_value_t first, input counter_value_t second);
    logic           [PACKET_COUNT_W:0] packet_sum;
    logic           [  BYTE_COUNT_W:0] byte_sum;
    counter_value_t                    total;
    packet_sum = {1'b0, first.packets} + {1'b0, second.packets};
    byte_sum = {1'b0, first.bytes} + {1'b0, second.bytes};
    total.packets = packet_sum[PACKET_COUNT_W] ? '1 : packet_sum[PACKET_COUNT_W-1:0];
    total.bytes = byte_sum[BYTE_COUNT_W] ? '1 : byte_sum[BYTE_COUNT_W-1:0];
    return total;
  endfunction

  // Wait for the sweep of both banks, which run it in step
  assign init_done = &bank_init_done;

  // Take one host request at a time
  logic                         request_busy_q;
  counter_request_t             request_q;
  logic             [LANES-1:0] request_captured_q;
  logic                         request_accept;
  logic                         request_complete;

  assign request_ready = init_done && !request_busy_q;
  assign request_accept = request_valid && request_ready;
  assign request_complete = request_busy_q && (&request_captured_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_busy_q <= 1'b0;
      request_captured_q <= '0;
    end else begin
      if (request_accept) begin
        request_busy_q <= 1'b1;
        request_captured_q <= '0;
      end else begin
        if (request_complete) begin
          request_busy_q <= 1'b0;
        end
        request_captured_q <= request_complete ? '0 : request_captured_q | bank_request_done;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_q <= request;
    end
  end

  // Start the request in both banks
  assign bank_request_start = request_accept;
  assign bank_request = request_q;

  // Sum both banks for the response
  logic           response_valid_q;
  counter_value_t response_q;
  counter_value_t response_sum;

  assign response_sum = counter_sum(bank_request_value[0], bank_request_value[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= request_complete;
    end
  end

  always_ff @(posedge clk) begin
    if (request_complete) begin
      response_q <= response_sum;
    end
  end

  assign response_valid = response_valid_q;
  assign response = response_q;

  // Combine the injection handshakes
  assign inject_taken = |bank_inject_taken;

  // Merge the two banks' reports, one per cycle. A bank reports an error in a
  // word once, because every operation writes the word back, so a count of
  // COUNTER_INDEX_W + 1 bits holds a report for every word of the bank.
  cz_ecc_event_merge #(
    .WAIT_W(COUNTER_INDEX_W + 1)
  ) u_event_merge (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_event(bank_event),
    .ecc_event (ecc_event)
  );

endmodule
