-- Epoch protocol between update engine, epoch controller and lanes

const
  SLOTS: 2;
  ACTIONS: 3;
  BATCH_MAX: 2;
  QUEUE_DEPTH: 2;
  LANES: 2;
  VERSIONS: 2;

type
  slot_t: 0..SLOTS-1;
  location_t: 0..SLOTS;
  action_t: 0..ACTIONS-1;
  lane_t: 0..LANES-1;
  parity_t: 0..1;
  version_t: 0..VERSIONS;
  queue_index_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  batch_count_t: 0..BATCH_MAX;
  batch_index_t: 0..BATCH_MAX-1;
  free_count_t: 0..ACTIONS;
  counter_t: 0..SLOTS;

  visibility_t: array [parity_t] of boolean;
  leaf_visibility_t: array [slot_t] of visibility_t;

  word_t: record
    version: version_t;
    action: action_t;
  end;

  tree_write_t: record
    slot_write: boolean;
    slot: slot_t;
    word: word_t;
    visibility: leaf_visibility_t;
  end;

  action_write_t: record
    index: action_t;
    version: version_t;
  end;

  lookup_stage_t: enum { LOOKUP_NONE, LOOKUP_STAMPED, LOOKUP_OVERFLOW_DONE, LOOKUP_BUCKET_DONE };

  lookup_t: record
    stage: lookup_stage_t;
    parity: parity_t;
    expected: version_t;
    reindexed: boolean;
    hits: 0..2;
    version: version_t;
    action: action_t;
  end;

  lane_state_t: record
    visibility: leaf_visibility_t;
    words: array [slot_t] of word_t;
    actions: array [action_t] of version_t;
    tree_queue: array [queue_index_t] of tree_write_t;
    tree_count: queue_count_t;
    action_queue: array [queue_index_t] of action_write_t;
    action_count: queue_count_t;
    lookup: lookup_t;
  end;

  record_t: record
    clear_valid: boolean;
    clear_location: location_t;
    fill_valid: boolean;
    fill_location: location_t;
    free_valid: boolean;
    free_index: action_t;
  end;

  control_state_t: enum { CONTROL_IDLE, CONTROL_DRAIN, CONTROL_CLEANUP };
  engine_state_t: enum { ENGINE_RUN, ENGINE_COMMIT };

var
  -- Lanes and the shared overflow entry
  lanes: array [lane_t] of lane_state_t;
  overflow_visibility: visibility_t;
  overflow_word: word_t;

  -- Epoch controller
  parity: parity_t;
  control: control_state_t;
  shadow: leaf_visibility_t;
  free_list: array [action_t] of action_t;
  free_count: free_count_t;
  log: array [batch_index_t] of record_t;
  log_count: batch_count_t;
  cleanup_index: batch_count_t;
  cleanup_done: array [0..2] of boolean;

  -- Update engine and placement
  engine: engine_state_t;
  leaf_counter: counter_t;
  build_version: version_t;
  build_location: location_t;
  build_action: action_t;
  last_version: version_t;

  -- Rule set of the active epoch, kept by the model itself
  committed_version: version_t;

-- Helpers

function next_version(version: version_t): version_t;
begin
  if version = VERSIONS then return 1; else return version + 1; end;
end;

function occupied(location: location_t): boolean;
begin
  if location = SLOTS then
    return overflow_visibility[0] | overflow_visibility[1];
  else
    return shadow[location][0] | shadow[location][1];
  end;
end;

function queues_empty(): boolean;
begin
  return forall lane: lane_t do
    lanes[lane].tree_count = 0 & lanes[lane].action_count = 0
  end;
end;

function tree_queues_have_room(): boolean;
begin
  return forall lane: lane_t do lanes[lane].tree_count < QUEUE_DEPTH end;
end;

function action_queues_have_room(): boolean;
begin
  return forall lane: lane_t do lanes[lane].action_count < QUEUE_DEPTH end;
end;

function free_location_exists(): boolean;
begin
  return exists location: location_t do !occupied(location) end;
end;

