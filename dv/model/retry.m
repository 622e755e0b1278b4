const
  SOURCES: 2;
  TRANSACTIONS: 2;
  TRACKERS: 2;
  PORT_LIMIT: 1;
  QUEUE_DEPTH: 4;
  FIFO_DEPTH: 4;
  STOPPING_SOURCES: 2;

  -- rules of the architecture, cleared one at a time by the runner to show each is needed
  LEVEL_GRANT: 1;
  SKIP_AT_LIMIT: 1;
  RESERVATION_TIMEOUT: 1;
  RESEND_RELEASE: 1;
  ORDERED_QUEUE: 1;
  GENERATION_MATCH: 1;
  GRANT_ORDER: 1;
  OLDEST_MATCH: 1;
  RESERVATION_RANK: 1;
  RANK_DROP: 1;
  FLAG_NEXT_STATE: 1;

  -- cycle timing of the trackers, each abstracted to an extra step that other rules can pass
  GRANT_PICK: 1;
  STALE_PENDING: 1;
  RELEASE_DELAY: 0;

type
  source_t: 0 .. SOURCES - 1;
  transaction_t: scalarset(TRANSACTIONS);
  generation_t: 0 .. 1;
  fifo_index_t: 0 .. FIFO_DEPTH - 1;
  tracker_t: scalarset(TRACKERS);
  rank_t: 0 .. TRACKERS - 1;
  queue_index_t: 0 .. QUEUE_DEPTH - 1;

  transaction_state_t: enum {
    request_idle,
    request_sent,
    request_retried,
    request_resent
  };

  tracker_state_t: enum {
    tracker_free,
    tracker_reserved,
    tracker_expired,
    tracker_busy,
    tracker_responding
  };

  message_kind_t: enum {
    message_retry,
    message_grant,
    message_data,
    message_error
  };

  resend_outcome_t: enum {
    resend_forwarded,
    resend_refused,
    resend_lost
  };

  message_t: record
    kind: message_kind_t;
    transaction: transaction_t;
    tracker: tracker_t;
    generation: generation_t;
  end;

  request_kind_t: enum {
    request_new,
    request_resend,
    request_release
  };

  request_t: record
    kind: request_kind_t;
    transaction: transaction_t;
    generation: generation_t;
  end;

  tracker_entry_t: record
    state: tracker_state_t;
    source: source_t;
    transaction: transaction_t;
    generation: generation_t;
    left: boolean;
    rank: rank_t;
    older: array [tracker_t] of boolean;
  end;

  oldest_flag_t: record
    set: boolean;
    source: source_t;
    generation: generation_t;
  end;

var
  transaction: array [source_t] of array [transaction_t] of transaction_state_t;
  request_count: array [source_t] of 0 .. FIFO_DEPTH;
  request_fifo: array [source_t] of array [fifo_index_t] of request_t;
  response_count: array [source_t] of 0 .. QUEUE_DEPTH;
  response_queue: array [source_t] of array [queue_index_t] of message_t;
  tracker: array [tracker_t] of tracker_entry_t;
  oldest_flag: array [tracker_t] of oldest_flag_t;
  pending_grants: array [source_t] of 0 .. TRANSACTIONS;
  port_trackers: array [source_t] of 0 .. TRACKERS;
  overtaken: array [source_t] of 0 .. SOURCES - 1;
  grant_pointer: source_t;
  grant_pick: 0 .. SOURCES;
  pending_seen: boolean;
  stopped: array [source_t] of boolean;

-- request path and response queue

procedure push_request(s: source_t; kind: request_kind_t; t: transaction_t; g: generation_t);
begin
  assert "request fifo overflow" request_count[s] < FIFO_DEPTH;
  request_fifo[s][request_count[s]].kind := kind;
  if kind != request_release then
    request_fifo[s][request_count[s]].transaction := t;
  end;
  if kind != request_new then
    request_fifo[s][request_count[s]].generation := g;
  end;
  request_count[s] := request_count[s] + 1;
end;

