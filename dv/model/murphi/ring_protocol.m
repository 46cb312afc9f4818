-- Ring protocol across the memory manager

const
  DEPTH: 2;          -- ring slots
  LAST: 4;           -- positions written in one run
  RUNS: 2;           -- resets in one trace

type
  pos_t: 0..LAST;
  slot_t: 0..DEPTH-1;
  run_t: 0..RUNS;
  wstate_t: enum { W_FREE, W_QUEUED, W_SENT, W_DONE };
  rstate_t: enum { R_IDLE, R_SENT, R_BACK };

  entry_t: record
    run: run_t;
    pos: pos_t;
    written: boolean;
  end;

  -- One write burst of the ring writer, at most one a slot
  write_t: record
    state: wstate_t;
    pos: pos_t;
    joined: boolean;  -- combined with the burst of the slot before it
  end;

var
  memory: array [slot_t] of entry_t;
  writes: array [slot_t] of write_t;
  run: run_t;
  next_pos: pos_t;        -- next position the ring writer writes
  valid_from: pos_t;
  durable: pos_t;
  halting: boolean;       -- search reset waiting for quiet
  read_state: rstate_t;
  read_pos: pos_t;        -- next position the reader wants
  read_data: entry_t;
  overruns: 0..LAST;

function slot_of(p: pos_t): slot_t;
begin
  return p % DEPTH;
end;

-- Writes still owed a completion, in write order, start at durable
function outstanding(): boolean;
begin
  for s: slot_t do
    if writes[s].state != W_FREE then return true; endif;
  endfor;
  return false;
end;

procedure clear_search();
begin
  for s: slot_t do
    writes[s].state := W_FREE;
    writes[s].pos := 0;
    writes[s].joined := false;
  endfor;
  next_pos := 0;
  valid_from := 0;
  durable := 0;
  halting := false;
  read_state := R_IDLE;
  read_pos := 0;
  read_data.run := 0;
  read_data.pos := 0;
  read_data.written := false;
  overruns := 0;
end;

startstate
begin
  for s: slot_t do
    memory[s].run := 0;
    memory[s].pos := 0;
    memory[s].written := false;
  endfor;
  run := 0;
  clear_search();
end;

-- Ring writer: raise valid_from, then hand the burst to the memory manager
rule "writer issues"
  next_pos < LAST & !halting & next_pos < durable + DEPTH &
  writes[slot_of(next_pos)].state = W_FREE
==>
begin
  if next_pos + 1 > DEPTH & next_pos + 1 - DEPTH > valid_from then
    valid_from := next_pos + 1 - DEPTH;
  endif;
  writes[slot_of(next_pos)].state := W_QUEUED;
  writes[slot_of(next_pos)].pos := next_pos;
  writes[slot_of(next_pos)].joined := false;
  next_pos := next_pos + 1;
end;

-- Memory manager combines a queued burst with the queued one before it
ruleset s: slot_t do
  rule "combine writes"
    writes[s].state = W_QUEUED & writes[s].pos > 0 & !writes[s].joined &
    writes[slot_of(writes[s].pos - 1)].state = W_QUEUED &
    writes[slot_of(writes[s].pos - 1)].pos + 1 = writes[s].pos
  ==>
  begin
    writes[s].joined := true;
  end;
endruleset;

-- The follower of a burst is the next position, when it was joined to it
function follower(s: slot_t): boolean;
begin
  return writes[s].pos < LAST &
         writes[slot_of(writes[s].pos + 1)].joined &
         writes[slot_of(writes[s].pos + 1)].pos = writes[s].pos + 1 &
         writes[slot_of(writes[s].pos + 1)].state = writes[s].state;
end;

-- Memory manager sends a burst on write ID 0 together with its follower
ruleset s: slot_t do
  rule "send write"
    writes[s].state = W_QUEUED & !writes[s].joined
  ==>
  begin
    if follower(s) then
      writes[slot_of(writes[s].pos + 1)].state := W_SENT;
    endif;
    writes[s].state := W_SENT;
  end;
endruleset;

-- Memory performs a burst whenever it likes before the response
ruleset s: slot_t do
  rule "memory performs write"
    writes[s].state = W_SENT & !writes[s].joined
  ==>
  begin
    if follower(s) then
      memory[slot_of(writes[s].pos + 1)].run := run;
      memory[slot_of(writes[s].pos + 1)].pos := writes[s].pos + 1;
      memory[slot_of(writes[s].pos + 1)].written := true;
      writes[slot_of(writes[s].pos + 1)].state := W_DONE;
    endif;
    memory[s].run := run;
    memory[s].pos := writes[s].pos;
    memory[s].written := true;
    writes[s].state := W_DONE;
  end;
endruleset;

-- Write responses of one ID return in order; completion moves durable
rule "write completes"
  writes[slot_of(durable)].state = W_DONE & writes[slot_of(durable)].pos = durable
==>
begin
  writes[slot_of(durable)].state := W_FREE;
  durable := durable + 1;
end;

-- Reader: one read in flight on read ID 1, only of durable samples
rule "reader skips overwritten samples"
  read_state = R_IDLE & read_pos < valid_from
==>
begin
  read_pos := valid_from;
end;

rule "reader issues"
  read_state = R_IDLE & !halting & read_pos >= valid_from & read_pos < durable
==>
begin
  read_state := R_SENT;
end;

rule "memory returns read"
  read_state = R_SENT
==>
begin
  read_data := memory[slot_of(read_pos)];
  read_state := R_BACK;
end;

-- Check valid_from again once the data is back
rule "reader takes data"
  read_state = R_BACK
==>
begin
  if read_pos < valid_from then
    overruns := overruns + 1;
  else
    assert read_data.written & read_data.run = run & read_data.pos = read_pos
      "reader took data that is not the durable sample";
  endif;
  read_state := R_IDLE;
  read_pos := read_pos + 1;
end;

-- Hard reset drops every transaction in flight on both sides
rule "hard reset"
  run < RUNS
==>
begin
  run := run + 1;
  clear_search();
end;

-- Search reset: stop issuing, drain, then clear
rule "search reset requested"
  run < RUNS & !halting
==>
begin
  halting := true;
end;

rule "search reset clears"
  halting & !outstanding() & read_state = R_IDLE
==>
begin
  run := run + 1;
  clear_search();
end;

-- Stay in the finished state once every sample is written and read
rule "finished"
  next_pos = LAST & durable = LAST & read_pos = LAST & read_state = R_IDLE & !halting
==>
begin
end;

invariant "no write overtakes another write of its slot"
  forall s: slot_t do
    writes[s].state = W_FREE | slot_of(writes[s].pos) = s
  endforall;

invariant "durable never passes a write in flight"
  forall s: slot_t do
    writes[s].state = W_FREE | writes[s].pos >= durable
  endforall;

invariant "a reader never has a sample at or above durable in flight"
  read_state = R_IDLE | read_pos < durable;

invariant "valid_from stays at or below durable"
  valid_from <= durable;
