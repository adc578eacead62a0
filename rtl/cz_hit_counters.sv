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

  localparam int unsigned COUNTER_W = $bits(counter_value_t);
  localparam logic [COUNTER_INDEX_W-1:0] COUNTER_LAST = COUNTER_INDEX_W'(COUNTERS - 1);

  // Results of older operations still on their way to the RAM. A read sees a
  // write only from the cycle after it lands, and the write stage is four
  // cycles behind the read, so four results are kept.
  localparam int unsigned FORWARD_DEPTH = 4;

  typedef enum logic [1:0] {
    OPERATION_HIT,
    OPERATION_REQUEST,
    OPERATION_SCRUB
  } operation_kind_e;

  typedef struct packed {
    operation_kind_e            kind;
    logic                       clear;
    logic [COUNTER_INDEX_W-1:0] index;
    logic [LENGTH_W-1:0]        length;
  } operation_t;

  typedef struct packed {
    logic [COUNTER_INDEX_W-1:0] index;
    counter_value_t             value;
  } update_t;

  // Add with saturation at the field widths
  function automatic counter_value_t counter_add(input counter_value_t base, input logic [PACKET_COUNT_W-1:0] packets,
                                                 input logic [BYTE_COUNT_W-1:0] bytes);
    logic           [PACKET_COUNT_W:0] packet_sum;
    logic           [  BYTE_COUNT_W:0] byte_sum;
    counter_value_t                    total;
    packet_sum = {1'b0, base.packets} + {1'b0, packets};
    byte_sum = {1'b0, base.bytes} + {1'b0, bytes};
    total.packets = packet_sum[PACKET_COUNT_W] ? '1 : packet_sum[PACKET_COUNT_W-1:0];
    total.bytes = byte_sum[BYTE_COUNT_W] ? '1 : byte_sum[BYTE_COUNT_W-1:0];
    return total;
  endfunction

  // Initialization sweep of both banks
  logic                       init_done_q;
  logic [COUNTER_INDEX_W-1:0] init_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_address_q <= '0;
    end else if (!init_done_q) begin
      init_address_q <= init_address_q + 1'b1;
      if (init_address_q == COUNTER_LAST) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // Host request, one at a time
  logic                         request_busy_q;
  counter_request_t             request_q;
  logic             [LANES-1:0] request_pending_q;
  logic             [LANES-1:0] request_captured_q;
  counter_value_t   [LANES-1:0] request_value_q;
  logic             [LANES-1:0] request_issue;
  logic             [LANES-1:0] request_capture;
  counter_value_t   [LANES-1:0] request_capture_value;
  logic                         request_accept;
  logic                         request_complete;

  assign request_ready = init_done_q && !request_busy_q;
  assign request_accept = request_valid && request_ready;
  assign request_complete = request_busy_q && (&request_captured_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_busy_q <= 1'b0;
      request_pending_q <= '0;
      request_captured_q <= '0;
    end else begin
      if (request_accept) begin
        request_busy_q <= 1'b1;
        request_pending_q <= '1;
        request_captured_q <= '0;
      end else begin
        if (request_complete) begin
          request_busy_q <= 1'b0;
        end
        request_pending_q <= request_pending_q & ~request_issue;
        request_captured_q <= request_complete ? '0 : request_captured_q | request_capture;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) begin
      request_q <= request;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (request_capture[lane]) begin
        request_value_q[lane] <= request_capture_value[lane];
      end
    end
  end

  // Sum both banks for the response
  logic           response_valid_q;
  counter_value_t response_q;
  counter_value_t response_sum;

  assign response_sum = counter_add(request_value_q[0], request_value_q[1].packets, request_value_q[1].bytes);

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

  // Read-modify-write pipeline, one per lane bank
  logic       [LANES-1:0] bank_inject_taken;
  ecc_event_t [LANES-1:0] bank_event;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_bank
    localparam logic [MEMORY_ID_W-1:0] BANK_MEMORY = memory_id(MEMORY_COUNTER, lane, 0, 0);

    logic                             valid_p0;
    operation_t                       operation_p0;
    logic                             valid_p1;
    operation_t                       operation_p1;
    logic                             valid_p2;
    operation_t                       operation_p2;
    logic                             valid_p3;
    operation_t                       operation_p3;
    logic       [COUNTER_INDEX_W-1:0] scrub_address_q;
    logic                             scrub_credit_q;
    logic                             scrub_issue;

    // Pick this cycle's operation: hit, then host request, then scrub
    assign request_issue[lane] = init_done_q && !hit_valid[lane] && request_pending_q[lane];
    assign scrub_issue = init_done_q && !hit_valid[lane] && !request_pending_q[lane] && scrub_enable &&
                         (scrub_credit_q || scrub_tick);

    always_comb begin
      valid_p0 = 1'b1;
      operation_p0.kind = OPERATION_HIT;
      operation_p0.clear = 1'b0;
      operation_p0.index = hit_index[lane];
      operation_p0.length = hit_length[lane];
      if (hit_valid[lane]) begin
        valid_p0 = init_done_q;
      end else if (request_pending_q[lane]) begin
        valid_p0 = request_issue[lane];
        operation_p0.kind = OPERATION_REQUEST;
        operation_p0.clear = request_q.clear;
        operation_p0.index = request_q.index;
        operation_p0.length = '0;
      end else begin
        valid_p0 = scrub_issue;
        operation_p0.kind = OPERATION_SCRUB;
        operation_p0.index = scrub_address_q;
        operation_p0.length = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_address_q <= '0;
      end else if (scrub_issue) begin
        scrub_address_q <= scrub_address_q + 1'b1;
      end
    end

    // Hold one scrub tick until a free cycle takes it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scrub_credit_q <= 1'b0;
      end else if (scrub_issue) begin
        scrub_credit_q <= scrub_credit_q && scrub_tick;
      end else begin
        scrub_credit_q <= scrub_credit_q || scrub_tick;
      end
    end

    // Operation stages
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_p1 <= 1'b0;
        valid_p2 <= 1'b0;
        valid_p3 <= 1'b0;
      end else begin
        valid_p1 <= valid_p0;
        valid_p2 <= valid_p1;
        valid_p3 <= valid_p2;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_p0) begin
        operation_p1 <= operation_p0;
      end
      if (valid_p1) begin
        operation_p2 <= operation_p1;
      end
      if (valid_p2) begin
        operation_p3 <= operation_p2;
      end
    end

    // Counter bank
    logic                                 ram_read_valid;
    counter_value_t                       ram_read_data;
    logic                                 ram_read_corrected;
    logic                                 ram_read_uncorrectable;
    logic                                 ram_write_enable;
    logic           [COUNTER_INDEX_W-1:0] ram_write_address;
    counter_value_t                       ram_write_data;
    logic           [    FORWARD_DEPTH:1] update_valid_q;
    update_t        [    FORWARD_DEPTH:1] update_q;

    always_comb begin
      if (!init_done_q) begin
        ram_write_enable = 1'b1;
        ram_write_address = init_address_q;
        ram_write_data = '0;
      end else begin
        ram_write_enable = update_valid_q[1];
        ram_write_address = update_q[1].index;
        ram_write_data = update_q[1].value;
      end
    end

    logic [secded_check_bits(COUNTER_W)-1:0] ram_write_check;

    // Scrub write-backs go through the encoder, so the corrected check bits are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [secded_check_bits(COUNTER_W)-1:0] ram_read_check;
    /* verilator lint_on UNUSEDSIGNAL */

    // Encode the word as written
    cz_secded_encode #(
      .DATA_W(COUNTER_W)
    ) u_bank_encode (
      .data (ram_write_data),
      .check(ram_write_check)
    );

    cz_ecc_ram_1r1w #(
      .DATA_W(COUNTER_W),
      .DEPTH (COUNTERS)
    ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .memory            (BANK_MEMORY),
      .read_enable       (valid_p0),
      .read_address      (operation_p0.index),
      .read_valid        (ram_read_valid),
      .read_data         (ram_read_data),
      .read_check        (ram_read_check),
      .read_corrected    (ram_read_corrected),
      .read_uncorrectable(ram_read_uncorrectable),
      .write_enable      (ram_write_enable),
      .write_address     (ram_write_address),
      .write_code        ({ram_write_check, ram_write_data}),
      .inject            (inject),
      .inject_taken      (bank_inject_taken[lane])
    );

    // Compare with the operations that will sit in the forward registers
    // when this one computes, one cycle from now
    logic           [FORWARD_DEPTH:1] forward_match_p2;
    logic           [FORWARD_DEPTH:1] forward_match_p3;
    counter_value_t                   read_value_p3;
    logic                             read_corrected_p3;
    logic                             read_uncorrectable_p3;

    always_comb begin
      forward_match_p2[1] = valid_p3 && operation_p3.index == operation_p2.index;
      for (int unsigned age = 2; age <= FORWARD_DEPTH; age++) begin
        forward_match_p2[age] = update_valid_q[age-1] && update_q[age-1].index == operation_p2.index;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_p2) begin
        forward_match_p3 <= forward_match_p2;
        read_value_p3 <= ram_read_data;
        read_corrected_p3 <= ram_read_corrected;
        read_uncorrectable_p3 <= ram_read_uncorrectable;
      end
    end

    // Take the youngest in-flight result, else the word as read. An
    // uncorrectable word restarts from zero.
    counter_value_t base_p3;
    counter_value_t next_p3;
    logic           forwarded_p3;

    always_comb begin
      forwarded_p3 = |forward_match_p3;
      base_p3 = read_uncorrectable_p3 ? '0 : read_value_p3;
      for (int unsigned age = FORWARD_DEPTH; age >= 1; age--) begin
        if (forward_match_p3[age]) begin
          base_p3 = update_q[age].value;
        end
      end
    end

    always_comb begin
      unique case (operation_p3.kind)
        OPERATION_HIT: begin
          next_p3 = counter_add(base_p3, PACKET_COUNT_W'(1), BYTE_COUNT_W'(operation_p3.length));
        end
        OPERATION_REQUEST: begin
          next_p3 = operation_p3.clear ? '0 : base_p3;
        end
        default: begin
          next_p3 = base_p3;
        end
      endcase
    end

    assign request_capture[lane] = valid_p3 && operation_p3.kind == OPERATION_REQUEST;
    assign request_capture_value[lane] = base_p3;

    // Forward registers, the first one drives the write port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        update_valid_q <= '0;
      end else begin
        update_valid_q <= {update_valid_q[FORWARD_DEPTH-1:1], valid_p3};
      end
    end

    always_ff @(posedge clk) begin
      if (valid_p3) begin
        update_q[1].index <= operation_p3.index;
        update_q[1].value <= next_p3;
      end
      for (int unsigned age = 2; age <= FORWARD_DEPTH; age++) begin
        if (update_valid_q[age-1]) begin
          update_q[age] <= update_q[age-1];
        end
      end
    end

    // Report an error only when the word as read was used
    always_comb begin
      bank_event[lane].corrected = valid_p3 && !forwarded_p3 && read_corrected_p3;
      bank_event[lane].uncorrectable = valid_p3 && !forwarded_p3 && read_uncorrectable_p3;
      bank_event[lane].memory = BANK_MEMORY;
      bank_event[lane].address = 16'(operation_p3.index);
    end

    // The read flags carry their own valid
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_read_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_read_valid = ram_read_valid;
  end

  assign inject_taken = |bank_inject_taken;

  // Merge the two banks' reports, one per cycle. Each bank holds one report
  // while the other is sent, and the banks take turns when both wait.
  ecc_event_t [LANES-1:0] event_held_q;
  logic       [LANES-1:0] event_waiting;
  logic       [LANES-1:0] event_grant;
  logic                   event_turn_q;
  ecc_event_t             event_out_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      event_waiting[lane] = event_held_q[lane].corrected || event_held_q[lane].uncorrectable;
    end
    event_grant = '0;
    if (&event_waiting) begin
      event_grant[event_turn_q] = 1'b1;
    end else begin
      event_grant = event_waiting;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_held_q <= '0;
      event_turn_q <= 1'b0;
      event_out_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (bank_event[lane].corrected || bank_event[lane].uncorrectable) begin
          event_held_q[lane] <= bank_event[lane];
        end else if (event_grant[lane]) begin
          event_held_q[lane] <= '0;
        end
      end
      if (&event_waiting) begin
        event_turn_q <= !event_turn_q;
      end
      event_out_q <= event_grant[1] ? event_held_q[1] : event_grant[0] ? event_held_q[0] : '0;
    end
  end

  assign ecc_event = event_out_q;

endmodule