procedure push_response(s: source_t; kind: message_kind_t; t: transaction_t);
begin
  assert "response queue overflow" response_count[s] < QUEUE_DEPTH;
  response_queue[s][response_count[s]].kind := kind;
  response_queue[s][response_count[s]].transaction := t;
  response_count[s] := response_count[s] + 1;
end;

procedure push_data(s: source_t; t: transaction_t; k: tracker_t);
begin
  push_response(s, message_data, t);
  response_queue[s][response_count[s] - 1].tracker := k;
end;

procedure push_grant(s: source_t; g: generation_t);
begin
  assert "response queue overflow" response_count[s] < QUEUE_DEPTH;
  response_queue[s][response_count[s]].kind := message_grant;
  response_queue[s][response_count[s]].generation := g;
  response_count[s] := response_count[s] + 1;
end;

procedure pop_response(s: source_t; position: queue_index_t);
begin
  for i: queue_index_t do
    if i >= position & i + 1 < response_count[s] then
      response_queue[s][i] := response_queue[s][i + 1];
    end;
  end;
  response_count[s] := response_count[s] - 1;
  undefine response_queue[s][response_count[s]];
end;

function deliverable(s: source_t; position: queue_index_t): boolean;
begin
  return position < response_count[s] & (position = 0 | ORDERED_QUEUE = 0);
end;

-- trackers and grants

function free_tracker_exists(): boolean;
begin
  return exists k: tracker_t do tracker[k].state = tracker_free end;
end;

function reserved(k: tracker_t): boolean;
begin
  return tracker[k].state = tracker_reserved | tracker[k].state = tracker_expired;
end;

function eligible(s: source_t): boolean;
begin
  return pending_grants[s] > 0
       & (port_trackers[s] < PORT_LIMIT | SKIP_AT_LIMIT = 0);
end;

function grant_ready(): boolean;
begin
  return free_tracker_exists() & exists s: source_t do eligible(s) end;
end;

procedure pick_source(var chosen: source_t);
var
  found: boolean;
  candidate: source_t;
begin
  found := false;
  for step: 0 .. SOURCES - 1 do
    candidate := (grant_pointer + step) % SOURCES;
    if !found & eligible(candidate) then
      chosen := candidate;
      found := true;
    end;
  end;
  assert "grant without an eligible source" found;

  for s: source_t do
    if s != chosen & eligible(s) then
      assert "round-robin overtaken twice" overtaken[s] < SOURCES - 1;
      overtaken[s] := overtaken[s] + 1;
    end;
  end;
  overtaken[chosen] := 0;
  grant_pointer := (chosen + 1) % SOURCES;
end;

-- Generations are kept relative to the next one that the source will be granted, which is
-- therefore always 0 and needs no variable. Every grant flips the rest of the source's.
procedure flip_generations(s: source_t);
begin
  for k: tracker_t do
    if reserved(k) & tracker[k].source = s then
      tracker[k].generation := 1 - tracker[k].generation;
    end;
  end;
  for i: queue_index_t do
    if i < response_count[s] then
      if response_queue[s][i].kind = message_grant then
        response_queue[s][i].generation := 1 - response_queue[s][i].generation;
      end;
    end;
  end;
  for i: fifo_index_t do
    if i < request_count[s] then
      if request_fifo[s][i].kind != request_new then
        request_fifo[s][i].generation := 1 - request_fifo[s][i].generation;
      end;
    end;
  end;
  for k: tracker_t do
    if oldest_flag[k].set & oldest_flag[k].source = s then
      oldest_flag[k].generation := 1 - oldest_flag[k].generation;
    end;
  end;
end;

procedure reserve_for(chosen: source_t);
var
  found: boolean;
  slot: tracker_t;
  rank: 0 .. TRACKERS;
