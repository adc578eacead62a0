// Re-cut sequencer checker

module cz_update_recut_checker
  import cz_acl_pkg::*;
#(
  parameter int unsigned LEAVES       = LEAVES_DEFAULT,
  parameter int unsigned READ_ENTRIES = 4,
  parameter int unsigned MOVE_ENTRIES = 8
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             start,
  input tree_t                            start_tree,
  input tree_t                            start_spare,
  input logic                             running,
  input recut_phase_e                     phase,
  input logic                             shadow_read,
  input logic                             shadow_clear,
  input logic          [      LEAF_W-1:0] shadow_leaf,
  input logic                             counter_clear,
  input logic                             recut_read_valid,
  input logic          [       LANES-1:0] recut_read_lanes,
  input logic          [      LEAF_W-1:0] recut_read_leaf,
  input logic          [      SLOT_W-1:0] recut_read_slot,
  input logic                             recut_read_ready,
  input logic                             recut_data_valid,
  input logic                             move_valid,
  input move_command_t                    move,
  input logic                             move_ready,
  input logic                             move_result_valid,
  input status_e                          move_result_status,
  input logic [$clog2(MOVE_ENTRIES):0]    taken_count,
  input logic                             engine_stopped,
  input logic                             fatal,
  input logic                             done_valid,
  input status_e                          done_status,
  input logic          [RULE_COUNT_W-1:0] done_moved
);

  localparam int unsigned FLIGHT_W = $clog2(READ_ENTRIES + 1) + 1;
  localparam logic [LEAF_W-1:0] LAST_LEAF = LEAF_W'(LEAVES - 1);

  default clocking @(posedge clk);
  endclocking

  logic reset_seen;

  cz_check_start u_start (
    .clk       (clk),
    .rst_n     (rst_n),
    .reset_seen(reset_seen)
  );

  // Sampling the asynchronous reset in the properties is intended
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n || !reset_seen);
  /* verilator lint_on SYNCASYNCNET */

  // Track the last move taken in the pass, the outcome so far and the reads in flight
  logic                    move_take;
  logic                    read_take;
  logic                    last_valid_q;
  logic [      LEAF_W-1:0] last_leaf_q;
  logic [     ENTRY_W-1:0] last_slot_q;
  logic                    refused_q;
  logic                    halted_q;
  logic [    FLIGHT_W-1:0] flight_q;
  logic [RULE_COUNT_W-1:0] moves_taken_q;
  logic [RULE_COUNT_W-1:0] moves_open_q;
  logic [      LEAF_W-1:0] clear_next_q;
  logic                    after_move;

  assign move_take = move_valid && move_ready;
  assign read_take = recut_read_valid && recut_read_ready;
  assign after_move = !last_valid_q || move.source.leaf > last_leaf_q ||
                      (move.source.leaf == last_leaf_q && move.source.slot > last_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_leaf_q <= '0;
      last_slot_q <= '0;
      refused_q <= 1'b0;
      halted_q <= 1'b0;
      flight_q <= '0;
      moves_taken_q <= '0;
      moves_open_q <= '0;
      clear_next_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(read_take) - FLIGHT_W'(recut_data_valid);
      moves_open_q <= moves_open_q + RULE_COUNT_W'(move_take) -
                      RULE_COUNT_W'(move_result_valid && moves_open_q != '0);

      if (start && phase == RECUT_IDLE) begin
        last_valid_q <= 1'b0;
        refused_q <= 1'b0;
        halted_q <= 1'b0;
        moves_taken_q <= '0;
        moves_open_q <= '0;
      end else begin
        if (move_take) begin
          last_valid_q <= 1'b1;
          last_leaf_q <= move.source.leaf;
          last_slot_q <= move.source.slot;
        end
        if (move_take && !move.check) begin
          moves_taken_q <= moves_taken_q + 1'b1;
        end
        if (phase == RECUT_CLEAR) begin
          last_valid_q <= 1'b0;
        end
        if (phase == RECUT_CHECK && move_result_valid &&
            (move_result_status == STATUS_NOT_ELIGIBLE || move_result_status == STATUS_FULL)) begin
          refused_q <= 1'b1;
        end
        if (fatal || engine_stopped) begin
          halted_q <= 1'b1;
        end
      end

      if (shadow_clear) begin
        clear_next_q <= shadow_leaf + 1'b1;
      end
      if (phase != RECUT_CLEAR) begin
        clear_next_q <= '0;
      end
    end
  end

  // Phase sequence
  assert_phase_end :
  assert property (phase == RECUT_IDLE && $past(phase) != RECUT_IDLE |-> done_valid)
  else $error("re-cut phase left %0d with no completion", $past(phase));

  assert_phase_step :
  assert property (phase != $past(
      phase
  ) |-> ($past(
      phase
  ) == RECUT_IDLE && phase == RECUT_CHECK && $past(
      start
  )) || ($past(
      phase
  ) == RECUT_CHECK && (phase == RECUT_CLEAR || phase == RECUT_IDLE)) || ($past(
      phase
  ) == RECUT_CLEAR && (phase == RECUT_MOVE || phase == RECUT_IDLE)) || ($past(
      phase
  ) == RECUT_MOVE && phase == RECUT_IDLE))
  else $error("re-cut phase stepped from %0d to %0d", $past(phase), phase);

  assert_clear_to_move_clean :
  assert property (phase == RECUT_MOVE && $past(phase) == RECUT_CLEAR |-> !refused_q)
  else $error("re-cut move pass started after a refused check move");

  assert_check_fatal_only :
  assert property (phase == RECUT_IDLE && $past(phase) == RECUT_CHECK |-> done_status == STATUS_FATAL)
  else $error("re-cut ended in the check pass with status %0d", done_status);

  assert_ok_after_move :
  assert property (done_valid && done_status == STATUS_OK |-> $past(phase) == RECUT_MOVE)
  else $error("re-cut completed OK from phase %0d", $past(phase));

  // Running only between start and done
  assert_running :
  assert property (running == (phase != RECUT_IDLE))
  else $error("re-cut running %0d in phase %0d", running, phase);

  assert_done_once :
  assert property (done_valid |-> phase == RECUT_IDLE && $past(phase) != RECUT_IDLE)
  else $error("re-cut completion outside the end of a run");

  assert_idle_quiet :
  assert property (!running |-> !move_valid && !recut_read_valid && !shadow_read && !shadow_clear)
  else $error("re-cut sequencer requests while not running");

  assert_fatal_running :
  assert property (fatal |-> $past(running))
  else $error("re-cut fatal raised while not running");

  assert_start_spare :
  assert property (start && phase == RECUT_IDLE |-> start_tree != start_spare)
  else $error("re-cut started with the spare as S");

  // Shadow and bucket reads only in a pass, clears only while clearing
  assert_shadow_read_pass :
  assert property (shadow_read |-> phase == RECUT_CHECK || phase == RECUT_MOVE)
  else $error("re-cut shadow read in phase %0d", phase);

  assert_shadow_clear_phase :
  assert property (shadow_clear |-> phase == RECUT_CLEAR && !shadow_read)
  else $error("re-cut shadow clear in phase %0d", phase);

  assert_counter_clear :
  assert property (counter_clear == shadow_clear)
  else $error("re-cut counter clear %0d with shadow clear %0d", counter_clear, shadow_clear);

  assert_clear_order :
  assert property (shadow_clear |-> shadow_leaf == clear_next_q)
  else $error("re-cut cleared leaf %0d, expected %0d", shadow_leaf, clear_next_q);

  assert_clear_all :
  assert property (phase != RECUT_CLEAR && $past(
      phase
  ) == RECUT_CLEAR && !$past(
      engine_stopped
  ) |-> $past(
      shadow_clear
  ) && $past(
      shadow_leaf
  ) == LAST_LEAF)
  else $error("re-cut left the clear phase before its last leaf");

  assert_clear_no_moves :
  assert property (shadow_clear |-> moves_open_q == '0 && !move_valid)
  else $error("re-cut cleared the spare with %0d moves in the engine", moves_open_q);

  assert_shadow_move_pass :
  assert property (shadow_read && phase == RECUT_MOVE |-> moves_open_q == '0 && !move_valid && !$past(
      move_result_valid
  ))
  else $error("re-cut shadow read in the move pass while a move holds the shadow port of S");

  // Reads in flight within the bound, each request held until taken
  assert_read_bound :
  assert property (flight_q <= FLIGHT_W'(READ_ENTRIES))
  else $error("re-cut holds %0d reads in flight, bound %0d", flight_q, READ_ENTRIES);

  assert_read_data_expected :
  assert property (recut_data_valid |-> flight_q != '0)
  else $error("re-cut read data with no read in flight");

  assert_read_even :
  assert property (recut_read_valid |-> !recut_read_slot[0] && recut_read_lanes != '0)
  else $error("re-cut read of slot %0d with lanes %b", recut_read_slot, recut_read_lanes);

  assert_read_hold :
  assert property (recut_read_valid && !recut_read_ready |=> recut_read_valid && $stable(
      recut_read_lanes
  ) && $stable(
      recut_read_leaf
  ) && $stable(
      recut_read_slot
  ))
  else $error("re-cut read request changed before it was taken");

  // Moves in walk order, held until taken, with the pass's check flag
  assert_move_order :
  assert property (move_take |-> after_move)
  else
    $error(
        "re-cut move of leaf %0d slot %0d after leaf %0d slot %0d",
        move.source.leaf,
        move.source.slot,
        last_leaf_q,
        last_slot_q
    );

  assert_move_check_flag :
  assert property (move_valid |-> move.check == (phase == RECUT_CHECK) && (phase == RECUT_CHECK || phase == RECUT_MOVE))
  else $error("re-cut move with check %0d in phase %0d", move.check, phase);

  assert_move_hold :
  assert property (move_valid && !move_ready && !fatal && !engine_stopped |=> move_valid && $stable(move))
  else $error("re-cut move withdrawn or changed before it was taken");

  assert_move_pair_even :
  assert property (move_valid && move.source.pair |-> !move.source.slot[0] && move.rule.profile == PROFILE_IPV6)
  else $error("re-cut pair move at slot %0d", move.source.slot);

  // Nothing new after a failure or a fatal stop
  assert_no_move_after_refusal :
  assert property (refused_q && move_valid |-> $past(move_valid && !move_ready))
  else $error("re-cut offered a move after a refused check move");

  assert_no_move_after_halt :
  assert property (halted_q |-> !$rose(move_valid))
  else $error("re-cut offered a move after a fatal stop");

  // The move pass is never refused
  assert_move_pass_accepted :
  assert property (phase == RECUT_MOVE && move_result_valid |->
      move_result_status != STATUS_NOT_ELIGIBLE && move_result_status != STATUS_FULL)
  else $error("re-cut move pass refused with status %0d", move_result_status);

  // Completion
  assert_done_status :
  assert property (done_valid |-> done_status inside {STATUS_OK, STATUS_NOT_ELIGIBLE, STATUS_FULL,
      STATUS_UNREADABLE, STATUS_FATAL})
  else $error("re-cut completed with status %0d", done_status);

  assert_done_moved :
  assert property (done_valid && done_status == STATUS_OK |-> done_moved == moves_taken_q)
  else $error("re-cut reported %0d moved with %0d moves taken", done_moved, moves_taken_q);

  // Every move answered before the completion
  assert_done_moves_returned :
  assert property (done_valid |-> moves_open_q == '0)
  else $error("re-cut completed with status %0d and %0d moves without a result", done_status, moves_open_q);

  // No result without a move taken, so the sequencer's guard on its count never acts
  assert_result_expected :
  assert property (move_result_valid |-> taken_count != '0)
  else $error("re-cut move result with status %0d and no move taken", move_result_status);

endmodule

bind cz_update_recut cz_update_recut_checker #(
  .LEAVES      (LEAVES),
  .READ_ENTRIES(READ_ENTRIES),
  .MOVE_ENTRIES(MOVE_ENTRIES)
) u_update_recut_checker (
  .clk,
  .rst_n,
  .start,
  .start_tree,
  .start_spare,
  .running,
  .phase,
  .shadow_read (shadow_read_q),
  .shadow_clear(shadow_clear_q),
  .shadow_leaf,
  .counter_clear,
  .recut_read_valid(read_valid_q),
  .recut_read_lanes,
  .recut_read_leaf,
  .recut_read_slot,
  .recut_read_ready(read_ready),
  .recut_data_valid(data_valid_q),
  .move_valid,
  .move,
  .move_ready,
  .move_result_valid,
  .move_result_status,
  .taken_count(taken_count_q),
  .engine_stopped,
  .fatal,
  .done_valid,
  .done_status,
  .done_moved
);
