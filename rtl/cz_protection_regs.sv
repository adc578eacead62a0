// Memory protection registers

module cz_protection_regs
  import cz_acl_pkg::*;
#(
  parameter int unsigned ECC_SOURCES = 1
) (
  input logic clk,
  input logic rst_n,

  // Register writes
  input logic [31:0] write_data,
  input logic [ 3:0] write_strobe,
  input logic        write_ecc_corrected,
  input logic        write_ecc_uncorrectable,
  input logic        write_ecc_inject,
  input logic        write_ecc_inject_bits,
  input logic        write_scrub_interval,

  // Register values
  output logic [31:0] read_ecc_corrected,
  output logic [31:0] read_ecc_uncorrectable,
  output logic [31:0] read_ecc_last_memory,
  output logic [31:0] read_ecc_last_address,
  output logic [31:0] read_ecc_inject,
  output logic [31:0] read_ecc_inject_bits,
  output logic [31:0] read_scrub_interval,

  // Units
  output logic                          scrub_tick,
  output ecc_inject_t                   inject,
  input  logic                          inject_taken,
  input  ecc_event_t  [ECC_SOURCES-1:0] ecc_event,
  output logic                          corrected_seen,
  output logic                          uncorrectable_seen
);

  logic write_any_byte;

  assign write_any_byte = |write_strobe;

  // Injection request, disarmed when a memory takes it
  logic                   inject_armed_q;
  logic                   inject_double_q;
  logic [MEMORY_ID_W-1:0] inject_memory_q;
  logic [ CODE_BIT_W-1:0] inject_bit_first_q;
  logic [ CODE_BIT_W-1:0] inject_bit_second_q;
  logic [           31:0] inject_written;
  logic [           31:0] inject_bits_written;

  always_comb begin
    read_ecc_inject = '0;
    read_ecc_inject[ECC_INJECT_MEMORY_W-1:0] = inject_memory_q;
    read_ecc_inject[ECC_INJECT_DOUBLE] = inject_double_q;
    read_ecc_inject[ECC_INJECT_ARMED] = inject_armed_q;

    read_ecc_inject_bits = '0;
    read_ecc_inject_bits[ECC_INJECT_FIRST_SHIFT+:ECC_INJECT_FIRST_W] = inject_bit_first_q;
    read_ecc_inject_bits[ECC_INJECT_SECOND_SHIFT+:ECC_INJECT_SECOND_W] = inject_bit_second_q;
  end

  assign inject_written = byte_merge(read_ecc_inject, write_data, write_strobe);
  assign inject_bits_written = byte_merge(read_ecc_inject_bits, write_data, write_strobe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q <= 1'b0;
      inject_double_q <= 1'b0;
      inject_memory_q <= '0;
      inject_bit_first_q <= '0;
      inject_bit_second_q <= '0;
    end else begin
      if (write_ecc_inject) begin
        inject_armed_q <= inject_written[ECC_INJECT_ARMED];
        inject_double_q <= inject_written[ECC_INJECT_DOUBLE];
        inject_memory_q <= inject_written[ECC_INJECT_MEMORY_W-1:0];
      end else if (inject_taken) begin
        inject_armed_q <= 1'b0;
      end
      if (write_ecc_inject_bits) begin
        inject_bit_first_q <= inject_bits_written[ECC_INJECT_FIRST_SHIFT+:ECC_INJECT_FIRST_W];
        inject_bit_second_q <= inject_bits_written[ECC_INJECT_SECOND_SHIFT+:ECC_INJECT_SECOND_W];
      end
    end
  end

  assign inject.armed = inject_armed_q;
  assign inject.double_bit = inject_double_q;
  assign inject.memory = inject_memory_q;
  assign inject.bit_first = inject_bit_first_q;
  assign inject.bit_second = inject_bit_second_q;

  // Scrub interval and tick
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_written;
  logic [SCRUB_INTERVAL_W-1:0] scrub_count_q;
  logic [SCRUB_INTERVAL_W-1:0] scrub_count_reload;
  logic                        scrub_tick_q;

  assign scrub_interval_written = SCRUB_INTERVAL_W'(byte_merge(32'(scrub_interval_q), write_data, write_strobe));

  // Reload one below the interval, so a count of 0 marks the tick cycle
  always_comb begin
    scrub_count_reload = scrub_interval_q - 1'b1;
    if (scrub_interval_q == '0) begin
      scrub_count_reload = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
      scrub_count_q <= SCRUB_INTERVAL_RESET - 1'b1;
      scrub_tick_q <= 1'b0;
    end else begin
      if (write_scrub_interval) begin
        scrub_interval_q <= scrub_interval_written;
        scrub_count_q <= scrub_interval_written == '0 ? '0 : scrub_interval_written - 1'b1;
      end else if (scrub_count_q == '0) begin
        scrub_count_q <= scrub_count_reload;
      end else begin
        scrub_count_q <= scrub_count_q - 1'b1;
      end
      scrub_tick_q <= scrub_count_q == '0;
    end
  end

  assign scrub_tick = scrub_tick_q;
  assign read_scrub_interval = 32'(scrub_interval_q);

  // ECC event counters
  logic                          ecc_last_uncorrectable;
  logic [       MEMORY_ID_W-1:0] ecc_last_memory;
  logic [ECC_LAST_ADDRESS_W-1:0] ecc_last_address;

  cz_ecc_log #(
    .ECC_SOURCES(ECC_SOURCES)
  ) u_ecc_log (
    .clk                (clk),
    .rst_n              (rst_n),
    .ecc_event          (ecc_event),
    .clear_corrected    (write_ecc_corrected && write_any_byte),
    .clear_uncorrectable(write_ecc_uncorrectable && write_any_byte),
    .corrected_count    (read_ecc_corrected),
    .uncorrectable_count(read_ecc_uncorrectable),
    .last_uncorrectable (ecc_last_uncorrectable),
    .last_memory        (ecc_last_memory),
    .last_address       (ecc_last_address),
    .corrected_seen     (corrected_seen),
    .uncorrectable_seen (uncorrectable_seen)
  );

  always_comb begin
    read_ecc_last_memory = '0;
    read_ecc_last_memory[ECC_LAST_MEMORY_W-1:0] = ecc_last_memory;
    read_ecc_last_memory[ECC_LAST_UNCORRECTABLE] = ecc_last_uncorrectable;
  end

  assign read_ecc_last_address = 32'(ecc_last_address);

  // Ignore the unmapped bits of a write
  logic unused_bits;

  assign unused_bits = ^{inject_written[ECC_INJECT_ARMED-1:ECC_INJECT_DOUBLE+1],
                         inject_written[ECC_INJECT_DOUBLE-1:ECC_INJECT_MEMORY_W],
                         inject_bits_written[31:ECC_INJECT_SECOND_SHIFT+ECC_INJECT_SECOND_W],
                         inject_bits_written[ECC_INJECT_SECOND_SHIFT-1:ECC_INJECT_FIRST_SHIFT+ECC_INJECT_FIRST_W]};

endmodule
