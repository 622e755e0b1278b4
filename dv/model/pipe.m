const
  TRACKERS: 3;
  WAYS: 2;
  LINES: 3;
  PORTS: 1;
  PORT_LIMIT: 3;
  VICTIM_ENTRIES: 2;
  TAG_QUEUE: 4;
  SCRIPT_LENGTH: 4;
  REQUESTS: 6;

  -- configurations, set by the runner
  SCRIPTED: 0;
  PORT_STALL: 0;
  SET_OPERATIONS: 1;

  -- rules of the architecture, cleared one at a time by the runner to show each is needed
  EXCLUDE_BUSY: 1;
  SET_HAZARD: 1;
  READ_AFTER_VICTIM: 1;
  VICTIM_READ_FIRST: 1;
  PARK_CLOSES_SET: 1;

  -- changes the model proposes
  WRITE_AFTER_VICTIM: 1;
  CHOSEN_WAY_WAIT: 0;
  ORDER_AT_QUEUE: 0;

type
  tracker_id_t: 0 .. TRACKERS - 1;
  tracker_ref_t: 0 .. TRACKERS;
  way_t: 0 .. WAYS - 1;
  way_ref_t: 0 .. WAYS;
  line_t: scalarset(LINES);
  port_t: 0 .. PORTS - 1;
  bit_t: scalarset(2);
  rrpv_t: 0 .. 3;
  entry_id_t: 0 .. VICTIM_ENTRIES - 1;
  tag_index_t: 0 .. TAG_QUEUE - 1;
  stage_t: 1 .. 3;
  script_index_t: 0 .. SCRIPT_LENGTH;

  tag_state_t: enum {
    tag_invalid,
    tag_valid,
    tag_pending
  };

  tag_entry_t: record
    state: tag_state_t;
    line: line_t;
    dirty: boolean;
  end;

  tag_write_t: record
    way: way_t;
    entry: tag_entry_t;
    owner: tracker_id_t;
  end;

  operation_t: enum {
    operation_read,
    operation_write,
    operation_set
  };

  phase_t: enum {
    phase_free,
    phase_waiting,
    phase_lookup,
    phase_parked,
    phase_read,
    phase_writeback,
    phase_merged,
    phase_write,
    phase_miss,
    phase_write_miss,
    phase_sweep,
    phase_respond
  };

  memory_state_t: enum {
    memory_waiting,
    memory_issued,
    memory_returned
  };

  data_mode_t: enum {
    data_issue,
    data_corrected,
    data_stall
  };

  decision_t: enum {
    decide_park,
    decide_hit,
    decide_merge,
    decide_miss,
    decide_sweep
  };

  tracker_entry_t: record
    phase: phase_t;
    operation: operation_t;
    port: port_t;
    line: line_t;
    value: bit_t;
    expected: bit_t;
    way: way_t;
    merge: tracker_id_t;
    data_queued: boolean;
    victim_queued: array [way_t] of boolean;
    tag_writes: 0 .. WAYS;
    memory: memory_state_t;
  end;

  entry_state_t: enum {
    entry_free,
    entry_reading,
    entry_held,
    entry_writing
  };

  victim_entry_t: record
    state: entry_state_t;
    line: line_t;
    way: way_t;
    value: bit_t;
  end;

var
  tag: array [way_t] of tag_entry_t;
  rrpv: array [way_t] of rrpv_t;
  data: array [way_t] of bit_t;
  memory: array [line_t] of bit_t;
  latest: array [line_t] of bit_t;
  tracker: array [tracker_id_t] of tracker_entry_t;
  active: 0 .. TRACKERS;
  stage: array [stage_t] of tracker_ref_t;
  write_stage: boolean;
  tag_count: 0 .. TAG_QUEUE;
  tag_queue: array [tag_index_t] of tag_write_t;
  victim: array [entry_id_t] of victim_entry_t;
  victim_count: 0 .. VICTIM_ENTRIES;
  port_stopped: boolean;
  script_position: script_index_t;
  script_line: array [0 .. 2] of line_t;
  requests_left: 0 .. REQUESTS;
  misses: 0 .. SCRIPT_LENGTH;
  data_next: 0 .. TRACKERS * (WAYS + 1);