procedure push_tree_write(slot_write: boolean; slot: slot_t; word: word_t);
var entry: tree_write_t;
begin
  undefine entry;
  entry.slot_write := slot_write;
  if slot_write then
    entry.slot := slot;
    entry.word := word;
  end;
  entry.visibility := shadow;
  for lane: lane_t do
    assert lanes[lane].tree_count < QUEUE_DEPTH "tree queue overrun";
    lanes[lane].tree_queue[lanes[lane].tree_count] := entry;
    lanes[lane].tree_count := lanes[lane].tree_count + 1;
  end;
end;

procedure push_action_write(index: action_t; version: version_t);
begin
  for lane: lane_t do
    assert lanes[lane].action_count < QUEUE_DEPTH "action queue overrun";
    lanes[lane].action_queue[lanes[lane].action_count].index := index;
    lanes[lane].action_queue[lanes[lane].action_count].version := version;
    lanes[lane].action_count := lanes[lane].action_count + 1;
  end;
end;

-- Messages to the epoch controller. Each one asserts the states that expect it.

procedure log_push(entry: record_t);
begin
  assert control = CONTROL_IDLE "log push while the controller is busy";
  assert log_count < BATCH_MAX "log push past the batch limit";
  log[log_count] := entry;
  log_count := log_count + 1;
end;

function free_pop(): action_t;
var index: action_t;
begin
  assert control = CONTROL_IDLE "free pop while the controller is busy";
  assert free_count > 0 "free pop from an empty list";
  index := free_list[0];
  for position: action_t do
    if position + 1 < free_count then
      free_list[position] := free_list[position + 1];
    end;
  end;
  free_count := free_count - 1;
  undefine free_list[free_count];
  return index;
end;

procedure free_return(index: action_t);
begin
  assert control = CONTROL_CLEANUP "action entry returned outside cleanup";
  assert free_count < ACTIONS "free list overrun";
  for position: action_t do
    if position < free_count then
      assert free_list[position] != index "action entry freed twice";
    end;
  end;
  free_list[free_count] := index;
  free_count := free_count + 1;
  -- A freed entry is unreadable until it is written again
  for lane: lane_t do
    undefine lanes[lane].actions[index];
  end;
end;

procedure leaf_release(count: counter_t);
begin
  assert control = CONTROL_CLEANUP "release outside cleanup";
  assert leaf_counter >= count "leaf counter underflow";
  leaf_counter := leaf_counter - count;
end;

-- Engine state change helpers

-- A slot filled and cleared within one batch is free at once. Cleanup finds
-- nothing to release there, so the engine decrements the counter itself.
procedure set_build_bit(location: location_t; value: boolean);
begin
  if location = SLOTS then
    overflow_visibility[1 - parity] := value;
    if !overflow_visibility[0] & !overflow_visibility[1] then
      undefine overflow_word;
    end;
  else
    if !value & shadow[location][1 - parity] & !shadow[location][parity] then
      assert leaf_counter > 0 "leaf counter underflow";
      leaf_counter := leaf_counter - 1;
    end;
    shadow[location][1 - parity] := value;
  end;
end;

procedure fill_location(location: location_t; version: version_t; action: action_t);
var word: word_t;
begin
  assert !occupied(location) "fill of an occupied location";
  word.version := version;
  word.action := action;
  set_build_bit(location, true);
  if location = SLOTS then
    overflow_word := word;
  else
    leaf_counter := leaf_counter + 1;
    push_tree_write(true, location, word);
  end;
end;

procedure clear_location(location: location_t);
var word: word_t;
begin
  undefine word;
  if location = SLOTS | shadow[location][1 - parity] then
    set_build_bit(location, false);
  end;
  if location != SLOTS then
    push_tree_write(false, 0, word);
  end;
end;

-- Update engine commands. State changes wait for the previous cleanup.

