// Result resolver and action fetch

module cz_result_resolver
  import cz_acl_pkg::*;
#(
  parameter  int unsigned TREES          = TREES_DEFAULT,
  parameter  int unsigned ACTION_DEPTH   = ACTION_ENTRIES,
  localparam int unsigned PHYSICAL_TREES = TREES + SPARE_TREES
) (
  input logic clk,
  input logic rst_n,

  // Memory identifier of this lane's action table, strapped by the top
  input logic [MEMORY_ID_W-1:0] action_memory,

  // Lookup context from the tree index stage
  input logic    in_valid_s3,
  input lookup_t in_lookup_s3,

  // Candidates at the resolve stage
  input logic       [PHYSICAL_TREES-1:0] bucket_valid,
  input candidate_t [PHYSICAL_TREES-1:0] bucket_candidate,
  input logic       [PHYSICAL_TREES-1:0] bucket_error,
  input logic                            overflow_valid,
  input candidate_t                      overflow_candidate,

  // Trees in service for lookups of each epoch parity
  input logic [EPOCH_PARITIES-1:0][PHYSICAL_TREES-1:0] tree_in_service,

  // Substituted actions
  input logic [ACTION_W-1:0] miss_action,
  input logic [ACTION_W-1:0] fail_action,

  // Action table writes
  input  logic               push,
  input  action_code_write_t push_write,
  output logic               push_full,
  output logic               queue_empty,

  input  logic scrub_enable,
  input  logic scrub_tick,
  output logic init_done,

  // Hit to the counters at stage 20
  output logic                       counter_valid,
  output logic [COUNTER_INDEX_W-1:0] counter_index,
  output logic [       LENGTH_W-1:0] counter_length,

  // Result port registers
  output logic    out_valid,
  output result_t out_result,

  input  ecc_inject_t inject,
  output logic        inject_taken,
  output ecc_event_t  ecc_event
);

  localparam int unsigned STAGE_FIRST = STAGE_BUCKET_PORT + 1;
  localparam int unsigned RESOLVE_INPUTS = PHYSICAL_TREES + 1;
  localparam int unsigned ACTION_ADDRESS_W = $clog2(ACTION_DEPTH);
  localparam logic [ACTION_ADDRESS_W-1:0] ACTION_LAST = ACTION_ADDRESS_W'(ACTION_DEPTH - 1);

  typedef struct packed {
    logic                parity;
    logic                bypass;
    logic [LENGTH_W-1:0] length;
    logic [TAG_W-1:0]    tag;
  } context_t;

  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_WRITE
  } scrub_state_e;

  // Carry the lookup context from stage 4 to stage 20
  logic     [STAGE_COUNTER:STAGE_FIRST] context_valid_q;
  context_t [STAGE_COUNTER:STAGE_FIRST] context_q;
  context_t                             context_s3;

  assign context_s3.parity = in_lookup_s3.parity;
  assign context_s3.bypass = in_lookup_s3.bypass;
  assign context_s3.length = in_lookup_s3.length;
  assign context_s3.tag = in_lookup_s3.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_valid_q <= '0;
    end else begin
      context_valid_q <= {context_valid_q[STAGE_COUNTER-1:STAGE_FIRST], in_valid_s3};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_s3) begin
      context_q[STAGE_FIRST] <= context_s3;
    end
    for (int unsigned stage = STAGE_FIRST + 1; stage <= STAGE_COUNTER; stage++) begin
      if (context_valid_q[stage-1]) begin
        context_q[stage] <= context_q[stage-1];
      end
    end
  end

  // Every tree and the overflow must fit the resolve stages
  if ($clog2(RESOLVE_INPUTS) > RESOLVE_LEVELS_MAX) begin : g_resolve_levels
    $error("%0d resolver inputs need more than RESOLVE_LEVELS_MAX levels", RESOLVE_INPUTS);
  end
  if (STAGE_RESOLVE + RESOLVE_LEVELS_MAX != STAGE_ACTION_READ) begin : g_resolve_stages
    $error("the resolve levels must end at the action read stage");
  end

  // Best of the trees and the overflow, stages 13 to 16
  logic       [PHYSICAL_TREES-1:0] service_s13;
  candidate_t [RESOLVE_INPUTS-1:0] resolve_candidate_s13;
  logic       [RESOLVE_INPUTS-1:0] resolve_error_s13;
  logic                            winner_valid_s17;
  candidate_t                      winner_s17;
  logic                            winner_error_s17;

  // Drop trees out of service in the lookup's epoch. A spare or a tree that a
  // re-cut emptied holds no rule the lookup can see, so an uncorrectable
  // visibility word there must not fail the lookup.
  assign service_s13 = tree_in_service[context_q[STAGE_RESOLVE].parity];

  always_comb begin
    resolve_candidate_s13[PHYSICAL_TREES] = overflow_candidate;
    for (int unsigned tree = 0; tree < PHYSICAL_TREES; tree++) begin
      resolve_candidate_s13[tree] = bucket_candidate[tree];
      resolve_candidate_s13[tree].valid = bucket_candidate[tree].valid && service_s13[tree];
    end
  end

  assign resolve_error_s13 = {1'b0, bucket_error & service_s13};

  cz_priority_tree #(
    .INPUTS (RESOLVE_INPUTS),
    .LATENCY(RESOLVE_LEVELS_MAX)
  ) u_priority_tree (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (context_valid_q[STAGE_RESOLVE]),
    .in_candidate (resolve_candidate_s13),
    .in_error     (resolve_error_s13),
    .out_valid    (winner_valid_s17),
    .out_candidate(winner_s17),
    .out_error    (winner_error_s17)
  );

  // The carried valid times every stage, so the unit valids are left to the
  // checkers. The key and the winner's priority are not needed past here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inputs = ^{bucket_valid, overflow_valid, winner_valid_s17, winner_s17.priority_level,
                           in_lookup_s3.key, in_lookup_s3.profile};

  // Action read decision at stage 17
  logic valid_s17;
  logic bypass_s17;
  logic lookup_read_s17;

  assign valid_s17 = context_valid_q[STAGE_ACTION_READ];
  assign bypass_s17 = context_q[STAGE_ACTION_READ].bypass;
  assign lookup_read_s17 = valid_s17 && !bypass_s17 && winner_s17.valid && !winner_error_s17;

  // Winner held to the correction stage
  logic                 lookup_read_s18;
  logic                 lookup_read_s19;
  logic                 candidate_valid_s18;
  logic                 candidate_valid_s19;
  logic                 bucket_error_s18;
  logic                 bucket_error_s19;
  logic [RULE_ID_W-1:0] rule_id_s18;
  logic [RULE_ID_W-1:0] rule_id_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_read_s18 <= 1'b0;
      lookup_read_s19 <= 1'b0;
    end else begin
      lookup_read_s18 <= lookup_read_s17;
      lookup_read_s19 <= lookup_read_s18;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s17) begin
      candidate_valid_s18 <= winner_s17.valid;
      bucket_error_s18 <= winner_error_s17;
      rule_id_s18 <= winner_s17.rule_id;
    end
    if (context_valid_q[STAGE_ACTION_DATA]) begin
      candidate_valid_s19 <= candidate_valid_s18;
      bucket_error_s19 <= bucket_error_s18;
      rule_id_s19 <= rule_id_s18;
    end
  end

  // Action table port
  logic                                      queue_pop;
  action_code_write_t                        queue_head;
  logic                                      init_done_q;
  logic               [ACTION_ADDRESS_W-1:0] init_address_q;
  scrub_state_e                              scrub_state_q;
  logic               [ACTION_ADDRESS_W-1:0] scrub_address_q;
  action_code_t                              scrub_code_q;
  logic                                      scrub_pushed_q;
  logic                                      scrub_ready;
  logic                                      scrub_read_issue;
  logic                                      scrub_write_issue;
  logic                                      scrub_read_s1;
  logic                                      scrub_read_s2;
  logic                                      ram_enable;
  logic                                      ram_write;
  logic               [ACTION_ADDRESS_W-1:0] ram_address;
  action_code_t                              ram_write_code;
  logic                                      ram_read_valid;
  action_entry_t                             ram_read_data;
  logic               [  ACTION_CHECK_W-1:0] ram_read_check;
  logic                                      ram_read_corrected;
  logic                                      ram_read_uncorrectable;
  logic               [ACTION_ADDRESS_W-1:0] read_address_s1;
  logic               [ACTION_ADDRESS_W-1:0] read_address_s2;

  cz_write_queue #(
    .WIDTH($bits(action_code_write_t))
  ) u_write_queue (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_write),
    .full     (push_full),
    .empty    (queue_empty),
    .pop      (queue_pop),
    .head_data(queue_head)
  );

  // Grant the port: sweep, lookup read, queued write, scrub
  assign queue_pop = init_done_q && !lookup_read_s17 && !queue_empty;
  assign scrub_write_issue = init_done_q && !lookup_read_s17 && scrub_state_q == SCRUB_WRITE &&
                             !scrub_pushed_q && queue_empty;
  assign scrub_read_issue = init_done_q && !lookup_read_s17 && scrub_state_q == SCRUB_IDLE &&
                            scrub_ready && queue_empty;

  always_comb begin
    ram_enable = 1'b1;
    ram_write = 1'b0;
    ram_address = scrub_address_q;
    ram_write_code = '0;
    if (!init_done_q) begin
      ram_write = 1'b1;
      ram_address = init_address_q;
    end else if (lookup_read_s17) begin
      ram_address = ACTION_ADDRESS_W'(winner_s17.action_index);
    end else if (queue_pop) begin
      ram_write = 1'b1;
      ram_address = ACTION_ADDRESS_W'(queue_head.index);
      ram_write_code = queue_head.code;
    end else if (scrub_write_issue) begin
      ram_write = 1'b1;
      ram_write_code = scrub_code_q;
    end else if (!scrub_read_issue) begin
      ram_enable = 1'b0;
    end
  end

  ecc_inject_t ram_inject;
  logic        ram_inject_taken;

  cz_ecc_ram #(
    .DATA_W(ACTION_ENTRY_W),
    .DEPTH (ACTION_DEPTH)
  ) u_action_ram (
    .clk               (clk),
    .rst_n             (rst_n),
    .memory            (action_memory),
    .enable            (ram_enable),
    .write             (ram_write),
    .address           (ram_address),
    .write_code        (ram_write_code),
    .read_valid        (ram_read_valid),
    .read_data         (ram_read_data),
    .read_check        (ram_read_check),
    .read_corrected    (ram_read_corrected),
    .read_uncorrectable(ram_read_uncorrectable),
    .inject            (ram_inject),
    .inject_taken      (ram_inject_taken)
  );

  // One write per injection
  cz_inject_once u_inject_once (
    .clk         (clk),
    .rst_n       (rst_n),
    .inject      (inject),
    .inject_once (ram_inject),
    .ram_taken   (ram_inject_taken),
    .inject_taken(inject_taken)
  );

  // Initialization sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_address_q <= '0;
    end else if (!init_done_q) begin
      init_address_q <= init_address_q + 1'b1;
      if (init_address_q == ACTION_LAST) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // Track read addresses for the error report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_s1 <= 1'b0;
      scrub_read_s2 <= 1'b0;
    end else begin
      scrub_read_s1 <= scrub_read_issue;
      scrub_read_s2 <= scrub_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_enable && !ram_write) begin
      read_address_s1 <= ram_address;
    end
    if (scrub_read_s1 || lookup_read_s18) begin
      read_address_s2 <= read_address_s1;
    end
  end

  // Hold one scrub tick until a read can take it
  cz_scrub_credit u_scrub_credit (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (scrub_enable),
    .scrub_tick(scrub_tick),
    .take      (scrub_read_issue),
    .ready     (scrub_ready)
  );

  // Scrub in free cycles. A corrected word is written back later unless a
  // write was pushed after the read. An uncorrectable word is left alone so
  // that lookups keep reporting it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_state_q <= SCRUB_IDLE;
      scrub_address_q <= '0;
      scrub_pushed_q <= 1'b0;
    end else begin
      if (scrub_read_issue) begin
        scrub_pushed_q <= push;
      end else if (push) begin
        scrub_pushed_q <= 1'b1;
      end

      unique case (scrub_state_q)
        SCRUB_IDLE: begin
          if (scrub_read_issue) begin
            scrub_state_q <= SCRUB_READ;
          end
        end
        SCRUB_READ: begin
          if (scrub_read_s2) begin
            if (ram_read_corrected && !scrub_pushed_q && !push) begin
              scrub_state_q <= SCRUB_WRITE;
            end else begin
              scrub_state_q <= SCRUB_IDLE;
              scrub_address_q <= scrub_address_q == ACTION_LAST ? '0 : scrub_address_q + 1'b1;
            end
          end
        end
        SCRUB_WRITE: begin
          if (scrub_write_issue || scrub_pushed_q) begin
            scrub_state_q <= SCRUB_IDLE;
            scrub_address_q <= scrub_address_q == ACTION_LAST ? '0 : scrub_address_q + 1'b1;
          end
        end
        default: begin
          scrub_state_q <= SCRUB_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read_s2) begin
      scrub_code_q <= {ram_read_check, ram_read_data};
    end
  end

  // Report one read error per cycle
  ecc_event_t read_event;


  if (ACTION_ADDRESS_W > ECC_EVENT_ADDRESS_W) begin : g_event_address
    $error("an action table address does not fit the ECC event address");
  end

  assign read_event.corrected = ram_read_valid && ram_read_corrected;
  assign read_event.uncorrectable = ram_read_valid && ram_read_uncorrectable;
  assign read_event.memory = action_memory;
  assign read_event.address = ECC_EVENT_ADDRESS_W'(read_address_s2);

  cz_ecc_event_reg u_ecc_event (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_event   (read_event),
    .location_load(ram_read_corrected || ram_read_uncorrectable),
    .ecc_event    (ecc_event)
  );

  // Outcome of the lookup at stage 19
  logic                          valid_s19;
  logic                          bypass_s19;
  logic                          fail_s19;
  logic                          hit_s19;
  logic                          hit_s20;
  logic                          error_s20;
  logic          [RULE_ID_W-1:0] rule_id_s20;
  action_entry_t                 entry_s20;

  assign valid_s19 = context_valid_q[STAGE_ACTION_CORRECT];
  assign bypass_s19 = context_q[STAGE_ACTION_CORRECT].bypass;
  assign fail_s19 = !bypass_s19 &&
                    (bucket_error_s19 || (lookup_read_s19 && ram_read_uncorrectable));
  assign hit_s19 = !bypass_s19 && candidate_valid_s19 && !fail_s19;

  always_ff @(posedge clk) begin
    if (valid_s19) begin
      hit_s20 <= hit_s19;
      error_s20 <= fail_s19;
      rule_id_s20 <= hit_s19 ? rule_id_s19 : '0;
    end
    if (lookup_read_s19) begin
      entry_s20 <= ram_read_data;
    end
  end

  // Counter update and action substitution at stage 20
  logic                valid_s20;
  logic    [TAG_W-1:0] tag_s20;
  result_t             result_s20;

  assign valid_s20 = context_valid_q[STAGE_COUNTER];
  assign tag_s20 = context_q[STAGE_COUNTER].tag;

  assign counter_valid = valid_s20 && hit_s20;
  assign counter_index = entry_s20.counter_index;
  assign counter_length = context_q[STAGE_COUNTER].length;

  always_comb begin
    result_s20.tag = tag_s20;
    result_s20.hit = hit_s20;
    result_s20.rule_id = rule_id_s20;
    result_s20.error = error_s20;
    if (error_s20) begin
      result_s20.action = fail_action;
    end else if (hit_s20) begin
      result_s20.action = entry_s20.action;
    end else begin
      result_s20.action = miss_action;
    end
  end

  // Delay line to the port registers
  localparam int unsigned RESULT_FIRST = STAGE_COUNTER + 1;

  logic    [STAGE_RESULT:RESULT_FIRST] result_valid_q;
  result_t [STAGE_RESULT:RESULT_FIRST] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
    end else begin
      result_valid_q <= {result_valid_q[STAGE_RESULT-1:RESULT_FIRST], valid_s20};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s20) begin
      result_q[RESULT_FIRST] <= result_s20;
    end
    for (int unsigned stage = RESULT_FIRST + 1; stage <= STAGE_RESULT; stage++) begin
      if (result_valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
      end
    end
  end

  assign out_valid = result_valid_q[STAGE_RESULT];
  assign out_result = result_q[STAGE_RESULT];

endmodule
