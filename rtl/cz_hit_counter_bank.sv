// Hit counter bank of one lane

module cz_hit_counter_bank
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Memory identifier of this bank, strapped by the counters
  input logic [MEMORY_ID_W-1:0] bank_memory,

  // Hit from this lane's resolver at stage 20
  input logic                       hit_valid,
  input logic [COUNTER_INDEX_W-1:0] hit_index,
  input logic [       LENGTH_W-1:0] hit_length,

  // Host read and clear, held from the start pulse until done
  input  logic             request_start,
  input  counter_request_t request,
  output logic             request_done,
  output counter_value_t   request_value,

  input  logic scrub_enable,
  input  logic scrub_tick,
  output logic init_done,

  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event,

  // RAM group ports, loaded at stage 0 for reads and stage 5 for writes
  output logic [COUNTER_GROUPS-1:0]                     group_read_load_p0,
  output logic [COUNTER_WORD_W-1:0]                     group_read_address_p0,
  output logic [COUNTER_GROUPS-1:0]                     group_write_load_p5,
  output logic [COUNTER_WORD_W-1:0]                     group_write_address_p5,
  output logic [COUNTER_CODE_W-1:0]                     group_write_code_p5,
  input  logic [COUNTER_GROUPS-1:0][COUNTER_CODE_W-1:0] group_read_code_p2
);

  localparam int unsigned COUNTER_W = $bits(counter_value_t);
  localparam int unsigned CHECK_W = secded_check_bits(COUNTER_W);
  localparam int unsigned CODE_W = COUNTER_CODE_W;
  localparam int unsigned GROUP_W = $clog2(COUNTER_GROUPS);
  localparam int unsigned WORD_W = COUNTER_WORD_W;
  localparam logic [COUNTER_INDEX_W-1:0] COUNTER_LAST = COUNTER_INDEX_W'(COUNTERS - 1);

  // Results of older operations still on their way to the RAM. The read is
  // three cycles ahead of the compute stage and the write two cycles behind
  // it, so a read misses the results of the five operations before it.
  localparam int unsigned FORWARD_DEPTH = 5;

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

  // Initialization sweep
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

  // Host request waiting for a cycle without a hit
  logic request_pending_q;
  logic request_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
    end else if (request_start) begin
      request_pending_q <= 1'b1;
    end else if (request_issue) begin
      request_pending_q <= 1'b0;
    end
  end

  // Pick this cycle's operation: hit, then host request, then scrub
  logic                             valid_p0;
  operation_t                       operation_p0;
  logic       [COUNTER_INDEX_W-1:0] scrub_address_q;
  logic                             scrub_ready;
  logic                             scrub_issue;

  assign request_issue = init_done_q && !hit_valid && request_pending_q;
  assign scrub_issue = init_done_q && !hit_valid && !request_pending_q && scrub_ready;

  always_comb begin
    valid_p0 = 1'b1;
    operation_p0.kind = OPERATION_HIT;
    operation_p0.clear = 1'b0;
    operation_p0.index = hit_index;
    operation_p0.length = hit_length;
    if (hit_valid) begin
      valid_p0 = init_done_q;
    end else if (request_pending_q) begin
      valid_p0 = request_issue;
      operation_p0.kind = OPERATION_REQUEST;
      operation_p0.clear = request.clear;
      operation_p0.index = request.index;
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
  cz_scrub_credit u_scrub_credit (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (scrub_enable),
    .scrub_tick(scrub_tick),
    .take      (scrub_issue),
    .ready     (scrub_ready)
  );

  // Operation stages
  logic       valid_p1;
  operation_t operation_p1;
  logic       valid_p2;
  operation_t operation_p2;
  logic       valid_p3;
  operation_t operation_p3;
  logic       valid_p4;
  operation_t operation_p4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
    end else begin
      valid_p1 <= valid_p0;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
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
    if (valid_p3) begin
      operation_p4 <= operation_p3;
    end
  end

  // Write stage: the sweep, then the compute results
  logic           [    FORWARD_DEPTH:1] update_valid_q;
  update_t        [    FORWARD_DEPTH:1] update_q;
  logic                                 write_valid_p5;
  logic           [COUNTER_INDEX_W-1:0] write_index_p5;
  counter_value_t                       write_value_p5;
  logic           [        CHECK_W-1:0] write_check_p5;

  always_comb begin
    if (!init_done_q) begin
      write_valid_p5 = 1'b1;
      write_index_p5 = init_address_q;
      write_value_p5 = '0;
    end else begin
      write_valid_p5 = update_valid_q[1];
      write_index_p5 = update_q[1].index;
      write_value_p5 = update_q[1].value;
    end
  end

  // Encode the word as written
  cz_secded_encode #(
    .DATA_W(COUNTER_W)
  ) u_encode (
    .data (write_value_p5),
    .check(write_check_p5)
  );

  cz_ecc_inject #(
    .CODE_W(CODE_W)
  ) u_inject (
    .write          (write_valid_p5),
    .write_code     ({write_check_p5, write_value_p5}),
    .inject_selected(inject.memory == bank_memory),
    .inject         (inject),
    .inject_taken   (inject_taken),
    .ram_write_code (group_write_code_p5)
  );

  // Load the port registers of the group that holds the word
  for (genvar group = 0; group < COUNTER_GROUPS; group++) begin : g_load
    assign group_read_load_p0[group] = valid_p0 && operation_p0.index[WORD_W+:GROUP_W] == GROUP_W'(group);
    assign group_write_load_p5[group] = write_valid_p5 && write_index_p5[WORD_W+:GROUP_W] == GROUP_W'(group);
  end

  assign group_read_address_p0 = operation_p0.index[WORD_W-1:0];
  assign group_write_address_p5 = write_index_p5[WORD_W-1:0];

  // Select the group read at stage 1, then register and correct the word
  logic           [ CODE_W-1:0] read_code_p2;
  logic                         read_valid_p3;
  counter_value_t               read_data_p3;
  logic                         read_corrected_p3;
  logic                         read_uncorrectable_p3;

  // Scrub write-backs go through the encoder, so the corrected check bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [CHECK_W-1:0] read_check_p3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_code_p2 = group_read_code_p2[operation_p2.index[WORD_W+:GROUP_W]];

  cz_ecc_read_decode #(
    .DATA_W(COUNTER_W)
  ) u_decode (
    .clk               (clk),
    .rst_n             (rst_n),
    .read              (valid_p1),
    .ram_read_code     (read_code_p2),
    .read_valid        (read_valid_p3),
    .read_data         (read_data_p3),
    .read_check        (read_check_p3),
    .read_corrected    (read_corrected_p3),
    .read_uncorrectable(read_uncorrectable_p3)
  );

  // Compare with the operations that will sit in the forward registers
  // when this one computes, one cycle from now
  logic           [FORWARD_DEPTH:1] forward_match_p3;
  logic           [FORWARD_DEPTH:1] forward_match_p4;
  counter_value_t                   read_value_p4;
  logic                             read_corrected_p4;
  logic                             read_uncorrectable_p4;

  always_comb begin
    forward_match_p3[1] = valid_p4 && operation_p4.index == operation_p3.index;
    for (int unsigned age = 2; age <= FORWARD_DEPTH; age++) begin
      forward_match_p3[age] = update_valid_q[age-1] && update_q[age-1].index == operation_p3.index;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      forward_match_p4 <= forward_match_p3;
      read_value_p4 <= read_data_p3;
      read_corrected_p4 <= read_corrected_p3;
      read_uncorrectable_p4 <= read_uncorrectable_p3;
    end
  end

  // Take the youngest in-flight result, else the word as read. An
  // uncorrectable word restarts from zero.
  counter_value_t base_p4;
  counter_value_t next_p4;
  logic           forwarded_p4;

  always_comb begin
    forwarded_p4 = |forward_match_p4;
    base_p4 = read_uncorrectable_p4 ? '0 : read_value_p4;
    for (int unsigned age = FORWARD_DEPTH; age >= 1; age--) begin
      if (forward_match_p4[age]) begin
        base_p4 = update_q[age].value;
      end
    end
  end

  always_comb begin
    unique case (operation_p4.kind)
      OPERATION_HIT: begin
        next_p4 = counter_add(base_p4, PACKET_COUNT_W'(1), BYTE_COUNT_W'(operation_p4.length));
      end
      OPERATION_REQUEST: begin
        next_p4 = operation_p4.clear ? '0 : base_p4;
      end
      default: begin
        next_p4 = base_p4;
      end
    endcase
  end

  // Forward registers, the first one feeds the write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= '0;
    end else begin
      update_valid_q <= {update_valid_q[FORWARD_DEPTH-1:1], valid_p4};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p4) begin
      update_q[1].index <= operation_p4.index;
      update_q[1].value <= next_p4;
    end
    for (int unsigned age = 2; age <= FORWARD_DEPTH; age++) begin
      if (update_valid_q[age-1]) begin
        update_q[age] <= update_q[age-1];
      end
    end
  end

  // Hand the value before any clear to the host side
  logic           request_done_q;
  counter_value_t request_value_q;
  logic           request_capture_p4;

  assign request_capture_p4 = valid_p4 && operation_p4.kind == OPERATION_REQUEST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_done_q <= 1'b0;
    end else begin
      request_done_q <= request_capture_p4;
    end
  end

  always_ff @(posedge clk) begin
    if (request_capture_p4) begin
      request_value_q <= base_p4;
    end
  end

  assign request_done = request_done_q;
  assign request_value = request_value_q;

  // Report an error only when the word as read was used
  ecc_event_t bank_event;


  always_comb begin
    bank_event.corrected = valid_p4 && !forwarded_p4 && read_corrected_p4;
    bank_event.uncorrectable = valid_p4 && !forwarded_p4 && read_uncorrectable_p4;
    bank_event.memory = bank_memory;
    bank_event.address = ECC_EVENT_ADDRESS_W'(operation_p4.index);
  end

  cz_ecc_event_reg u_ecc_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_event   (bank_event),
    .location_load(valid_p4),
    .ecc_event    (ecc_event)
  );

  // The read flags carry their own valid
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_read_valid = read_valid_p3;

endmodule