ruleset location: location_t do
  rule "insert"
    engine = ENGINE_RUN & control = CONTROL_IDLE & log_count < BATCH_MAX &
    build_version = 0 & !occupied(location) &
    tree_queues_have_room() & action_queues_have_room()
  ==>
  var entry: record_t;
  var action: action_t;
  begin
    action := free_pop();
    last_version := next_version(last_version);
    push_action_write(action, last_version);
    fill_location(location, last_version, action);
    build_version := last_version;
    build_location := location;
    build_action := action;
    undefine entry;
    entry.clear_valid := false;
    entry.fill_valid := true;
    entry.fill_location := location;
    entry.free_valid := false;
    log_push(entry);
  end;

  rule "modify"
    engine = ENGINE_RUN & control = CONTROL_IDLE & log_count < BATCH_MAX &
    build_version != 0 & !occupied(location) &
    tree_queues_have_room() & action_queues_have_room()
  ==>
  var entry: record_t;
  var action: action_t;
  var old_location: location_t;
  begin
    action := free_pop();
    last_version := next_version(last_version);
    push_action_write(action, last_version);
    old_location := build_location;
    -- Old and new copies in one leaf share one lane write
    set_build_bit(old_location, false);
    fill_location(location, last_version, action);
    if old_location != SLOTS & location = SLOTS then
      clear_location(old_location);
    end;
    entry.clear_valid := true;
    entry.clear_location := old_location;
    entry.fill_valid := true;
    entry.fill_location := location;
    entry.free_valid := true;
    entry.free_index := build_action;
    build_version := last_version;
    build_location := location;
    build_action := action;
    log_push(entry);
  end;
end;

rule "delete"
  engine = ENGINE_RUN & control = CONTROL_IDLE & log_count < BATCH_MAX &
  build_version != 0 & tree_queues_have_room()
==>
var entry: record_t;
begin
  clear_location(build_location);
  undefine entry;
  entry.clear_valid := true;
  entry.clear_location := build_location;
  entry.fill_valid := false;
  entry.free_valid := true;
  entry.free_index := build_action;
  build_version := 0;
  undefine build_location;
  undefine build_action;
  log_push(entry);
end;

rule "commit request"
  engine = ENGINE_RUN
==>
begin
  engine := ENGINE_COMMIT;
end;

-- A tree-cut waits for the controller to be idle, then needs an empty tree
rule "tree-cut"
  engine = ENGINE_RUN & control = CONTROL_IDLE & queues_empty()
==>
var empty: boolean;
begin
  empty := forall slot: slot_t do !occupied(slot) end;
  if empty then
    for lane: lane_t do
      if lanes[lane].lookup.stage = LOOKUP_STAMPED | lanes[lane].lookup.stage = LOOKUP_OVERFLOW_DONE then
        lanes[lane].lookup.reindexed := true;
      end;
    end;
  else
    -- A tree emptied by a committed delete must be accepted
    assert !(committed_version = 0 & build_version = 0) "tree-cut refused after a committed delete";
  end;
end;

-- Epoch controller

rule "commit accept"
  engine = ENGINE_COMMIT & control = CONTROL_IDLE & queues_empty()
==>
begin
  parity := 1 - parity;
  committed_version := build_version;
  control := CONTROL_DRAIN;
  cleanup_index := 0;
  for part: 0..2 do cleanup_done[part] := false; end;
  engine := ENGINE_RUN;
end;

rule "drain done"
  control = CONTROL_DRAIN &
  forall lane: lane_t do
    lanes[lane].lookup.stage = LOOKUP_NONE | lanes[lane].lookup.parity = parity
  end
==>
begin
  control := CONTROL_CLEANUP;
end;

-- One part of one record per step: clear, then fill, then the action entry
rule "cleanup step"
  control = CONTROL_CLEANUP & cleanup_index < log_count
==>
var entry: record_t;
var location: location_t;
var count: counter_t;
var word: word_t;
var part: 0..2;
begin
  entry := log[cleanup_index];
  if entry.clear_valid & !cleanup_done[0] then
    part := 0;
  elsif entry.fill_valid & !cleanup_done[1] then
    part := 1;
  else
    part := 2;
  end;
  if part = 2 then
    if entry.free_valid then
      free_return(entry.free_index);
    end;
    cleanup_done[0] := false;
    cleanup_done[1] := false;
    cleanup_index := cleanup_index + 1;
  else
    cleanup_done[part] := true;
    if part = 0 then location := entry.clear_location; else location := entry.fill_location; end;
    if location = SLOTS then
      overflow_visibility[1 - parity] := overflow_visibility[parity];
      if !overflow_visibility[parity] then
        undefine overflow_word;
      end;
    else
      if tree_queues_have_room() then
        count := 0;
        for slot: slot_t do
          if shadow[slot][1 - parity] & !shadow[slot][parity] then
            count := count + 1;
          end;
          shadow[slot][1 - parity] := shadow[slot][parity];
        end;
        undefine word;
        push_tree_write(false, 0, word);
        if count > 0 then
          leaf_release(count);
        end;
      else
        -- Queue full: retry this part later
        cleanup_done[part] := false;
      end;
    end;
  end;