-- trackers sit in admission order, oldest at index 0, and move down as older ones retire

function is_active(t: tracker_id_t): boolean;
begin
  return t < active;
end;

function older(u: tracker_id_t; t: tracker_id_t): boolean;
begin
  return u < t & t < active;
end;

function holds_way(t: tracker_id_t): boolean;
begin
  return tracker[t].phase = phase_read
       | tracker[t].phase = phase_writeback
       | tracker[t].phase = phase_write
       | tracker[t].phase = phase_miss
       | tracker[t].phase = phase_write_miss;
end;

function reserves_way(t: tracker_id_t): boolean;
begin
  return tracker[t].phase = phase_miss | tracker[t].phase = phase_write_miss;
end;

function holds_order(u: tracker_id_t): boolean;
begin
  return is_active(u) & !(ORDER_AT_QUEUE = 1 & tracker[u].phase = phase_respond);
end;

function busy(w: way_t): boolean;
begin
  return exists u: tracker_id_t do holds_way(u) & tracker[u].way = w end;
end;

function port_count(p: port_t): 0 .. TRACKERS;
var
  count: 0 .. TRACKERS;
begin
  count := 0;
  for t: tracker_id_t do
    if is_active(t) & tracker[t].operation != operation_set then
      if tracker[t].port = p then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- admission order

function can_enter(t: tracker_id_t): boolean;
begin
  for u: tracker_id_t do
    if older(u, t) then
      if tracker[u].phase = phase_waiting then
        return false;
      end;
      if tracker[u].phase = phase_parked & PARK_CLOSES_SET = 1 then
        return false;
      end;
      if holds_order(u) then
        if tracker[t].operation = operation_set | tracker[u].operation = operation_set then
          return false;
        end;
        if tracker[u].line = tracker[t].line
           & (tracker[t].operation = operation_write
              | tracker[u].operation = operation_write) then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- replacement

function candidate(w: way_t): boolean;
begin
  return tag[w].state != tag_pending & (EXCLUDE_BUSY = 0 | !busy(w));
end;

function usable(w: way_t): boolean;
begin
  if CHOSEN_WAY_WAIT = 1 then
    return true;
  else
    return candidate(w);
  end;
end;

function choose_victim(): way_ref_t;
var
  highest: 0 .. 4;
  chosen: way_ref_t;
begin
  for w: way_t do
    if usable(w) & tag[w].state = tag_invalid then
      return w;
    end;
  end;

  highest := 4;
  chosen := WAYS;
  for w: way_t do
    if usable(w) then
      if highest = 4 | rrpv[w] > highest then
        highest := rrpv[w];
        chosen := w;
      end;
    end;
  end;

  -- with the chosen-way rule a pending or busy choice waits for that way
  if chosen < WAYS & CHOSEN_WAY_WAIT = 1 then
    if !candidate(chosen) then
      return WAYS;
    end;
  end;
  return chosen;
end;

procedure age_candidates();
var
  highest: 0 .. 4;
begin
  highest := 4;
  for w: way_t do
    if usable(w) & tag[w].state != tag_invalid then
      if highest = 4 | rrpv[w] > highest then
        highest := rrpv[w];
      end;
    end;
  end;
  if highest < 4 then
    for w: way_t do
      if usable(w) & tag[w].state != tag_invalid then
        rrpv[w] := rrpv[w] + 3 - highest;
      end;
    end;
  end;
end;

-- victim buffer

function free_entries(): 0 .. VICTIM_ENTRIES;
begin
  return VICTIM_ENTRIES - victim_count;
end;

function dirty_ways(): 0 .. WAYS;
var
  count: 0 .. WAYS;
begin
  count := 0;
  for w: way_t do
    if tag[w].state = tag_valid then
      if tag[w].dirty then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function line_in_victim_buffer(l: line_t): boolean;
begin
  return exists e: entry_id_t do
    victim[e].state != entry_free & victim[e].line = l
  end;
end;

-- entries also sit in allocation order

procedure allocate_entry(w: way_t; t: tracker_id_t);
begin
  assert "victim buffer overflow" victim_count < VICTIM_ENTRIES;
  victim[victim_count].state := entry_reading;
  victim[victim_count].line := tag[w].line;
  victim[victim_count].way := w;
  victim_count := victim_count + 1;
  tracker[t].victim_queued[w] := true;