begin
  found := false;
  for k: tracker_t do
    if !found & tracker[k].state = tracker_free then
      slot := k;
      found := true;
    end;
  end;
  flip_generations(chosen);

  -- after the flip the key of the new row holds the rows of generation 1
  rank := 0;
  for k: tracker_t do
    if reserved(k) & tracker[k].source = chosen & tracker[k].generation = 1 then
      rank := rank + 1;
    end;
  end;

  tracker[slot].state := tracker_reserved;
  tracker[slot].source := chosen;
  tracker[slot].generation := 1;
  tracker[slot].left := false;
  tracker[slot].rank := RESERVATION_RANK * rank;
  for k: tracker_t do
    tracker[slot].older[k] := k != slot & reserved(k) & tracker[k].source = chosen
      & (tracker[k].generation = 1 | !tracker[k].left | GENERATION_MATCH = 0);
  end;
  port_trackers[chosen] := port_trackers[chosen] + 1;
  assert "port over its tracker limit" port_trackers[chosen] <= PORT_LIMIT;
  pending_grants[chosen] := pending_grants[chosen] - 1;
end;

procedure send_grant();
var
  chosen: source_t;
begin
  pick_source(chosen);
  reserve_for(chosen);
end;

-- later rows of the key drop one rank, and the row leaves the grant order of its source
procedure clear_reservation(k: tracker_t);
begin
  for j: tracker_t do
    if j != k & reserved(j) then
      tracker[j].older[k] := false;
      if RANK_DROP = 1
         & tracker[j].source = tracker[k].source
         & tracker[j].generation = tracker[k].generation
         & tracker[j].rank > tracker[k].rank then
        tracker[j].rank := tracker[j].rank - 1;
      end;
    end;
  end;
end;

procedure free_tracker(k: tracker_t);
begin
  if reserved(k) then
    clear_reservation(k);
  end;
  assert "port tracker count underflow" port_trackers[tracker[k].source] > 0;
  port_trackers[tracker[k].source] := port_trackers[tracker[k].source] - 1;
  undefine tracker[k];
  tracker[k].state := tracker_free;

  -- event-driven grant, only when the level rule is switched off
  if LEVEL_GRANT = 0 & grant_ready() then
    send_grant();
  end;
end;

-- a pending source at its limit does not hold off new requests
function pending_any(): boolean;
begin
  return exists p: source_t do
    pending_grants[p] > 0 & port_trackers[p] < PORT_LIMIT
  end;
end;

function sent_rows(s: source_t; g: generation_t): 0 .. TRACKERS;
var
  count: 0 .. TRACKERS;
begin
  count := 0;
  for k: tracker_t do
    if reserved(k) & tracker[k].source = s & tracker[k].left & tracker[k].generation = g then
      count := count + 1;
    end;
  end;
  return count;
end;

function oldest_now(k: tracker_t): boolean;
begin
  return reserved(k) & tracker[k].left & tracker[k].rank = 0;
end;

function flag_current(k: tracker_t): boolean;
begin
  return oldest_flag[k].set = oldest_now(k)
       & (!oldest_now(k)
          | oldest_flag[k].source = tracker[k].source
            & oldest_flag[k].generation = tracker[k].generation);
end;

procedure register_flags();
begin
  for k: tracker_t do
    undefine oldest_flag[k];
    oldest_flag[k].set := oldest_now(k);
    if oldest_now(k) then
      oldest_flag[k].source := tracker[k].source;
      oldest_flag[k].generation := tracker[k].generation;
    end;
  end;
end;

-- The table picks rank 0 of the key among the rows whose grant has left. The checks below
-- judge that pick by the grant order alone, which the ranks do not read.
procedure match_reservation(s: source_t; g: generation_t; var found: boolean; var slot: tracker_t);
var
  matches: 0 .. TRACKERS;
  sent: 0 .. TRACKERS;
