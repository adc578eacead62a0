// Bucket match, one lane copy

module cz_bucket_lane
  import cz_acl_pkg::*;
#(
  parameter int unsigned TREE   = 0,
  parameter int unsigned LANE   = 0,
  parameter int unsigned LEAVES = LEAVES_DEFAULT,
  parameter int unsigned SLOTS  = SLOTS_DEFAULT
) (
  input logic clk,
  input logic rst_n,

  // Lookup at the RAM read stage
  input logic                 in_valid_s3,
  input lookup_t              in_lookup_s3,
  input logic    [LEAF_W-1:0] in_leaf_s3,

  // Best candidate, stage 13
  output logic       out_valid,
  output candidate_t out_candidate,
  output logic       out_error,

  // Table writes
  input  logic        push,
  input  tree_code_write_t push_write,
  output logic        queue_full,
  output logic        queue_empty,

  // Port activity, for the bound checker
  output logic ram_write,

  // Scrubbing, initialization and error injection
  input  logic        scrub_enable,
  output logic        init_done,
  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  localparam int unsigned ADDRESS_W = $clog2(LEAVES);
  localparam int unsigned VISIBILITY_W = 2 * SLOTS;
  localparam int unsigned VISIBILITY_CHECK_W = secded_check_bits(VISIBILITY_W);
  localparam int unsigned VISIBILITY_CODE_W = VISIBILITY_W + VISIBILITY_CHECK_W;
  localparam int unsigned BANKS = SLOTS + 1;
  localparam int unsigned VISIBILITY_BANK = SLOTS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SLOTS_PER_KEY_COPY = 8;
  localparam int unsigned KEY_COPIES = SLOTS / SLOTS_PER_KEY_COPY;
  localparam int unsigned TREE_LATENCY = STAGE_RESOLVE - STAGE_BUCKET_REDUCE;
  localparam logic [ADDRESS_W-1:0] LAST_LEAF = ADDRESS_W'(LEAVES - 1);

  typedef logic [BANKS-1:0][MEMORY_ID_W-1:0] memory_table_t;

  function automatic memory_table_t build_memory_table();
    memory_table_t table_value;
    for (int unsigned bank = 0; bank < SLOTS; bank++) begin
      table_value[bank] = memory_id(MEMORY_SLOT, LANE, TREE, bank);
    end
    table_value[VISIBILITY_BANK] = memory_id(MEMORY_VISIBILITY, LANE, TREE, 0);
    return table_value;
  endfunction

  localparam memory_table_t MEMORY_OF_BANK = build_memory_table();

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WRITE_BACK
  } scrub_state_e;

  // Lookup fields not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_fields = ^{in_lookup_s3.tag, in_lookup_s3.length, in_leaf_s3};

  // Write queue
  tree_code_write_t queue_head;
  logic        queue_pop;

  cz_write_queue #(
    .WIDTH($bits(tree_code_write_t))
  ) u_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_write),
    .full     (queue_full),
    .empty    (queue_empty),
    .pop      (queue_pop),
    .head_data(queue_head)
  );

  // Port schedule for the RAM read stage. A lookup that reads the bucket
  // always takes the port. A bypass lookup reads nothing, so the sweep can run
  // under the lookups of the initialization. The queue head comes next, then
  // the scrubber.
  logic                         lookup_read_s3;
  logic                         port_free;
  logic                         init_done_q;
  logic         [ADDRESS_W-1:0] walk_leaf_q;
  scrub_state_e                 scrub_state_q;
  logic                         scrub_stale_q;
  logic                         scrub_retry_q;
  slot_code_t                   hold_code_q;
  logic         [   BANK_W-1:0] hold_bank_q;
  logic                         sweep_write;
  logic                         queue_write;
  logic                         scrub_write;
  logic                         scrub_read;
  logic         [ADDRESS_W-1:0] ram_address;

  assign lookup_read_s3 = in_valid_s3 && !in_lookup_s3.bypass;
  assign port_free = !lookup_read_s3;
  assign sweep_write = !init_done_q && port_free;
  assign queue_write = init_done_q && port_free && !queue_empty;
  assign scrub_write = init_done_q && port_free && queue_empty &&
                       scrub_state_q == SCRUB_WRITE_BACK && !scrub_stale_q;
  assign scrub_read = init_done_q && port_free && queue_empty &&
                      scrub_state_q == SCRUB_IDLE && scrub_enable;
  assign queue_pop = queue_write;
  assign ram_write = sweep_write || queue_write || scrub_write;

  always_comb begin
    if (lookup_read_s3) begin
      ram_address = in_leaf_s3[ADDRESS_W-1:0];
    end else if (queue_write) begin
      ram_address = queue_head.leaf[ADDRESS_W-1:0];
    end else begin
      ram_address = walk_leaf_q;
    end
  end

  // Slot banks and the visibility RAM
  logic       [       SLOTS-1:0]                   bank_enable;
  slot_code_t [       SLOTS-1:0]                   bank_write_code;
  slot_word_t [       SLOTS-1:0]                   bank_read_data;
  logic       [       SLOTS-1:0][SLOT_CHECK_W-1:0] bank_read_check;
  logic       [       BANKS-1:0] ram_corrected;
  logic       [       BANKS-1:0] ram_uncorrectable;
  logic       [       BANKS-1:0] ram_inject_taken;
  logic                          visibility_enable;
  logic       [VISIBILITY_CODE_W-1:0] visibility_write_code;
  logic       [VISIBILITY_W-1:0] visibility_read_data;
  logic       [VISIBILITY_CHECK_W-1:0] visibility_read_check;

  for (genvar bank = 0; bank < SLOTS; bank++) begin : g_bank
    logic queue_low;
    logic queue_high;

    // Match the queue head's slot, or the odd half of its pair
    assign queue_low = queue_head.slot_write && queue_head.slot == SLOT_W'(bank);
    if ((bank % 2) == 1) begin : g_odd
      assign queue_high = queue_head.slot_write && queue_head.pair && queue_head.slot == SLOT_W'(bank - 1);
    end else begin : g_even
      assign queue_high = 1'b0;
    end

    assign bank_enable[bank] = lookup_read_s3 || sweep_write || scrub_read ||
                               (queue_write && (queue_low || queue_high)) ||
                               (scrub_write && hold_bank_q == BANK_W'(bank));

    always_comb begin
      if (sweep_write) begin
        bank_write_code[bank] = '0;
      end else if (queue_write) begin
        bank_write_code[bank] = queue_high ? queue_head.code_high : queue_head.code_low;
      end else begin
        bank_write_code[bank] = hold_code_q;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    logic read_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    cz_ecc_ram #(
      .DATA_W(SLOT_WORD_W),
      .DEPTH (LEAVES)
    ) u_slot_ram (
      .clk               (clk),
      .rst_n             (rst_n),
      .memory            (memory_id(MEMORY_SLOT, LANE, TREE, bank)),
      .enable            (bank_enable[bank]),
      .write             (ram_write),
      .address           (ram_address),
      .write_code        (bank_write_code[bank]),
      .read_valid        (read_valid),
      .read_data         (bank_read_data[bank]),
      .read_check        (bank_read_check[bank]),
      .read_corrected    (ram_corrected[bank]),
      .read_uncorrectable(ram_uncorrectable[bank]),
      .inject            (inject),
      .inject_taken      (ram_inject_taken[bank])
    );
  end

  assign visibility_enable = lookup_read_s3 || sweep_write || scrub_read || queue_write ||
                             (scrub_write && hold_bank_q == BANK_W'(VISIBILITY_BANK));

  always_comb begin
    if (sweep_write) begin
      visibility_write_code = '0;
    end else if (queue_write) begin
      visibility_write_code = queue_head.visibility_code[VISIBILITY_CODE_W-1:0];
    end else begin
      visibility_write_code = hold_code_q[VISIBILITY_CODE_W-1:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic visibility_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  cz_ecc_ram #(
    .DATA_W(VISIBILITY_W),
    .DEPTH (LEAVES)
  ) u_visibility_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (memory_id(MEMORY_VISIBILITY, LANE, TREE, 0)),
    .enable            (visibility_enable),
    .write             (ram_write),
    .address           (ram_address),
    .write_code        (visibility_write_code),
    .read_valid        (visibility_read_valid),
    .read_data         (visibility_read_data),
    .read_check        (visibility_read_check),
    .read_corrected    (ram_corrected[VISIBILITY_BANK]),
    .read_uncorrectable(ram_uncorrectable[VISIBILITY_BANK]),
    .inject            (inject),
    .inject_taken      (ram_inject_taken[VISIBILITY_BANK])
  );

  assign inject_taken = |ram_inject_taken;

  // Read pipeline, stages 4 and 5
  logic                 valid_s4;
  logic                 lookup_read_s4;
  logic                 scrub_read_s4;
  logic [ADDRESS_W-1:0] leaf_s4;
  logic                 profile_s4;
  logic                 parity_s4;
  logic [    KEY_W-1:0] key_s4;
  logic                 valid_s5;
  logic                 lookup_read_s5;
  logic                 scrub_read_s5;
  logic [ADDRESS_W-1:0] leaf_s5;
  logic                 profile_s5;
  logic                 parity_s5;
  logic [    KEY_W-1:0] key_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
      lookup_read_s4 <= 1'b0;
      scrub_read_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      lookup_read_s5 <= 1'b0;
      scrub_read_s5 <= 1'b0;
    end else begin
      valid_s4 <= in_valid_s3;
      lookup_read_s4 <= lookup_read_s3;
      scrub_read_s4 <= scrub_read;
      valid_s5 <= valid_s4;
      lookup_read_s5 <= lookup_read_s4;
      scrub_read_s5 <= scrub_read_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_read_s3 || scrub_read) begin
      leaf_s4 <= ram_address;
    end
    if (lookup_read_s3) begin
      profile_s4 <= in_lookup_s3.profile;
      parity_s4 <= in_lookup_s3.parity;
      key_s4 <= in_lookup_s3.key;
    end
    if (lookup_read_s4 || scrub_read_s4) begin
      leaf_s5 <= leaf_s4;
    end
    if (lookup_read_s4) begin
      profile_s5 <= profile_s4;
      parity_s5 <= parity_s4;
      key_s5 <= key_s4;
    end
  end

  // Register the corrected bucket for the compare stage
  logic                                      valid_s6;
  logic                                      lookup_read_s6;
  logic                                      scrub_read_s6;
  logic       [   ADDRESS_W-1:0]             leaf_s6;
  logic                                      parity_s6;
  logic       [  KEY_COPIES-1:0]             profile_s6;
  logic       [  KEY_COPIES-1:0][HALF_W-1:0] even_half_s6;
  logic       [  KEY_COPIES-1:0][HALF_W-1:0] odd_half_s6;
  slot_word_t [       SLOTS-1:0]             word_s6;
  logic       [       SLOTS-1:0][SLOT_CHECK_W-1:0] check_s6;
  logic       [VISIBILITY_W-1:0]             visibility_s6;
  logic       [VISIBILITY_CHECK_W-1:0]       visibility_check_s6;
  logic       [       BANKS-1:0]             corrected_s6;
  logic       [       BANKS-1:0]             uncorrectable_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
      lookup_read_s6 <= 1'b0;
      scrub_read_s6 <= 1'b0;
      corrected_s6 <= '0;
      uncorrectable_s6 <= '0;
    end else begin
      valid_s6 <= valid_s5;
      lookup_read_s6 <= lookup_read_s5;
      scrub_read_s6 <= scrub_read_s5;
      corrected_s6 <= ram_corrected;
      uncorrectable_s6 <= ram_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_read_s5 || scrub_read_s5) begin
      leaf_s6 <= leaf_s5;
      word_s6 <= bank_read_data;
      visibility_s6 <= visibility_read_data;
    end
    if (scrub_read_s5) begin
      check_s6 <= bank_read_check;
      visibility_check_s6 <= visibility_read_check;
    end
  end

  // Keep one copy of the key per eight slots to bound the fan-out of each bit.
  // Odd slots of an IPv6 lookup see key half 1, every other slot half 0.
  always_ff @(posedge clk) begin
    if (lookup_read_s5) begin
      parity_s6 <= parity_s5;
      for (int unsigned copy = 0; copy < KEY_COPIES; copy++) begin
        profile_s6[copy] <= profile_s5;
        even_half_s6[copy] <= key_s5[HALF_W-1:0];
        odd_half_s6[copy] <= profile_s5 == PROFILE_IPV6 ? key_s5[KEY_W-1:HALF_W] :
                                                          key_s5[HALF_W-1:0];
      end
    end
  end

  // Field compare, stage 6
  logic                   compare_valid_s7;
  candidate_t [SLOTS-1:0] compare_candidate_s7;
  logic       [SLOTS-1:0] compare_error_s7;

  cz_bucket_compare #(
    .SLOTS     (SLOTS),
    .KEY_COPIES(KEY_COPIES)
  ) u_compare (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .in_valid_s6                   (valid_s6),
    .in_read_s6                    (lookup_read_s6),
    .in_parity_s6                  (parity_s6),
    .in_profile_s6                 (profile_s6),
    .in_even_half_s6               (even_half_s6),
    .in_odd_half_s6                (odd_half_s6),
    .in_word_s6                    (word_s6),
    .in_word_uncorrectable_s6      (uncorrectable_s6[SLOTS-1:0]),
    .in_visibility_s6              (visibility_s6),
    .in_visibility_uncorrectable_s6(uncorrectable_s6[VISIBILITY_BANK]),
    .out_valid_s7                  (compare_valid_s7),
    .out_candidate_s7              (compare_candidate_s7),
    .out_error_s7                  (compare_error_s7)
  );

  // Reduce the bucket, stages 7 to 12
  cz_priority_tree #(
    .INPUTS (SLOTS),
    .LATENCY(TREE_LATENCY)
  ) u_priority_tree (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (compare_valid_s7),
    .in_candidate (compare_candidate_s7),
    .in_error     (compare_error_s7),
    .out_valid    (out_valid),
    .out_candidate(out_candidate),
    .out_error    (out_error)
  );

  // Report one error per read, uncorrectable first, lowest bank first
  logic       [      BANKS-1:0] event_source;
  logic       [      BANKS-1:0] event_first;
  logic       [MEMORY_ID_W-1:0] event_memory;
  ecc_event_t                   ecc_event_q;

  assign event_source = |uncorrectable_s6 ? uncorrectable_s6 : corrected_s6;
  assign event_first = event_source & (~event_source + 1'b1);

  always_comb begin
    event_memory = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      event_memory = event_memory | (event_first[bank] ? MEMORY_OF_BANK[bank] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_event_q <= '0;
    end else begin
      ecc_event_q.uncorrectable <= |uncorrectable_s6;
      ecc_event_q.corrected <= !(|uncorrectable_s6) && |corrected_s6;
      if (|event_source) begin
        ecc_event_q.memory <= event_memory;
        ecc_event_q.address <= 16'(leaf_s6);
      end
    end
  end

  assign ecc_event = ecc_event_q;

  // Pick the lowest corrected code word of a scrub read for the write-back
  logic       [ BANKS-1:0] corrected_first;
  slot_code_t              hold_code;
  logic       [BANK_W-1:0] hold_bank;
  logic                    scrub_corrected_s6;

  assign corrected_first = corrected_s6 & (~corrected_s6 + 1'b1);
  assign scrub_corrected_s6 = scrub_read_s6 && |corrected_s6;

  always_comb begin
    hold_code = corrected_first[VISIBILITY_BANK] ? SLOT_CODE_W'({visibility_check_s6, visibility_s6}) : '0;
    hold_bank = corrected_first[VISIBILITY_BANK] ? BANK_W'(VISIBILITY_BANK) : '0;
    for (int unsigned bank = 0; bank < SLOTS; bank++) begin
      hold_code = hold_code | (corrected_first[bank] ? {check_s6[bank], word_s6[bank]} : '0);
      hold_bank = hold_bank | (corrected_first[bank] ? BANK_W'(bank) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_corrected_s6) begin
      hold_code_q <= hold_code;
      hold_bank_q <= hold_bank;
    end
  end

  // Sweep after reset, then scrub. Both walk the leaves with one counter.
  // A write-back is dropped when anything was pushed since its read, because
  // the queued write may carry newer contents for that word. The leaf is
  // read once more after a write-back to catch a second corrected word.
  logic scrub_done_s6;
  logic scrub_leave;
  logic scrub_advance;

  assign scrub_done_s6 = scrub_state_q == SCRUB_READ && scrub_read_s6;
  assign scrub_leave = scrub_state_q == SCRUB_WRITE_BACK && (scrub_write || scrub_stale_q);
  assign scrub_advance = (scrub_done_s6 && !(|corrected_s6)) || (scrub_leave && scrub_retry_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      walk_leaf_q <= '0;
      scrub_state_q <= SCRUB_IDLE;
      scrub_stale_q <= 1'b0;
      scrub_retry_q <= 1'b0;
    end else begin
      if (sweep_write && walk_leaf_q == LAST_LEAF) begin
        init_done_q <= 1'b1;
      end
      if (sweep_write || scrub_advance) begin
        walk_leaf_q <= walk_leaf_q + 1'b1;
      end

      if (scrub_read) begin
        scrub_stale_q <= push;
      end else if (push) begin
        scrub_stale_q <= 1'b1;
      end

      case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_read) begin
            scrub_state_q <= SCRUB_READ;
          end
        end
        SCRUB_READ: begin
          if (scrub_done_s6) begin
            if (|corrected_s6) begin
              scrub_state_q <= SCRUB_WRITE_BACK;
            end else begin
              scrub_state_q <= SCRUB_IDLE;
              scrub_retry_q <= 1'b0;
            end
          end
        end
        SCRUB_WRITE_BACK: begin
          if (scrub_leave) begin
            scrub_state_q <= SCRUB_IDLE;
            scrub_retry_q <= !scrub_retry_q;
          end
        end
        default: begin
          scrub_state_q <= SCRUB_IDLE;
        end
      endcase
    end
  end

  assign init_done = init_done_q;

endmodule