end;

procedure release_entry(e: entry_id_t);
begin
  for f: entry_id_t do
    if f >= e & f + 1 < victim_count then
      victim[f] := victim[f + 1];
    end;
  end;
  victim_count := victim_count - 1;
  undefine victim[victim_count];
  victim[victim_count].state := entry_free;
end;

-- tag pipeline

procedure queue_tag_write(w: way_t; state: tag_state_t; l: line_t; dirty: boolean; t: tracker_id_t);
begin
  assert "tag write queue overflow" tag_count < TAG_QUEUE;
  tag_queue[tag_count].way := w;
  tag_queue[tag_count].entry.state := state;
  if state != tag_invalid then
    tag_queue[tag_count].entry.line := l;
    tag_queue[tag_count].entry.dirty := dirty;
  end;
  tag_queue[tag_count].owner := t;
  tag_count := tag_count + 1;
  tracker[t].tag_writes := tracker[t].tag_writes + 1;
end;

procedure perform_tag_write();
var
  write: tag_write_t;
begin
  write := tag_queue[0];
  for i: tag_index_t do
    if i + 1 < tag_count then
      tag_queue[i] := tag_queue[i + 1];
    end;
  end;
  tag_count := tag_count - 1;
  undefine tag_queue[tag_count];
  tag[write.way] := write.entry;
  tracker[write.owner].tag_writes := tracker[write.owner].tag_writes - 1;
end;

function hit_way(t: tracker_id_t): way_ref_t;
begin
  for w: way_t do
    if tag[w].state != tag_invalid then
      if tag[w].line = tracker[t].line then
        return w;
      end;
    end;
  end;
  return WAYS;
end;

function decide(t: tracker_id_t): decision_t;
var
  w: way_ref_t;
  victim_way: way_ref_t;
begin
  if tracker[t].operation = operation_set then
    if free_entries() < dirty_ways() then
      return decide_park;
    end;
    return decide_sweep;
  end;

  w := hit_way(t);
  if w < WAYS then
    if tag[w].state = tag_valid then
      return decide_hit;
    end;
    return decide_merge;
  end;

  victim_way := choose_victim();
  if victim_way = WAYS then
    return decide_park;
  end;
  if tag[victim_way].state = tag_valid then
    if tag[victim_way].dirty & free_entries() = 0 then
      return decide_park;
    end;
  end;
  return decide_miss;
end;

procedure respond(t: tracker_id_t);
begin
  if tracker[t].operation = operation_read then
    assert "read returns the latest older write" tracker[t].value = tracker[t].expected;
  end;
  tracker[t].phase := phase_respond;
  undefine tracker[t].way;
  undefine tracker[t].merge;
  undefine tracker[t].data_queued;
  undefine tracker[t].victim_queued;
  undefine tracker[t].tag_writes;
  undefine tracker[t].memory;
end;

procedure resolve(t: tracker_id_t);
var
  decision: decision_t;
  w: way_t;
  owner: tracker_ref_t;
