// Key intake, one lane

module cz_key_intake
  import cz_acl_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input logic                in_valid_s0,
  input logic                in_profile_s0,
  input logic [LENGTH_W-1:0] in_length_s0,
  input logic [   TAG_W-1:0] in_tag_s0,
  input logic [   KEY_W-1:0] in_key_s0,

  input logic ready,
  input logic parity,
  input logic init_done,

  output logic    out_valid_s2,
  output lookup_t out_lookup_s2,

  output logic idle_violation
);

  localparam int unsigned WINDOW_W = 4;
  localparam logic [KEY_W-1:0] V4_KEY_BITS = {{(KEY_W - V4_USED_W) {1'b0}}, {V4_USED_W{1'b1}}};

  // Register the lookup from the port
  logic    accept_s0;
  logic    in_valid_s1;
  lookup_t in_lookup_s1;

  assign accept_s0 = in_valid_s0 && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s1 <= 1'b0;
    end else begin
      in_valid_s1 <= accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      in_lookup_s1.profile <= in_profile_s0;
      in_lookup_s1.parity <= parity;
      in_lookup_s1.bypass <= !init_done;
      in_lookup_s1.length <= in_length_s0;
      in_lookup_s1.tag <= in_tag_s0;
      in_lookup_s1.key <= in_key_s0;
    end
  end

  // Zero the key bits outside the profile
  lookup_t lookup;

  always_comb begin
    lookup = in_lookup_s1;
    if (in_lookup_s1.profile == PROFILE_IPV4) begin
      lookup.key = in_lookup_s1.key & V4_KEY_BITS;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s2 <= 1'b0;
    end else begin
      out_valid_s2 <= in_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s1) begin
      out_lookup_s2 <= lookup;
    end
  end

  // Align the idle windows with the port. ready_copy_q rises with
  // acl_parser_ready at the first edge after reset, and in_valid_s1 shows the
  // port one cycle late, so window position 0 is seen once window_run_q is set.
  logic                ready_copy_q;
  logic                window_run_q;
  logic [WINDOW_W-1:0] window_phase_q;
  logic                window_busy_q;
  logic                window_busy;
  logic                idle_violation_q;

  assign window_busy = in_valid_s1 && (window_phase_q == '0 || window_busy_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_copy_q <= 1'b0;
      window_run_q <= 1'b0;
      window_phase_q <= '0;
      window_busy_q <= 1'b0;
      idle_violation_q <= 1'b0;
    end else begin
      ready_copy_q <= 1'b1;
      window_run_q <= ready_copy_q;
      if (window_run_q) begin
        window_phase_q <= window_phase_q + 1'b1;
        window_busy_q <= window_busy;
      end
      idle_violation_q <= window_run_q && window_phase_q == '1 && window_busy;
    end
  end

  assign idle_violation = idle_violation_q;

endmodule