end;

rule "cleanup finished"
  control = CONTROL_CLEANUP & cleanup_index = log_count
==>
begin
  control := CONTROL_IDLE;
  log_count := 0;
  cleanup_index := 0;
  for index: batch_index_t do undefine log[index]; end;
  for part: 0..2 do cleanup_done[part] := false; end;
end;

-- Lanes

ruleset lane: lane_t do
  rule "lookup start"
    lanes[lane].lookup.stage = LOOKUP_NONE
  ==>
  begin
    lanes[lane].lookup.stage := LOOKUP_STAMPED;
    lanes[lane].lookup.parity := parity;
    lanes[lane].lookup.expected := committed_version;
    lanes[lane].lookup.reindexed := false;
    lanes[lane].lookup.hits := 0;
  end;

  rule "lookup overflow compare"
    lanes[lane].lookup.stage = LOOKUP_STAMPED
  ==>
  begin
    alias lookup: lanes[lane].lookup do
      if overflow_visibility[lookup.parity] then
        lookup.hits := 1;
        lookup.version := overflow_word.version;
        lookup.action := overflow_word.action;
      end;
      lookup.stage := LOOKUP_OVERFLOW_DONE;
    end;
  end;

  rule "lookup bucket read"
    lanes[lane].lookup.stage = LOOKUP_OVERFLOW_DONE
  ==>
  begin
    alias lookup: lanes[lane].lookup do
      if !lookup.reindexed then
        for slot: slot_t do
          if lanes[lane].visibility[slot][lookup.parity] then
            assert lookup.hits < 2 "more than two copies visible";
            lookup.hits := lookup.hits + 1;
            lookup.version := lanes[lane].words[slot].version;
            lookup.action := lanes[lane].words[slot].action;
          end;
        end;
      end;
      lookup.stage := LOOKUP_BUCKET_DONE;
    end;
  end;

  -- Action read is the last epoch-dependent read; the result is checked here
  rule "lookup action read"
    lanes[lane].lookup.stage = LOOKUP_BUCKET_DONE
  ==>
  begin
    alias lookup: lanes[lane].lookup do
      if lookup.expected = 0 then
        assert lookup.hits = 0 "lookup sees a rule outside its epoch";
      else
        assert lookup.hits = 1 "lookup does not see exactly one copy of its rule";
        assert lookup.version = lookup.expected "lookup sees another epoch's rule";
        assert lanes[lane].actions[lookup.action] = lookup.expected "lookup reads another epoch's action";
      end;
      undefine lookup;
      lookup.stage := LOOKUP_NONE;
    end;
  end;

  -- Queues retire only in idle cycles; the model lets them retire at any step
  rule "tree queue retire"
    lanes[lane].tree_count > 0
  ==>
  var entry: tree_write_t;
  begin
    entry := lanes[lane].tree_queue[0];
    if entry.slot_write then
      assert !(lanes[lane].visibility[entry.slot][0] | lanes[lane].visibility[entry.slot][1])
        "slot word overwritten while visible";
      lanes[lane].words[entry.slot] := entry.word;
    end;
    lanes[lane].visibility := entry.visibility;
    -- Forget the words of free slots, so a read of one is an error
    for slot: slot_t do
      if !(entry.visibility[slot][0] | entry.visibility[slot][1]) &
         !(entry.slot_write & entry.slot = slot) then
        undefine lanes[lane].words[slot];
      end;
    end;
    for index: queue_index_t do
      if index + 1 < lanes[lane].tree_count then
        lanes[lane].tree_queue[index] := lanes[lane].tree_queue[index + 1];
      end;
    end;
    lanes[lane].tree_count := lanes[lane].tree_count - 1;
    undefine lanes[lane].tree_queue[lanes[lane].tree_count];
  end;

  rule "action queue retire"
    lanes[lane].action_count > 0
  ==>
  var entry: action_write_t;
  begin
    entry := lanes[lane].action_queue[0];
    -- Planes that a lookup can read now: the active one and any in flight
    for read_parity: parity_t do
      if read_parity = parity |
         (lanes[lane].lookup.stage != LOOKUP_NONE & lanes[lane].lookup.parity = read_parity) then
        for slot: slot_t do
          if lanes[lane].visibility[slot][read_parity] then
            assert lanes[lane].words[slot].action != entry.index "action entry rewritten while in use";
          end;
        end;
        if overflow_visibility[read_parity] then
          assert overflow_word.action != entry.index "action entry rewritten while in use by overflow";
        end;
      end;
    end;
    lanes[lane].actions[entry.index] := entry.version;
    for index: queue_index_t do
      if index + 1 < lanes[lane].action_count then
        lanes[lane].action_queue[index] := lanes[lane].action_queue[index + 1];
      end;
    end;
    lanes[lane].action_count := lanes[lane].action_count - 1;
    undefine lanes[lane].action_queue[lanes[lane].action_count];
  end;