begin
  decision := decide(t);
  if decision = decide_park then
    tracker[t].phase := phase_parked;
    return;
  end;

  assert "set decides out of admission order"
    forall u: tracker_id_t do
      !older(u, t)
      | (tracker[u].phase != phase_waiting & tracker[u].phase != phase_parked)
    end;

  tracker[t].data_queued := false;
  tracker[t].tag_writes := 0;
  for v: way_t do
    tracker[t].victim_queued[v] := false;
  end;

  switch decision
  case decide_sweep:
    tracker[t].phase := phase_sweep;
    for v: way_t do
      if tag[v].state = tag_valid then
        if tag[v].dirty then
          allocate_entry(v, t);
        else
          undefine data[v];
        end;
        undefine rrpv[v];
        queue_tag_write(v, tag_invalid, tag[v].line, false, t);
      end;
    end;

  case decide_hit:
    w := hit_way(t);
    tracker[t].way := w;
    rrpv[w] := 0;
    tracker[t].data_queued := true;
    if tracker[t].operation = operation_read then
      tracker[t].phase := phase_read;
    else
      tracker[t].phase := phase_write;
      if !tag[w].dirty then
        queue_tag_write(w, tag_valid, tracker[t].line, true, t);
      end;
    end;

  case decide_merge:
    w := hit_way(t);
    assert "write meets a pending line" tracker[t].operation = operation_read;
    owner := TRACKERS;
    for u: tracker_id_t do
      if tracker[u].phase = phase_miss then
        if tracker[u].way = w then
          owner := u;
        end;
      end;
    end;
    assert "pending line without its miss" owner < TRACKERS;
    assert "merge onto another line" tracker[owner].line = tracker[t].line;
    assert "merge onto a write" tracker[owner].operation = operation_read;
    rrpv[w] := 0;
    tracker[t].merge := owner;
    if tracker[owner].memory = memory_returned then
      tracker[t].value := tracker[owner].value;
      respond(t);
    else
      tracker[t].phase := phase_merged;
    end;

  case decide_miss:
    w := choose_victim();
    if tag[w].state != tag_invalid then
      age_candidates();
    end;
    rrpv[w] := 2;
    tracker[t].way := w;
    if tag[w].state = tag_valid then
      if tag[w].dirty then
        allocate_entry(w, t);
      end;
    end;
    queue_tag_write(w, tag_pending, tracker[t].line, false, t);
    if tracker[t].operation = operation_read then
      tracker[t].phase := phase_miss;
      tracker[t].memory := memory_waiting;
      if SCRIPTED = 1 then
        misses := misses + 1;
      end;
    else
      tracker[t].phase := phase_write_miss;
      tracker[t].data_queued := true;
    end;
  end;
end;

-- data array, one op per cycle because one set uses one bank pair

function way_of(t: tracker_id_t; slot: way_ref_t): way_t;
begin
  if slot < WAYS then
    return slot;
  end;
  return tracker[t].way;
end;

function data_ready(t: tracker_id_t; slot: way_ref_t): boolean;
var
  w: way_t;
begin
  if !is_active(t) then
    return false;
  end;
  if slot < WAYS then
    if tracker[t].phase != phase_miss
       & tracker[t].phase != phase_write_miss
       & tracker[t].phase != phase_sweep then
      return false;
    end;
    if !tracker[t].victim_queued[slot] then
      return false;
    end;
  else
    if !holds_way(t) then
      return false;
    end;
    if !tracker[t].data_queued then
      return false;
    end;
    if tracker[t].phase != phase_read
       & VICTIM_READ_FIRST = 1
       & tracker[t].victim_queued[tracker[t].way] then
      return false;
    end;
  end;

  -- ops to one way are never reordered
  w := way_of(t, slot);
  for u: tracker_id_t do
    if older(u, t) then
      if tracker[u].phase = phase_sweep then
        if tracker[u].victim_queued[w] then
          return false;
        end;
      elsif holds_way(u) & tracker[u].way = w then
        if tracker[u].data_queued | tracker[u].victim_queued[w] then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function data_choice(): 0 .. TRACKERS * (WAYS + 1);
var
  best: 0 .. TRACKERS * (WAYS + 1);
begin
  -- oldest tracker first, and its own data write ahead of its victim reads
  best := TRACKERS * (WAYS + 1);
  for t: tracker_id_t do
    if best = TRACKERS * (WAYS + 1) & data_ready(t, WAYS) then
      best := t * (WAYS + 1) + WAYS;
    end;
    for slot: way_t do
      if best = TRACKERS * (WAYS + 1) & data_ready(t, slot) then
        best := t * (WAYS + 1) + slot;
      end;
    end;
  end;
  return best;
end;

function reads_hit(choice: 0 .. TRACKERS * (WAYS + 1)): boolean;
begin
  if choice = TRACKERS * (WAYS + 1) then
    return false;
  end;
  return choice % (WAYS + 1) = WAYS & tracker[choice / (WAYS + 1)].phase = phase_read;
end;

procedure issue_data(t: tracker_id_t; slot: way_ref_t; corrected: boolean);
var
  w: way_t;
