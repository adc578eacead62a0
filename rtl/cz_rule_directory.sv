// Rule directory

module cz_rule_directory
  import cz_acl_pkg::*;
#(
  parameter  int unsigned RULE_ID_COUNT = RULE_IDS,
  localparam int unsigned ADDRESS_W     = $clog2(RULE_ID_COUNT)
) (
  input logic clk,
  input logic rst_n,

  // Engine lookup, data two cycles after the read
  output logic                             read_ready,         // a read may be issued this cycle
  input  logic                             read,               // read one rule ID
  input  logic             [RULE_ID_W-1:0] read_id,            // rule ID to read
  output logic                             read_valid,         // read data valid
  output directory_entry_t                 read_entry,         // corrected entry
  output logic                             read_uncorrectable, // read data has an uncorrectable error

  // Engine update, never in a cycle with a read
  input logic                             write,       // write one rule ID
  input logic             [RULE_ID_W-1:0] write_id,    // rule ID to write
  input directory_entry_t                 write_entry, // new entry

  // Initialization, scrub and protection
  output logic        init_done,      // sweep finished
  input  logic        scrub_enable,   // scrubbing enabled by the host
  input  logic        scrub_tick,     // one scrub read allowed
  input  logic        scrub_allowed,  // engine and epoch controller idle
  output logic        scrub_step,     // scrub read this cycle, which paces the leaf counter scrub
  output logic        fatal,          // uncorrectable word seen, one cycle after the data
  input  ecc_inject_t inject,         // error injection request
  output logic        inject_taken,   // injection made on the write of the last cycle
  output ecc_event_t  ecc_event       // corrected or uncorrectable event
);

  localparam logic [MEMORY_ID_W-1:0] MEMORY = memory_id(MEMORY_DIRECTORY, 0, 0, 0);

  // Check that a rule ID reaches every word
  if (RULE_ID_COUNT > 2 ** RULE_ID_W) begin : g_address_check
    $fatal(1, "cz_rule_directory: RULE_ID_W %0d cannot address RULE_ID_COUNT %0d words", RULE_ID_W, RULE_ID_COUNT);
  end

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WAIT,
    SCRUB_CHECK
  } scrub_state_e;

  logic                             sweep_q;
  logic             [ADDRESS_W-1:0] sweep_address_q;
  scrub_state_e                     scrub_state_q;
  logic             [ADDRESS_W-1:0] scrub_address_q;
  logic                             scrub_write;
  logic                             scrub_busy;
  logic                             scrub_start;
  logic                             scrub_ready;

  logic                             ram_enable;
  logic                             ram_write;
  logic             [ADDRESS_W-1:0] ram_address;
  directory_entry_t                 ram_write_data;
  logic                             ram_read_valid;
  directory_entry_t                 ram_read_data;
  logic                             ram_read_corrected;
  logic                             ram_read_uncorrectable;
  logic                             engine_read_q;
  logic                             engine_read_data_q;
  logic                             ram_inject_taken;
  ecc_inject_t                      inject_once;

  // Sweep every word to absent after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_address_q <= '0;
    end else if (sweep_q) begin
      sweep_address_q <= sweep_address_q + 1'b1;
      if (sweep_address_q == ADDRESS_W'(RULE_ID_COUNT - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_q;

  // Start a scrub on a tick while the port is free
  assign scrub_start = scrub_state_q == SCRUB_IDLE && init_done && scrub_ready && scrub_allowed &&
                       !read && !write;

  // Hold one scrub tick until a scrub can start
  cz_scrub_credit u_scrub_credit (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (scrub_enable),
    .scrub_tick(scrub_tick),
    .take      (scrub_start),
    .ready     (scrub_ready)
  );

  // Scrub one word at a time as an atomic read, correct and write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_address_q <= '0;
    end else begin
      case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_start) begin
            scrub_state_q <= SCRUB_READ;
          end
        end
        SCRUB_READ: scrub_state_q <= SCRUB_WAIT;
        SCRUB_WAIT: scrub_state_q <= SCRUB_CHECK;
        default: begin
          scrub_state_q <= SCRUB_IDLE;
          scrub_address_q <= scrub_address_q + 1'b1;
        end
      endcase
    end
  end

  assign scrub_busy = scrub_state_q != SCRUB_IDLE;
  assign scrub_step = scrub_state_q == SCRUB_READ;
  assign scrub_write = scrub_state_q == SCRUB_CHECK && ram_read_corrected;
  assign read_ready = init_done && !scrub_busy && !write;

  // Port select: sweep, then scrub, then engine. An idle port still carries the engine's read ID, so the
  // engine's read request gates only the enable and stays off the address pins of the 32 macros.
  always_comb begin
    ram_enable = 1'b1;
    ram_write = 1'b0;
    ram_address = '0;
    ram_write_data = '0;
    if (sweep_q) begin
      ram_write = 1'b1;
      ram_address = sweep_address_q;
    end else if (scrub_state_q == SCRUB_READ) begin
      ram_address = scrub_address_q;
    end else if (scrub_write) begin
      ram_write = 1'b1;
      ram_address = scrub_address_q;
      ram_write_data = ram_read_data;
    end else if (write) begin
      ram_write = 1'b1;
      ram_address = ADDRESS_W'(write_id);
      ram_write_data = write_entry;
    end else begin
      ram_enable = read && read_ready;
      ram_address = ADDRESS_W'(read_id);
    end
  end

  logic [secded_check_bits(DIRECTORY_ENTRY_W)-1:0] ram_write_check;

  // Scrub write-backs go through the encoder, so the corrected check bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [secded_check_bits(DIRECTORY_ENTRY_W)-1:0] ram_read_check;
  /* verilator lint_on UNUSEDSIGNAL */

  // Encode the word as written
  cz_secded_encode #(
    .DATA_W(DIRECTORY_ENTRY_W)
  ) u_ram_encode (
    .data (ram_write_data),
    .check(ram_write_check)
  );

  cz_ecc_ram #(
    .DATA_W(DIRECTORY_ENTRY_W),
    .DEPTH (RULE_ID_COUNT)
  ) u_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (MEMORY),
    .enable            (ram_enable),
    .write             (ram_write),
    .address           (ram_address),
    .write_code        ({ram_write_check, ram_write_data}),
    .read_valid        (ram_read_valid),
    .read_data         (ram_read_data),
    .read_check        (ram_read_check),
    .read_corrected    (ram_read_corrected),
    .read_uncorrectable(ram_read_uncorrectable),
    .inject            (inject_once),
    .inject_taken      (ram_inject_taken)
  );

  // One write per injection
  cz_inject_once u_inject_once (
    .clk         (clk),
    .rst_n       (rst_n),
    .inject      (inject),
    .inject_once (inject_once),
    .ram_taken   (ram_inject_taken),
    .inject_taken(inject_taken)
  );

  // Follow engine reads to their data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_read_q <= 1'b0;
      engine_read_data_q <= 1'b0;
    end else begin
      engine_read_q <= !sweep_q && scrub_state_q != SCRUB_READ && !scrub_write && !write && read && read_ready;
      engine_read_data_q <= engine_read_q;
    end
  end

  assign read_valid = engine_read_data_q && ram_read_valid;
  assign read_entry = ram_read_data;
  assign read_uncorrectable = engine_read_data_q && ram_read_uncorrectable;

  // Register the error flag to keep the SECDED decode off the engine's stage-5 path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal <= 1'b0;
    end else begin
      fatal <= ram_read_uncorrectable;
    end
  end

  // Report corrected and uncorrectable reads with the word address
  logic                 read_pending_q;
  logic [ADDRESS_W-1:0] read_address_q;
  logic [ADDRESS_W-1:0] data_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= ram_enable && !ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_enable && !ram_write) begin
      read_address_q <= ram_address;
    end
    if (read_pending_q) begin
      data_address_q <= read_address_q;
    end
  end

  ecc_event_t read_event;

  assign read_event.corrected = ram_read_corrected;
  assign read_event.uncorrectable = ram_read_uncorrectable;
  assign read_event.memory = MEMORY;
  assign read_event.address = 16'(data_address_q);

  cz_ecc_event_reg u_ecc_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_event   (read_event),
    .location_load(1'b1),
    .ecc_event    (ecc_event)
  );

endmodule