begin
  found := false;
  matches := 0;
  sent := sent_rows(s, g);
  for k: tracker_t do
    -- a stale flag register may still name a row that is no longer reserved
    if FLAG_NEXT_STATE = 0 & GENERATION_MATCH = 1 then
      if oldest_flag[k].set & oldest_flag[k].source = s & oldest_flag[k].generation = g then
        slot := k;
        found := true;
        matches := matches + 1;
      end;
    elsif reserved(k) & tracker[k].source = s then
      if GENERATION_MATCH = 0 then
        if !exists j: tracker_t do tracker[k].older[j] end then
          slot := k;
          found := true;
          matches := matches + 1;
        end;
      elsif tracker[k].left & tracker[k].generation = g
            & (OLDEST_MATCH = 1 & tracker[k].rank = 0
               | OLDEST_MATCH = 0 & tracker[k].rank + 1 = sent) then
        slot := k;
        found := true;
        matches := matches + 1;
      end;
    end;
  end;

  assert "two trackers take one request" matches <= 1;
  if found then
    assert "reservation used after it was cleared" reserved(slot);
    assert "match takes a later reservation of its key"
      !exists j: tracker_t do
        tracker[slot].older[j]
        & tracker[j].generation = tracker[slot].generation
        & tracker[j].left
      end;
  else
    assert "match misses a sent reservation of its key" sent = 0 | GENERATION_MATCH = 0;
  end;
end;

-- reset

startstate
begin
  for s: source_t do
    for t: transaction_t do
      transaction[s][t] := request_idle;
    end;
    for i: fifo_index_t do
      undefine request_fifo[s][i];
    end;
    for i: queue_index_t do
      undefine response_queue[s][i];
    end;
    request_count[s] := 0;
    response_count[s] := 0;
    pending_grants[s] := 0;
    port_trackers[s] := 0;
    overtaken[s] := 0;
    stopped[s] := false;
  end;
  for k: tracker_t do
    undefine tracker[k];
    tracker[k].state := tracker_free;
    undefine oldest_flag[k];
    oldest_flag[k].set := false;
  end;
  grant_pointer := 0;
  grant_pick := SOURCES;
  pending_seen := false;
end;