begin
  w := way_of(t, slot);
  if slot < WAYS then
    for e: entry_id_t do
      if victim[e].state = entry_reading then
        if victim[e].way = w then
          victim[e].value := data[w];
          victim[e].state := entry_held;
          undefine victim[e].way;
        end;
      end;
    end;
    tracker[t].victim_queued[w] := false;
    if tracker[t].phase = phase_sweep then
      undefine data[w];
    end;
    return;
  end;

  tracker[t].data_queued := false;
  switch tracker[t].phase
  case phase_read:
    tracker[t].value := data[w];
    if corrected then
      -- the corrected word is written back while the tracker holds the way
      tracker[t].phase := phase_writeback;
      tracker[t].data_queued := true;
    else
      respond(t);
    end;
  case phase_writeback:
    data[w] := tracker[t].value;
    respond(t);
  case phase_write:
    data[w] := tracker[t].value;
  case phase_miss:
    data[w] := tracker[t].value;
  case phase_write_miss:
    data[w] := tracker[t].value;
    queue_tag_write(w, tag_valid, tracker[t].line, true, t);
  end;
end;

-- memory

procedure return_fill(t: tracker_id_t);
begin
  tracker[t].value := memory[tracker[t].line];
  tracker[t].memory := memory_returned;
  tracker[t].data_queued := true;
  queue_tag_write(tracker[t].way, tag_valid, tracker[t].line, false, t);
  for u: tracker_id_t do
    if tracker[u].phase = phase_merged then
      if tracker[u].merge = t then
        tracker[u].value := tracker[t].value;
        respond(u);
      end;
    end;
  end;
end;

procedure issue_memory();
begin
  for t: tracker_id_t do
    if tracker[t].phase = phase_miss then
      if tracker[t].memory = memory_waiting
         & (READ_AFTER_VICTIM = 0 | !line_in_victim_buffer(tracker[t].line)) then
        tracker[t].memory := memory_issued;
      end;
    end;
  end;

  for e: entry_id_t do
    if victim[e].state = entry_held then
      if WRITE_AFTER_VICTIM = 0
         | !exists f: entry_id_t do
              f < e & victim[f].line = victim[e].line
            end then
        victim[e].state := entry_writing;
      end;
    end;
  end;
end;

-- completion and retirement

procedure complete();
begin
  for t: tracker_id_t do
    switch tracker[t].phase
    case phase_miss:
      if tracker[t].memory = memory_returned
         & !tracker[t].data_queued
         & tracker[t].tag_writes = 0
         & !tracker[t].victim_queued[tracker[t].way] then
        respond(t);
      end;
    case phase_write, phase_write_miss:
      if !tracker[t].data_queued
         & tracker[t].tag_writes = 0
         & !tracker[t].victim_queued[tracker[t].way] then
        respond(t);
      end;
    case phase_sweep:
      if tracker[t].tag_writes = 0
         & forall w: way_t do !tracker[t].victim_queued[w] end then
        respond(t);
      end;
    else
    end;
  end;
end;

procedure retire(t: tracker_id_t);
begin
  for u: tracker_id_t do
    if u >= t & u + 1 < active then
      tracker[u] := tracker[u + 1];
    end;
  end;
  active := active - 1;
  undefine tracker[active];
  tracker[active].phase := phase_free;

  -- renumber every reference to a tracker that moved
  for s: stage_t do
    assert "retiring tracker still in the tag pipeline" stage[s] != t;
    if stage[s] < TRACKERS & stage[s] > t then
      stage[s] := stage[s] - 1;
    end;
  end;
  for i: tag_index_t do
    if i < tag_count then
      assert "retiring tracker owns a tag write" tag_queue[i].owner != t;
      if tag_queue[i].owner > t then
        tag_queue[i].owner := tag_queue[i].owner - 1;
      end;
    end;
  end;
  for u: tracker_id_t do
    if tracker[u].phase = phase_merged then
      assert "retiring tracker has merged reads" tracker[u].merge != t;
      if tracker[u].merge > t then
        tracker[u].merge := tracker[u].merge - 1;
      end;
    end;
  end;
  if data_next < TRACKERS * (WAYS + 1) then
    assert "retiring tracker has a data op" data_next / (WAYS + 1) != t;
    if data_next / (WAYS + 1) > t then
      data_next := data_next - (WAYS + 1);
    end;
  end;
