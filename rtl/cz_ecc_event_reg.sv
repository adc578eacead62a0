// ECC event register

module cz_ecc_event_reg
  import cz_acl_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  input  ecc_event_t read_event,
  input  logic       location_load,
  output ecc_event_t ecc_event
);

  // Register the flags every cycle and the location when asked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event <= '0;
    end else begin
      ecc_event.corrected <= read_event.corrected;
      ecc_event.uncorrectable <= read_event.uncorrectable;
      if (location_load) begin
        ecc_event.memory <= read_event.memory;
        ecc_event.address <= read_event.address;
      end
    end
  end

endmodule