ruleset s: source_t do

  -- source side

  ruleset t: transaction_t do
    rule "source sends request"
      transaction[s][t] = request_idle
    ==>
    begin
      transaction[s][t] := request_sent;
      push_request(s, request_new, t, 0);
    end;
  end;

  ruleset position: queue_index_t do
    rule "port takes response"
      !stopped[s]
      & deliverable(s, position)
      & response_queue[s][position].kind != message_grant
    ==>
    var
      message: message_t;
    begin
      message := response_queue[s][position];
      pop_response(s, position);

      switch message.kind
      case message_retry:
        assert "retry for a request not waiting"
          transaction[s][message.transaction] = request_sent;
        transaction[s][message.transaction] := request_retried;

      case message_data:
        assert "data for a request not waiting"
          transaction[s][message.transaction] = request_sent
          | transaction[s][message.transaction] = request_resent;
        transaction[s][message.transaction] := request_idle;
        assert "data from a tracker not responding"
          tracker[message.tracker].state = tracker_responding
          & tracker[message.tracker].source = s
          & tracker[message.tracker].transaction = message.transaction;
        free_tracker(message.tracker);

      case message_error:
        assert "error completion for a request not resent"
          transaction[s][message.transaction] = request_resent;
        transaction[s][message.transaction] := request_idle;
      end;
    end;

    -- any retried request of the source may be the one resent
    ruleset outcome: resend_outcome_t; chosen: transaction_t do
      rule "port takes grant"
        !stopped[s]
        & deliverable(s, position)
        & response_queue[s][position].kind = message_grant
        & (transaction[s][chosen] = request_retried
           | !exists t: transaction_t do transaction[s][t] = request_retried end)
      ==>
      var
        g: generation_t;
      begin
        g := response_queue[s][position].generation;
        pop_response(s, position);
        assert "grant with no retried request" transaction[s][chosen] = request_retried;

        switch outcome
        case resend_forwarded:
          transaction[s][chosen] := request_resent;
          push_request(s, request_resend, chosen, g);
        case resend_refused:
          -- the ingress completes it with an error and releases the reservation
          transaction[s][chosen] := request_idle;
          if RESEND_RELEASE = 1 then
            push_request(s, request_release, chosen, g);
          end;
        case resend_lost:
          -- bad header parity, so nothing reaches the slice
          transaction[s][chosen] := request_idle;
        end;
      end;
    end;
  end;

  rule "port stops taking responses"
    s < STOPPING_SOURCES
    & forall p: source_t do !stopped[p] end
  ==>
  begin
    stopped[s] := true;
  end;

  -- slice side

  rule "slice takes request"
    request_count[s] > 0
  ==>
  var
    request: request_t;
    found: boolean;
    slot: tracker_t;
  begin
    request := request_fifo[s][0];
    for i: fifo_index_t do
      if i + 1 < request_count[s] then
        request_fifo[s][i] := request_fifo[s][i + 1];
      end;
    end;
    request_count[s] := request_count[s] - 1;
    undefine request_fifo[s][request_count[s]];

    switch request.kind
    case request_new:
      found := false;
      for k: tracker_t do
        if tracker[k].state = tracker_free then
          slot := k;
          found := true;
        end;
      end;
      -- admission may judge pending grants from the count registered in the previous cycle
      if found
         & port_trackers[s] < PORT_LIMIT
         & (STALE_PENDING = 1 & !pending_seen | STALE_PENDING = 0 & !pending_any()) then
        tracker[slot].state := tracker_busy;
        tracker[slot].source := s;
        tracker[slot].transaction := request.transaction;
        port_trackers[s] := port_trackers[s] + 1;
      else
        assert "pending grant counter overflow" pending_grants[s] < TRANSACTIONS;
        pending_grants[s] := pending_grants[s] + 1;
        push_response(s, message_retry, request.transaction);
      end;

    case request_resend:
      match_reservation(s, request.generation, found, slot);
      if exists k: tracker_t do
           reserved(k) & tracker[k].source = s & (!found | k != slot)
         end then
        cover "resend passes a reservation of its source" true;
      end;
      if found then
        assert "resend takes a reservation whose grant is in the slice" tracker[slot].left;
        clear_reservation(slot);
        tracker[slot].state := tracker_busy;
        tracker[slot].transaction := request.transaction;
        undefine tracker[slot].generation;
        undefine tracker[slot].left;
        undefine tracker[slot].rank;
        undefine tracker[slot].older;
      else
        cover "resend without a reservation" true;
        push_response(s, message_error, request.transaction);
      end;

    case request_release:
      match_reservation(s, request.generation, found, slot);
      if found then
        free_tracker(slot);
      else
        -- the time-out got there first
        cover "release without a reservation" true;
      end;
    end;
  end;
end;

ruleset k: tracker_t do
  rule "tracker completes"
    tracker[k].state = tracker_busy
  ==>
  begin
    tracker[k].state := tracker_responding;
    push_data(tracker[k].source, tracker[k].transaction, k);
  end;

  -- the grants of a source wait in the slice for the response path and leave in grant order
  rule "grant leaves slice"
    tracker[k].state = tracker_reserved & !tracker[k].left
    & (GRANT_ORDER = 0 | !exists j: tracker_t do tracker[k].older[j] & !tracker[j].left end)
  ==>
  begin
    tracker[k].left := true;
    push_grant(tracker[k].source, tracker[k].generation);

    -- the resend reaches the slice only after the flag of its grant's row is set
    if FLAG_NEXT_STATE = 0 then
      register_flags();
    end;

    -- only the age within a key is needed once a grant has left
    if GENERATION_MATCH = 1 then
      for j: tracker_t do
        if j != k & reserved(j)
           & tracker[j].source = tracker[k].source
           & tracker[j].generation != tracker[k].generation then
          tracker[j].older[k] := false;
        end;
      end;
    end;
  end;

  -- armed when the grant leaves, and it may fire while the grant or the resend is on its way
  rule "reservation times out"
    RESERVATION_TIMEOUT = 1 & tracker[k].state = tracker_reserved & tracker[k].left
  ==>
  begin
    if RELEASE_DELAY = 1 then
      tracker[k].state := tracker_expired;
    else
      free_tracker(k);
    end;
  end;

  -- released 1 to 48 cycles after the time-out, and a resend or release in between still finds it
  rule "expired reservation released"
    tracker[k].state = tracker_expired
  ==>
  begin
    free_tracker(k);
  end;