end;

-- admission

function can_admit(p: port_t): boolean;
begin
  return active < TRACKERS & requests_left > 0 & port_count(p) < PORT_LIMIT;
end;

procedure admit(operation: operation_t; p: port_t; l: line_t);
var
  t: tracker_id_t;
begin
  assert "no free tracker" active < TRACKERS;
  t := active;
  active := active + 1;
  requests_left := requests_left - 1;
  tracker[t].phase := phase_waiting;
  tracker[t].operation := operation;
  tracker[t].port := p;
  tracker[t].line := l;
  if operation = operation_read then
    tracker[t].expected := latest[l];
  else
    -- every write flips its line, so a read of any older value is caught
    for v: bit_t do
      if v != latest[l] then
        tracker[t].value := v;
      end;
    end;
    latest[l] := tracker[t].value;
  end;
end;

-- reset, with every tag invalid

startstate
var
  initial: bit_t;
  position: 0 .. 3;
begin
  for w: way_t do
    undefine tag[w];
    tag[w].state := tag_invalid;
    undefine rrpv[w];
    undefine data[w];
  end;
  for v: bit_t do
    initial := v;
  end;
  for l: line_t do
    memory[l] := initial;
    latest[l] := initial;
  end;

  -- the script reads A, B, C, B
  undefine script_line;
  if SCRIPTED = 1 then
    position := 0;
    for l: line_t do
      if position < 3 then
        script_line[position] := l;
        position := position + 1;
      end;
    end;
  end;
  for t: tracker_id_t do
    undefine tracker[t];
    tracker[t].phase := phase_free;
  end;
  active := 0;
  for s: stage_t do
    stage[s] := TRACKERS;
  end;
  write_stage := false;
  tag_count := 0;
  for i: tag_index_t do
    undefine tag_queue[i];
  end;
  for e: entry_id_t do
    undefine victim[e];
    victim[e].state := entry_free;
  end;
  victim_count := 0;
  port_stopped := false;
  script_position := 0;
  misses := 0;
  requests_left := REQUESTS;
  data_next := TRACKERS * (WAYS + 1);
end;

-- one clock cycle

ruleset data_mode: data_mode_t do
  rule "cycle"
    data_mode = data_issue
    | (data_mode = data_stall & data_next < TRACKERS * (WAYS + 1))
    | (data_mode = data_corrected & reads_hit(data_next))
  ==>
  var
    pipe_busy: boolean;
    selected: tracker_ref_t;
    wrote: boolean;
    finished: tracker_ref_t;
  begin
    pipe_busy := write_stage
               | exists s: stage_t do stage[s] < TRACKERS end;

    -- data op, chosen at the end of the previous cycle
    if data_mode != data_stall & data_next < TRACKERS * (WAYS + 1) then
      issue_data(data_next / (WAYS + 1), data_next % (WAYS + 1), data_mode = data_corrected);
    end;
    data_next := TRACKERS * (WAYS + 1);

    -- T3
    if stage[3] < TRACKERS then
      resolve(stage[3]);
    end;

    -- T0 picks tag writes, then replays, then admitted requests
    selected := TRACKERS;
    wrote := false;
    if !pipe_busy | SET_HAZARD = 0 then
      if tag_count > 0 then
        perform_tag_write();
        wrote := true;
      else
        for t: tracker_id_t do
          if selected = TRACKERS & tracker[t].phase = phase_parked then
            if decide(t) != decide_park then
              selected := t;
            end;
          end;
        end;
        for t: tracker_id_t do
          if selected = TRACKERS & tracker[t].phase = phase_waiting then
            if can_enter(t) then
              selected := t;
            end;
          end;
        end;
        if selected < TRACKERS then
          tracker[selected].phase := phase_lookup;
        end;
      end;
    end;

    -- shift T1 to T3
    stage[3] := stage[2];
    stage[2] := stage[1];
    stage[1] := selected;
    write_stage := wrote;

    issue_memory();
    complete();

    -- set ops answer nobody and retire once finished
    finished := TRACKERS;
    for t: tracker_id_t do
      if tracker[t].phase = phase_respond & tracker[t].operation = operation_set then
        finished := t;
      end;
    end;
    if finished < TRACKERS then
      retire(finished);
    end;

    data_next := data_choice();
  end;
