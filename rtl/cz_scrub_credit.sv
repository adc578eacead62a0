// Scrub credit

module cz_scrub_credit (
  input  logic clk,
  input  logic rst_n,
  input  logic enable,
  input  logic scrub_tick,
  input  logic take,
  output logic ready
);

  logic credit_q;

  // Keep one credit between ticks. A tick in the cycle a read takes the old
  // credit becomes the new one, and a tick over a waiting credit is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else if (take) begin
      credit_q <= credit_q && scrub_tick;
    end else begin
      credit_q <= credit_q || scrub_tick;
    end
  end

  assign ready = enable && (credit_q || scrub_tick);

endmodule