end;

rule "slice sends grant"
  LEVEL_GRANT = 1 & GRANT_PICK = 0 & grant_ready()
==>
begin
  send_grant();
end;

rule "slice picks grant source"
  LEVEL_GRANT = 1 & GRANT_PICK = 1 & grant_pick = SOURCES & grant_ready()
==>
var
  chosen: source_t;
begin
  pick_source(chosen);
  grant_pick := chosen;
end;

-- the pick becomes a grant only if the source and a tracker still have room, else it waits for its next turn
rule "slice sends picked grant"
  grant_pick != SOURCES
==>
begin
  if eligible(grant_pick) & free_tracker_exists() then
    reserve_for(grant_pick);
  else
    cover "grant pick dropped" true;
  end;
  grant_pick := SOURCES;
end;

-- the flags are registered from the present state and may lag any number of steps
rule "slice registers oldest flags"
  FLAG_NEXT_STATE = 0 & exists k: tracker_t do !flag_current(k) end
==>
begin
  register_flags();
end;

rule "slice registers pending grants"
  STALE_PENDING = 1 & pending_seen != pending_any()
==>
begin
  pending_seen := pending_any();
end;

-- bookkeeping

function held_by(s: source_t; reserved_only: boolean): 0 .. TRACKERS;
var
  count: 0 .. TRACKERS;
begin
  count := 0;
  for k: tracker_t do
    if tracker[k].state != tracker_free
       & tracker[k].source = s
       & (!reserved_only | reserved(k)) then
      count := count + 1;
    end;
  end;
  return count;
end;

function queued(s: source_t; kind: message_kind_t): 0 .. QUEUE_DEPTH;
var
  count: 0 .. QUEUE_DEPTH;
begin
  count := 0;
  for i: queue_index_t do
    if i < response_count[s] then
      if response_queue[s][i].kind = kind then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function retried(s: source_t): 0 .. TRANSACTIONS;
var
  count: 0 .. TRANSACTIONS;
begin
  count := 0;
  for t: transaction_t do
    if transaction[s][t] = request_retried then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "port tracker count matches trackers"
  forall s: source_t do port_trackers[s] = held_by(s, false) end;

invariant "reservations within the port limit"
  forall s: source_t do held_by(s, true) <= PORT_LIMIT end;

invariant "one tracker per request"
  forall k: tracker_t do
    forall j: tracker_t do
      k = j
      | tracker[k].state = tracker_free
      | reserved(k)
      | tracker[j].state = tracker_free
      | reserved(j)
      | tracker[k].source != tracker[j].source
      | tracker[k].transaction != tracker[j].transaction
    end
  end;

invariant "tracker holds a waiting request"
  forall k: tracker_t do
    tracker[k].state = tracker_free
    | reserved(k)
    | transaction[tracker[k].source][tracker[k].transaction] = request_sent
    | transaction[tracker[k].source][tracker[k].transaction] = request_resent
  end;

function in_slice(s: source_t): 0 .. TRACKERS;
var
  count: 0 .. TRACKERS;
begin
  count := 0;
  for k: tracker_t do
    if tracker[k].state = tracker_reserved & tracker[k].source = s & !tracker[k].left then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "every grant has a retried request"
  forall s: source_t do
    pending_grants[s] + in_slice(s) + queued(s, message_grant)
      = queued(s, message_retry) + retried(s)
  end;

-- progress

liveness "trackers drain"
  forall k: tracker_t do
    tracker[k].state = tracker_free | stopped[tracker[k].source]
  end;

liveness "requests complete"
  forall s: source_t do
    stopped[s] | forall t: transaction_t do transaction[s][t] = request_idle end
  end;

cover "grant skips a port at its limit"
  exists s: source_t do
    pending_grants[s] > 0 & port_trackers[s] = PORT_LIMIT
  end
  & exists k: tracker_t do tracker[k].state = tracker_free end;