end;

-- the environment acts between clock edges

ruleset l: line_t do
  ruleset p: port_t do
    rule "read arrives"
      SCRIPTED = 0 & can_admit(p)
    ==>
    begin
      admit(operation_read, p, l);
    end;

    rule "write arrives"
      SCRIPTED = 0 & can_admit(p)
    ==>
    begin
      admit(operation_write, p, l);
    end;
  end;
end;

rule "set op arrives"
  SCRIPTED = 0 & SET_OPERATIONS = 1 & active < TRACKERS & requests_left > 0
==>
begin
  requests_left := requests_left - 1;
  tracker[active].phase := phase_waiting;
  tracker[active].operation := operation_set;
  active := active + 1;
end;

rule "script request arrives"
  SCRIPTED = 1 & script_position < SCRIPT_LENGTH & active < TRACKERS
==>
begin
  if script_position = 3 then
    admit(operation_read, 0, script_line[1]);
  else
    admit(operation_read, 0, script_line[script_position]);
  end;
  script_position := script_position + 1;
end;

ruleset t: tracker_id_t do
  rule "memory returns fill"
    tracker[t].phase = phase_miss & tracker[t].memory = memory_issued
  ==>
  begin
    return_fill(t);
  end;

  rule "response leaves"
    tracker[t].phase = phase_respond
    & !(port_stopped & tracker[t].port = 0)
  ==>
  begin
    retire(t);
  end;
end;

ruleset e: entry_id_t do
  rule "memory completes write-back"
    victim[e].state = entry_writing
  ==>
  begin
    memory[victim[e].line] := victim[e].value;
    release_entry(e);
  end;
end;

rule "port 0 stops taking responses"
  PORT_STALL = 1 & !port_stopped
==>
begin
  port_stopped := true;
end;

-- ownership

invariant "no set holds a tag twice"
  forall v: way_t do
    forall w: way_t do
      v = w
      | tag[v].state = tag_invalid
      | tag[w].state = tag_invalid
      | tag[v].line != tag[w].line
    end
  end;

invariant "one tracker per reserved way"
  forall t: tracker_id_t do
    forall u: tracker_id_t do
      t = u
      | !reserves_way(t)
      | !reserves_way(u)
      | tracker[t].way != tracker[u].way
    end
  end;

invariant "every pending way has its miss"
  forall w: way_t do
    tag[w].state != tag_pending
    | exists t: tracker_id_t do
        reserves_way(t) & tracker[t].way = w & tracker[t].line = tag[w].line
      end
  end;

-- data at rest

function line_quiet(l: line_t): boolean;
begin
  return forall t: tracker_id_t do
           !is_active(t)
           | (tracker[t].operation != operation_set
              & tracker[t].line != l
              & (!reserves_way(t)
                 | tag[tracker[t].way].state = tag_invalid
                 | tag[tracker[t].way].line != l))
         end
       & !line_in_victim_buffer(l);
end;

invariant "line at rest holds its latest write"
  forall l: line_t do
    !line_quiet(l)
    | (exists w: way_t do
         tag[w].state = tag_valid & tag[w].line = l
         & data[w] = latest[l]
         & (tag[w].dirty | memory[l] = latest[l])
       end)
    | ((forall w: way_t do tag[w].state = tag_invalid | tag[w].line != l end)
       & memory[l] = latest[l])
  end;

-- progress

liveness "trackers drain"
  forall t: tracker_id_t do
    tracker[t].phase = phase_free
    | (port_stopped & tracker[t].operation != operation_set & tracker[t].port = 0)
  end;

cover "read merges onto a pending fill"
  exists t: tracker_id_t do tracker[t].phase = phase_merged end;

cover "miss parks on a full set"
  exists t: tracker_id_t do tracker[t].phase = phase_parked end;

-- read A, B, C, B on its own

invariant "read A, B, C, B misses three times"
  SCRIPTED = 0
  | script_position < SCRIPT_LENGTH
  | active > 0
  | misses = 3;

cover "read A, B, C, B completes"
  SCRIPTED = 0 | (script_position = SCRIPT_LENGTH & active = 0);
