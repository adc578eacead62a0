// Descriptor buffer of the ring fetch

module cz_descriptor_buffer
  import cz_acl_pkg::*;
#(
  parameter  int unsigned                   WIDTH     = 64,
  parameter  int unsigned                   DEPTH     = 32,
  parameter  logic        [MEMORY_ID_W-1:0] MEMORY    = '0,
  localparam int unsigned                   POINTER_W = $clog2(DEPTH),
  localparam int unsigned                   COUNT_W   = POINTER_W + 1
) (
  input logic clk,
  input logic rst_n,

  // Empties the buffer and holds it empty
  input logic flush,

  input logic             push,
  input logic [WIDTH-1:0] push_data,

  // Head of the queue, read from the RAM ahead of use
  input  logic             pop,
  output logic             head_valid,
  output logic [WIDTH-1:0] head_data,
  output logic             head_uncorrectable,

  // Entries pushed and not yet popped, the head included
  output logic [COUNT_W-1:0] count,

  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  localparam int unsigned CHECK_W = secded_check_bits(WIDTH);

  // The RAM answers two cycles after a read, so a head queue of four
  // entries keeps one descriptor per cycle flowing to the engine
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_POINTER_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_COUNT_W = HEAD_POINTER_W + 1;

  // Check that the pointers wrap at the ends of the RAM and the head queue
  if (DEPTH != 2 ** POINTER_W || HEAD_DEPTH != 2 ** HEAD_POINTER_W) begin : g_depths
    $error("the buffer and head queue depths must be powers of two");
  end

  typedef struct packed {
    logic             uncorrectable;
    logic [WIDTH-1:0] data;
  } head_entry_t;

  logic        [     POINTER_W-1:0] tail_q;
  logic        [     POINTER_W-1:0] read_pointer_q;
  logic        [       COUNT_W-1:0] count_q;
  logic        [  HEAD_COUNT_W-1:0] head_count_q;
  logic        [HEAD_POINTER_W-1:0] head_read_q;
  logic        [HEAD_POINTER_W-1:0] head_write_q;
  head_entry_t [    HEAD_DEPTH-1:0] head_entry_q;
  logic        [  HEAD_COUNT_W-1:0] in_flight_q;
  logic        [  HEAD_COUNT_W-1:0] discard_q;
  logic        [     POINTER_W-1:0] read_address_q;
  logic        [       COUNT_W-1:0] unread;
  logic                             read_issue;
  logic                             read_keep;
  logic                             head_pop;

  // Entries still only in the RAM
  assign unread = count_q - COUNT_W'(head_count_q) - COUNT_W'(in_flight_q);

  // Read ahead while the head queue has room for every read in flight
  assign read_issue = !flush && unread != '0 && head_count_q + in_flight_q < HEAD_COUNT_W'(HEAD_DEPTH);
  assign head_pop = pop && head_count_q != '0;

  // Encode at the write
  logic [CHECK_W-1:0] push_check;

  cz_secded_encode #(
    .DATA_W(WIDTH)
  ) u_encode (
    .data (push_data),
    .check(push_check)
  );

  logic               ram_read_valid;
  logic [  WIDTH-1:0] ram_read_data;
  logic [CHECK_W-1:0] ram_read_check;
  logic               ram_read_corrected;
  logic               ram_read_uncorrectable;

  cz_ecc_ram_1r1w #(
    .DATA_W(WIDTH),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (MEMORY),
    .read_enable       (read_issue),
    .read_address      (read_pointer_q),
    .read_valid        (ram_read_valid),
    .read_data         (ram_read_data),
    .read_check        (ram_read_check),
    .read_corrected    (ram_read_corrected),
    .read_uncorrectable(ram_read_uncorrectable),
    .write_enable      (push && !flush),
    .write_address     (tail_q),
    .write_code        ({push_check, push_data}),
    .inject            (inject),
    .inject_taken      (inject_taken)
  );

  // Reads in flight at a flush are dropped when they return
  assign read_keep = ram_read_valid && discard_q == '0 && !flush;

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
      head_count_q <= '0;
      head_read_q <= '0;
      head_write_q <= '0;
      in_flight_q <= '0;
      discard_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + HEAD_COUNT_W'(read_issue) - HEAD_COUNT_W'(ram_read_valid);

      if (flush) begin
        discard_q <= in_flight_q - HEAD_COUNT_W'(ram_read_valid);
      end else if (ram_read_valid && discard_q != '0) begin
        discard_q <= discard_q - 1'b1;
      end

      if (flush) begin
        tail_q <= '0;
        read_pointer_q <= '0;
        count_q <= '0;
        head_count_q <= '0;
        head_read_q <= '0;
        head_write_q <= '0;
      end else begin
        if (push) begin
          tail_q <= tail_q + 1'b1;
        end
        if (read_issue) begin
          read_pointer_q <= read_pointer_q + 1'b1;
        end
        count_q <= count_q + COUNT_W'(push) - COUNT_W'(head_pop);
        head_count_q <= head_count_q + HEAD_COUNT_W'(read_keep) - HEAD_COUNT_W'(head_pop);
        if (read_keep) begin
          head_write_q <= head_write_q + 1'b1;
        end
        if (head_pop) begin
          head_read_q <= head_read_q + 1'b1;
        end
      end
    end
  end

  // Head queue
  always_ff @(posedge clk) begin
    if (read_keep) begin
      head_entry_q[head_write_q] <= '{uncorrectable: ram_read_uncorrectable, data: ram_read_data};
    end
  end

  assign head_valid = head_count_q != '0;
  assign head_data = head_entry_q[head_read_q].data;
  assign head_uncorrectable = head_entry_q[head_read_q].uncorrectable;
  assign count = count_q;

  // Carry the address of each read beside the RAM pipeline, for the error report
  logic                      read_stage_q;
  logic [1:0][POINTER_W-1:0] read_address_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_q <= 1'b0;
    end else begin
      read_stage_q <= read_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_address_pipe_q[0] <= read_pointer_q;
    end
    if (read_stage_q) begin
      read_address_pipe_q[1] <= read_address_pipe_q[0];
    end
  end

  assign read_address_q = read_address_pipe_q[1];

  // Report one read error per read. The buffer is not scrubbed, because an
  // entry lives only until the engine takes it.
  ecc_event_t read_event;

  always_comb begin
    read_event.corrected = ram_read_valid && ram_read_corrected;
    read_event.uncorrectable = ram_read_valid && ram_read_uncorrectable;
    read_event.memory = MEMORY;
    read_event.address = ECC_EVENT_ADDRESS_W'(read_address_q);
  end

  cz_ecc_event_reg u_ecc_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_event   (read_event),
    .location_load(ram_read_valid),
    .ecc_event    (ecc_event)
  );

  // The corrected check bits matter only to a scrubber
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_check;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_check = ^ram_read_check;

endmodule
