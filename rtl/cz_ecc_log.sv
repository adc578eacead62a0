// ECC event counters and last error location

module cz_ecc_log
  import cz_acl_pkg::*;
#(
  parameter int unsigned ECC_SOURCES = 2
) (
  input logic clk,
  input logic rst_n,

  input ecc_event_t [ECC_SOURCES-1:0] ecc_event,

  // Host clears, one cycle each
  input logic clear_corrected,
  input logic clear_uncorrectable,

  output logic [                   31:0] corrected_count,
  output logic [                   31:0] uncorrectable_count,
  output logic                           last_uncorrectable,
  output logic [        MEMORY_ID_W-1:0] last_memory,
  output logic [ECC_EVENT_ADDRESS_W-1:0] last_address,
  output logic                           corrected_seen,
  output logic                           uncorrectable_seen
);

  localparam int unsigned ECC_COUNT_W = $clog2(ECC_SOURCES + 1);
  localparam int unsigned SOURCE_W = ECC_SOURCES > 1 ? $clog2(ECC_SOURCES) : 1;

  // Saturating 32-bit event count
  function automatic logic [31:0] saturating_add(input logic [31:0] count, input logic [ECC_COUNT_W-1:0] increment);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Count and pick the reported events
  logic [ECC_COUNT_W-1:0] ecc_corrected_sum;
  logic [ECC_COUNT_W-1:0] ecc_uncorrectable_sum;
  logic                   ecc_any;
  logic [   SOURCE_W-1:0] ecc_pick;
  logic                   ecc_pick_uncorrectable;

  always_comb begin
    ecc_corrected_sum = '0;
    ecc_uncorrectable_sum = '0;
    for (int unsigned source = 0; source < ECC_SOURCES; source++) begin
      ecc_corrected_sum = ecc_corrected_sum + ECC_COUNT_W'(ecc_event[source].corrected);
      ecc_uncorrectable_sum = ecc_uncorrectable_sum + ECC_COUNT_W'(ecc_event[source].uncorrectable);
    end
  end

  // An uncorrectable event is logged ahead of a corrected one in the same
  // cycle; among equals the lowest source wins.
  always_comb begin
    ecc_any = 1'b0;
    ecc_pick = '0;
    ecc_pick_uncorrectable = 1'b0;
    for (int source = ECC_SOURCES - 1; source >= 0; source--) begin
      if (ecc_event[source].corrected) begin
        ecc_any = 1'b1;
        ecc_pick = SOURCE_W'(source);
      end
    end
    for (int source = ECC_SOURCES - 1; source >= 0; source--) begin
      if (ecc_event[source].uncorrectable) begin
        ecc_any = 1'b1;
        ecc_pick = SOURCE_W'(source);
        ecc_pick_uncorrectable = 1'b1;
      end
    end
  end

  // Register the event summary
  logic [        ECC_COUNT_W-1:0] ecc_corrected_sum_q;
  logic [        ECC_COUNT_W-1:0] ecc_uncorrectable_sum_q;
  logic                           ecc_any_q;
  logic                           ecc_pick_uncorrectable_q;
  logic [        MEMORY_ID_W-1:0] ecc_pick_memory_q;
  logic [ECC_EVENT_ADDRESS_W-1:0] ecc_pick_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_sum_q <= '0;
      ecc_uncorrectable_sum_q <= '0;
      ecc_any_q <= 1'b0;
    end else begin
      ecc_corrected_sum_q <= ecc_corrected_sum;
      ecc_uncorrectable_sum_q <= ecc_uncorrectable_sum;
      ecc_any_q <= ecc_any;
    end
  end

  always_ff @(posedge clk) begin
    if (ecc_any) begin
      ecc_pick_uncorrectable_q <= ecc_pick_uncorrectable;
      ecc_pick_memory_q <= ecc_event[ecc_pick].memory;
      ecc_pick_address_q <= ecc_event[ecc_pick].address;
    end
  end

  // Event counters and last location. A clearing write keeps the events
  // of its own cycle, so none is lost.
  logic [                   31:0] ecc_corrected_count_q;
  logic [                   31:0] ecc_uncorrectable_count_q;
  logic                           ecc_last_uncorrectable_q;
  logic [        MEMORY_ID_W-1:0] ecc_last_memory_q;
  logic [ECC_EVENT_ADDRESS_W-1:0] ecc_last_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_count_q <= '0;
      ecc_uncorrectable_count_q <= '0;
      ecc_last_uncorrectable_q <= 1'b0;
      ecc_last_memory_q <= '0;
      ecc_last_address_q <= '0;
    end else begin
      if (clear_corrected) begin
        ecc_corrected_count_q <= 32'(ecc_corrected_sum_q);
      end else if (ecc_corrected_sum_q != '0) begin
        ecc_corrected_count_q <= saturating_add(ecc_corrected_count_q, ecc_corrected_sum_q);
      end
      if (clear_uncorrectable) begin
        ecc_uncorrectable_count_q <= 32'(ecc_uncorrectable_sum_q);
      end else if (ecc_uncorrectable_sum_q != '0) begin
        ecc_uncorrectable_count_q <= saturating_add(ecc_uncorrectable_count_q, ecc_uncorrectable_sum_q);
      end
      if (ecc_any_q) begin
        ecc_last_uncorrectable_q <= ecc_pick_uncorrectable_q;
        ecc_last_memory_q <= ecc_pick_memory_q;
        ecc_last_address_q <= ecc_pick_address_q;
      end
    end
  end

  assign corrected_count = ecc_corrected_count_q;
  assign uncorrectable_count = ecc_uncorrectable_count_q;
  assign last_uncorrectable = ecc_last_uncorrectable_q;
  assign last_memory = ecc_last_memory_q;
  assign last_address = ecc_last_address_q;
  assign corrected_seen = ecc_corrected_sum_q != '0;
  assign uncorrectable_seen = ecc_uncorrectable_sum_q != '0;

endmodule