end;

startstate "reset"
begin
  undefine lanes;
  for lane: lane_t do
    for slot: slot_t do
      lanes[lane].visibility[slot][0] := false;
      lanes[lane].visibility[slot][1] := false;
    end;
    lanes[lane].tree_count := 0;
    lanes[lane].action_count := 0;
    lanes[lane].lookup.stage := LOOKUP_NONE;
  end;
  overflow_visibility[0] := false;
  overflow_visibility[1] := false;
  undefine overflow_word;
  parity := 0;
  control := CONTROL_IDLE;
  for slot: slot_t do shadow[slot][0] := false; shadow[slot][1] := false; end;
  for action: action_t do free_list[action] := action; end;
  free_count := ACTIONS;
  undefine log;
  log_count := 0;
  cleanup_index := 0;
  for part: 0..2 do cleanup_done[part] := false; end;
  engine := ENGINE_RUN;
  leaf_counter := 0;
  build_version := 0;
  undefine build_location;
  undefine build_action;
  last_version := 0;
  committed_version := 0;
end;

-- Ownership: the counter equals the occupied slots, and every action entry is
-- free, in use by a live copy or waiting in the log, exactly once
invariant "leaf counter equals occupied slots"
  leaf_counter = (exists slot: slot_t do occupied(slot) end
                  ? (forall slot: slot_t do occupied(slot) end ? 2 : 1) : 0);

invariant "action entries conserved"
  forall action: action_t do
    (exists position: action_t do position < free_count & free_list[position] = action end ? 1 : 0) +
    (build_version != 0 & build_action = action ? 1 : 0) +
    (exists index: batch_index_t do
       index < log_count & index >= cleanup_index & log[index].free_valid & log[index].free_index = action
     end ? 1 : 0)
    = 1
  end;

-- Until cleanup has copied the planes, the rule is found in the active one
invariant "directory agrees with the visibility planes"
  build_version = 0 |
  (control = CONTROL_IDLE & build_location = SLOTS & overflow_visibility[1 - parity]) |
  (control = CONTROL_IDLE & build_location != SLOTS & shadow[build_location][1 - parity]) |
  (control != CONTROL_IDLE & build_location = SLOTS & overflow_visibility[parity]) |
  (control != CONTROL_IDLE & build_location != SLOTS & shadow[build_location][parity]);

invariant "no open batch leaves the planes equal"
  !(control = CONTROL_IDLE & log_count = 0) |
  ((forall slot: slot_t do shadow[slot][0] = shadow[slot][1] end) &
   overflow_visibility[0] = overflow_visibility[1]);

-- Progress: the controller and the engine can always return to idle and run
liveness "controller returns to idle"
  control = CONTROL_IDLE & queues_empty();

liveness "engine accepts a command"
  engine = ENGINE_RUN & control = CONTROL_IDLE;
