-- Update engine and cleanup pipelines on one leaf, cycle by cycle

const
  SLOTS: 2;
  BATCH_MAX: 2;
  QUEUE_DEPTH: 2;
  PUSH_DEPTH: 2;
  DRAIN: 2;
  ENGINE_STAGES: 5;

type
  slot_t: 0..SLOTS-1;
  parity_t: 0..1;
  plane_t: array [slot_t] of boolean;
  word_t: array [parity_t] of plane_t;
  source_t: enum { FROM_ENGINE, FROM_CLEANUP };
  queue_entry_t: record
    source: source_t;
    word: word_t;
  end;
  queue_count_t: 0..QUEUE_DEPTH;
  push_count_t: 0..PUSH_DEPTH;
  batch_count_t: 0..BATCH_MAX;
  drain_t: 0..DRAIN;
  counter_t: 0..SLOTS;
  engine_stage_t: 1..ENGINE_STAGES;

  -- One command: fill (insert) or clear (delete) of one slot in the being-built plane
  command_t: record
    fill: boolean;
    slot: slot_t;
  end;

  engine_slot_t: record
    valid: boolean;
    command: command_t;
    word: word_t;
  end;

var
  parity: parity_t;
  shadow: word_t;
  lane: word_t;
  queue: array [0..QUEUE_DEPTH-1] of queue_entry_t;
  queue_count: queue_count_t;
  leaf_counter: counter_t;

  -- Rule set of the active epoch and of the epoch being built
  committed: plane_t;
  building: plane_t;

  -- Engine: issue every second cycle, shadow read at issue, write at the last stage
  engine: array [engine_stage_t] of engine_slot_t;
  engine_phase: boolean;
  engine_fifo: array [0..QUEUE_DEPTH-1] of word_t;
  engine_fifo_count: queue_count_t;
  batch_count: batch_count_t;
  commit_active: boolean;

  -- Epoch controller
  busy: boolean;
  drain: drain_t;
  log_count: batch_count_t;
  log_read: batch_count_t;
  record_parts: 0..2;
  cleanup_stage: array [1..3] of boolean;
  cleanup_word: word_t;
  push_buffer: array [0..PUSH_DEPTH-1] of word_t;
  push_count: push_count_t;

function engine_empty(): boolean;
begin
  return forall stage: engine_stage_t do !engine[stage].valid end;
end;

function engine_touches(): boolean;
begin
  return exists stage: engine_stage_t do engine[stage].valid end;
end;

function cleanup_pending(): boolean;
begin
  return (busy & log_read < log_count) | record_parts > 0 |
         (exists stage: 1..3 do cleanup_stage[stage] end) | push_count > 0;
end;

function occupied_count(word: word_t): counter_t;
var count: counter_t;
begin
  count := 0;
  for slot: slot_t do
    if word[0][slot] | word[1][slot] then count := count + 1; end;
  end;
  return count;
end;

