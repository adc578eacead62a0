// ECC event merge of the two lanes

module cz_ecc_event_merge
  import cz_acl_pkg::*;
#(
  parameter int unsigned WAIT_W = 16
) (
  input logic clk,
  input logic rst_n,

  input  ecc_event_t [LANES-1:0] lane_event,
  output ecc_event_t             ecc_event
);

  if (LANES != 2) begin : g_lanes
    $error("the event merge takes turns between exactly two lanes");
  end
  if (WAIT_W < 1 || WAIT_W > 24) begin : g_wait_width
    $error("WAIT_W must be from 1 to 24");
  end

  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_CORRECTED = 0;
  localparam int unsigned KIND_UNCORRECTABLE = 1;
  localparam logic [WAIT_W-1:0] WAIT_FULL = '1;

  typedef struct packed {
    logic [MEMORY_ID_W-1:0]         memory;
    logic [ECC_EVENT_ADDRESS_W-1:0] address;
  } report_location_t;

  // Reports arriving in this cycle
  logic             [LANES-1:0][KINDS-1:0] arrive;
  report_location_t [LANES-1:0]            arrive_location;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      arrive[lane][KIND_CORRECTED] = lane_event[lane].corrected;
      arrive[lane][KIND_UNCORRECTABLE] = lane_event[lane].uncorrectable;
      arrive_location[lane].memory = lane_event[lane].memory;
      arrive_location[lane].address = lane_event[lane].address;
    end
  end

  // Waiting reports, counted per lane and kind, with the latest location
  logic             [LANES-1:0][KINDS-1:0][WAIT_W-1:0] waiting_q;
  report_location_t [LANES-1:0][KINDS-1:0]             location_q;
  logic             [LANES-1:0][KINDS-1:0]             ready;
  report_location_t [LANES-1:0][KINDS-1:0]             ready_location;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        ready[lane][kind] = arrive[lane][kind] || waiting_q[lane][kind] != '0;
        ready_location[lane][kind] = arrive[lane][kind] ? arrive_location[lane] : location_q[lane][kind];
      end
    end
  end

  // Send one report per cycle, uncorrectable first, the lanes in turn
  logic                        turn_q;
  logic                        send_kind;
  logic [LANES-1:0]            kind_ready;
  logic                        send_lane;
  logic                        send;
  logic [LANES-1:0][KINDS-1:0] grant;

  always_comb begin
    send_kind = 1'(KIND_CORRECTED);
    if (ready[0][KIND_UNCORRECTABLE] || ready[1][KIND_UNCORRECTABLE]) begin
      send_kind = 1'(KIND_UNCORRECTABLE);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      kind_ready[lane] = ready[lane][send_kind];
    end
    send = |kind_ready;
    send_lane = &kind_ready ? turn_q : kind_ready[1];
    grant = '0;
    grant[send_lane][send_kind] = send;
  end

  // Count each report in when it is not sent at once. A full count drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      turn_q <= 1'b0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned kind = 0; kind < KINDS; kind++) begin
          if (arrive[lane][kind] && !grant[lane][kind] && waiting_q[lane][kind] != WAIT_FULL) begin
            waiting_q[lane][kind] <= waiting_q[lane][kind] + 1'b1;
          end else if (!arrive[lane][kind] && grant[lane][kind]) begin
            waiting_q[lane][kind] <= waiting_q[lane][kind] - 1'b1;
          end
        end
      end
      if (send) begin
        turn_q <= !send_lane;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned kind = 0; kind < KINDS; kind++) begin
        if (arrive[lane][kind]) begin
          location_q[lane][kind] <= arrive_location[lane];
        end
      end
    end
  end

  // Register the report sent
  report_location_t send_location;

  assign send_location = ready_location[send_lane][send_kind];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event.corrected <= send && send_kind == 1'(KIND_CORRECTED);
      ecc_event.uncorrectable <= send && send_kind == 1'(KIND_UNCORRECTABLE);
      if (send) begin
        ecc_event.memory <= send_location.memory;
        ecc_event.address <= send_location.address;
      end
    end
  end

endmodule