-- One clock cycle. The inputs are whether the lane has an idle cycle and which
-- command, or a commit, the engine is offered. Pushes use the buffers as they
-- stood at the start of the cycle, and busy follows the start-of-cycle state.
ruleset lane_idle: boolean; fill: boolean; slot: slot_t; offered: boolean do
  rule "cycle"
    true
  ==>
  var start_shadow: word_t;
  var queue_full: boolean;
  var pending: boolean;
  var walk_done: boolean;
  var write_word: word_t;
  var command: command_t;
  var freed: counter_t;
  var issue: boolean;
  var cleanup_issue: boolean;
  var cleanup_write: boolean;
  var entry: queue_entry_t;
  begin
    start_shadow := shadow;
    queue_full := queue_count = QUEUE_DEPTH;
    pending := cleanup_pending();
    walk_done := busy & drain = 0 & !pending;

    -- Lane retires its head in an idle cycle
    if lane_idle & queue_count > 0 then
      lane := queue[0].word;
      for index: 0..QUEUE_DEPTH-2 do
        queue[index] := queue[index + 1];
      end;
      undefine queue[QUEUE_DEPTH-1];
      queue_count := queue_count - 1;
    end;

    -- One pusher per cycle: cleanup while busy, the engine otherwise
    if busy & drain = 0 & push_count > 0 & !queue_full then
      entry.source := FROM_CLEANUP;
      entry.word := push_buffer[0];
      queue[queue_count] := entry;
      queue_count := queue_count + 1;
      for index: 0..PUSH_DEPTH-2 do
        push_buffer[index] := push_buffer[index + 1];
      end;
      push_count := push_count - 1;
      undefine push_buffer[push_count];
    elsif !busy & engine_fifo_count > 0 & !queue_full then
      assert !pending "engine write pushed ahead of a pending cleanup write";
      entry.source := FROM_ENGINE;
      entry.word := engine_fifo[0];
      queue[queue_count] := entry;
      queue_count := queue_count + 1;
      for index: 0..QUEUE_DEPTH-2 do
        engine_fifo[index] := engine_fifo[index + 1];
      end;
      engine_fifo_count := engine_fifo_count - 1;
      undefine engine_fifo[engine_fifo_count];
    end;

    -- Cleanup third stage: copy the new plane over the old, write, buffer the push
    cleanup_write := cleanup_stage[3];
    if cleanup_write then
      write_word := cleanup_word;
      for index: slot_t do
        write_word[1 - parity][index] := write_word[parity][index];
      end;
      freed := occupied_count(cleanup_word) - occupied_count(write_word);
      assert leaf_counter >= freed "leaf counter underflow";
      leaf_counter := leaf_counter - freed;
      shadow := write_word;
      assert push_count < PUSH_DEPTH "push buffer overrun";
      push_buffer[push_count] := write_word;
      push_count := push_count + 1;
      undefine cleanup_word;
    end;

    -- Engine last stage: set or clear the being-built bit, write, queue the lane write
    if engine[ENGINE_STAGES].valid then
      assert !cleanup_write "engine and cleanup write the shadow in one cycle";
      command := engine[ENGINE_STAGES].command;
      write_word := engine[ENGINE_STAGES].word;
      if command.fill then
        assert !(write_word[0][command.slot] | write_word[1][command.slot]) "fill of an occupied slot";
        write_word[1 - parity][command.slot] := true;
        leaf_counter := leaf_counter + 1;
      else
        write_word[1 - parity][command.slot] := false;
        if !write_word[parity][command.slot] then
          leaf_counter := leaf_counter - 1;
        end;
      end;
      shadow := write_word;
      assert engine_fifo_count < QUEUE_DEPTH "engine lane FIFO overrun";
      engine_fifo[engine_fifo_count] := write_word;
      engine_fifo_count := engine_fifo_count + 1;
    end;

    -- Advance both pipelines
    cleanup_stage[3] := cleanup_stage[2];
    cleanup_stage[2] := cleanup_stage[1];
    for stage := ENGINE_STAGES to 2 by -1 do
      engine[stage] := engine[stage - 1];
    end;

    -- Cleanup read per logged part, dropped while its leaf is in flight
    cleanup_issue := false;
    if busy & record_parts = 0 & log_read < log_count then
      record_parts := 2;
      log_read := log_read + 1;
    elsif busy & record_parts > 0 then
      if cleanup_stage[2] | cleanup_stage[3] | cleanup_write | push_count > 0 then
        record_parts := record_parts - 1;
      else
        cleanup_issue := true;
        cleanup_word := start_shadow;
        record_parts := record_parts - 1;
      end;
    end;
    cleanup_stage[1] := cleanup_issue;

    -- Engine issue every second cycle; one leaf means the interlock holds every
    -- command until the one ahead has written
    issue := offered & !engine_phase & !busy & !commit_active & batch_count < BATCH_MAX &
             (forall stage: engine_stage_t do !engine[stage].valid end) & !engine[1].valid;
    if issue then
      if fill then
        issue := !(start_shadow[0][slot] | start_shadow[1][slot]);
      else
        issue := start_shadow[1 - parity][slot];
      end;
    end;
    if issue then
      assert !cleanup_write & !cleanup_issue "engine read while the cleanup owns the shadow";
      command.fill := fill;
      command.slot := slot;
      engine[1].valid := true;
      engine[1].command := command;
      engine[1].word := start_shadow;
      batch_count := batch_count + 1;
      log_count := log_count + 1;
      building[slot] := fill;
    else
      engine[1].valid := false;
      undefine engine[1].command;
      undefine engine[1].word;
    end;
    engine_phase := !engine_phase;

    -- Commit barrier, flip, drain and the end of the walk
    if !offered & !commit_active & !busy & engine_empty() & engine_fifo_count = 0 then
      commit_active := true;
    end;
    if commit_active & !busy & queue_count = 0 & engine_fifo_count = 0 & !issue then
      parity := 1 - parity;
      committed := building;
      busy := true;
      drain := DRAIN;
      log_read := 0;
      commit_active := false;
      batch_count := 0;
    elsif walk_done then
      busy := false;
      log_count := 0;
      log_read := 0;
    elsif busy & drain > 0 then
      drain := drain - 1;
    end;
  end;
end;

startstate "reset"
begin
  parity := 0;
  for slot: slot_t do
    for plane: parity_t do
      shadow[plane][slot] := false;
      lane[plane][slot] := false;
    end;
    committed[slot] := false;
    building[slot] := false;
  end;
  undefine queue;
  queue_count := 0;
  leaf_counter := 0;
  for stage: engine_stage_t do
    engine[stage].valid := false;
    undefine engine[stage].command;
    undefine engine[stage].word;
  end;
  engine_phase := false;
  undefine engine_fifo;
  engine_fifo_count := 0;
  batch_count := 0;
  commit_active := false;
  busy := false;
  drain := 0;
  log_count := 0;
  log_read := 0;
  record_parts := 0;
  for stage: 1..3 do cleanup_stage[stage] := false; end;
  undefine cleanup_word;
  undefine push_buffer;
  push_count := 0;
end;

-- Data: lookups of the active parity see exactly the committed rule set
invariant "active plane of the lane equals the committed set"
  forall slot: slot_t do lane[parity][slot] = committed[slot] end;

-- Data: the shadow and the directory agree on the plane being built
invariant "being-built plane equals the directory"
  busy | !engine_empty() | (forall slot: slot_t do shadow[1 - parity][slot] = building[slot] end);

-- Ownership: the counter equals the occupied slots of the shadow word
invariant "leaf counter equals occupied slots"
  leaf_counter = occupied_count(shadow);

-- Order: once quiet, the lane holds the shadow word
invariant "lane converges to the shadow"
  busy | queue_count > 0 | engine_fifo_count > 0 | !engine_empty() |
  (forall plane: parity_t do forall slot: slot_t do lane[plane][slot] = shadow[plane][slot] end end);

-- Progress: every batch can be committed and cleaned up
liveness "controller returns to idle"
  !busy & queue_count = 0 & batch_count = 0;
