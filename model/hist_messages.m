-- Histogram cache message protocol

-- Sizes at which lines, MSHRs and write-backs collide
const
  ADDRESSES: 4;
  WAYS: 2;
  MSHRS: 2;
  COUNTERS: 2;
  COUNTER_MAX: 3;
  WRITE_DEPTH: 2;
  FRAME_INCREMENTS: 7;

type
  address_t: scalarset(ADDRESSES);
  way_t: scalarset(WAYS);
  mshr_t: scalarset(MSHRS);
  counter_t: scalarset(COUNTERS);
  value_t: 0..COUNTER_MAX;
  total_t: 0..FRAME_INCREMENTS;
  write_count_t: 0..WRITE_DEPTH;
  line_t: array [counter_t] of value_t;

  phase_t: enum {RUN, DRAIN};
  mshr_state_t: enum {MSHR_FREE, MSHR_HELD, MSHR_READ};
  read_state_t: enum {READ_NONE, READ_ADDRESS, READ_DATA};

  cache_line_t: record
    valid: boolean;
    tag: address_t;
    data: line_t;
  end;

  mshr_entry_t: record
    state: mshr_state_t;
    address: address_t;
    delta: line_t;
  end;

  read_message_t: record
    state: read_state_t;
    address: address_t;
    data: line_t;
  end;

  write_message_t: record
    address: address_t;
    data: line_t;
  end;

var
  -- Controller
  phase: phase_t;
  cache: array [way_t] of cache_line_t;
  mshr: array [mshr_t] of mshr_entry_t;
  pending_count: write_count_t;
  pending: array [0..WRITE_DEPTH-1] of address_t;
  saturated: total_t;

  -- Channels: reads by ID, writes in order, responses in order
  reads: array [mshr_t] of read_message_t;
  write_count: write_count_t;
  writes: array [0..WRITE_DEPTH-1] of write_message_t;
  responses: write_count_t;

  -- Memory and the increments issued in this frame
  memory: array [address_t] of line_t;
  issued: total_t;
  increments: array [address_t] of array [counter_t] of total_t;

-- Saturating add
function saturate(value: 0..(FRAME_INCREMENTS+2*COUNTER_MAX)): value_t;
begin
  if value > COUNTER_MAX then
    return COUNTER_MAX;
  end;
  return value;
end;

function excess(value: 0..(2*COUNTER_MAX)): 0..COUNTER_MAX;
begin
  if value > COUNTER_MAX then
    return value - COUNTER_MAX;
  end;
  return 0;
end;

function write_pending(address: address_t): boolean;
begin
  for i: 0..WRITE_DEPTH-1 do
    if i < pending_count & pending[i] = address then
      return true;
    end;
  end;
  return false;
end;

function cached(address: address_t): boolean;
begin
  for w: way_t do
    if cache[w].valid & cache[w].tag = address then
      return true;
    end;
  end;
  return false;
end;

function in_flight(address: address_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].state != MSHR_FREE & mshr[m].address = address then
      return true;
    end;
  end;
  return false;
end;

function mshr_busy(): boolean;
begin
  for m: mshr_t do
    if mshr[m].state != MSHR_FREE then
      return true;
    end;
  end;
  return false;
end;

function free_mshr(): boolean;
begin
  for m: mshr_t do
    if mshr[m].state = MSHR_FREE then
      return true;
    end;
  end;
  return false;
end;

function cache_valid(): boolean;
begin
  for w: way_t do
    if cache[w].valid then
      return true;
    end;
  end;
  return false;
end;

-- Queue a write-back and record it as pending
procedure write_back(address: address_t; data: line_t);
begin
  assert write_count < WRITE_DEPTH "write channel overflow";
  assert !write_pending(address) "second write-back of one line in flight";
  writes[write_count].address := address;
  writes[write_count].data := data;
  write_count := write_count + 1;
  pending[pending_count] := address;
  pending_count := pending_count + 1;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].state := MSHR_FREE;
  undefine mshr[m].address;
  undefine mshr[m].delta;
  reads[m].state := READ_NONE;
  undefine reads[m].address;
  undefine reads[m].data;
end;

procedure clear_frame();
begin
  phase := RUN;
  saturated := 0;
  issued := 0;
  for a: address_t do
    for c: counter_t do
      memory[a][c] := 0;
      increments[a][c] := 0;
    end;
  end;
end;

startstate
begin
  for w: way_t do
    cache[w].valid := false;
    undefine cache[w].tag;
    undefine cache[w].data;
  end;
  for m: mshr_t do
    clear_mshr(m);
  end;
  pending_count := 0;
  undefine pending;
  write_count := 0;
  undefine writes;
  responses := 0;
  clear_frame();
end;

-- Increment: hit, merge or allocate
ruleset a: address_t; c: counter_t do
  rule "increment"
    phase = RUN & issued < FRAME_INCREMENTS & (cached(a) | in_flight(a) | free_mshr())
  ==>
  var
    done: boolean;
  begin
    issued := issued + 1;
    increments[a][c] := increments[a][c] + 1;
    done := false;

    for w: way_t do
      if !done & cache[w].valid & cache[w].tag = a then
        if cache[w].data[c] = COUNTER_MAX then
          saturated := saturated + 1;
        end;
        cache[w].data[c] := saturate(cache[w].data[c] + 1);
        done := true;
      end;
    end;

    for m: mshr_t do
      if !done & mshr[m].state != MSHR_FREE & mshr[m].address = a then
        if mshr[m].delta[c] = COUNTER_MAX then
          saturated := saturated + 1;
        end;
        mshr[m].delta[c] := saturate(mshr[m].delta[c] + 1);
        done := true;
      end;
    end;

    for m: mshr_t do
      if !done & mshr[m].state = MSHR_FREE then
        mshr[m].address := a;
        for k: counter_t do
          mshr[m].delta[k] := 0;
        end;
        mshr[m].delta[c] := 1;
        if write_pending(a) then
          mshr[m].state := MSHR_HELD;
        else
          mshr[m].state := MSHR_READ;
          reads[m].state := READ_ADDRESS;
          reads[m].address := a;
        end;
        done := true;
      end;
    end;

    assert done "increment neither hit, merged nor allocated";
  end;
end;

-- Memory serves a read in any order
ruleset m: mshr_t do
  rule "memory read"
    reads[m].state = READ_ADDRESS
  ==>
  begin
    reads[m].data := memory[reads[m].address];
    reads[m].state := READ_DATA;
  end;
end;

-- Read data: refill and install, writing back a valid victim
ruleset m: mshr_t; w: way_t do
  rule "read data"
    reads[m].state = READ_DATA
    & (cache[w].valid -> (pending_count < WRITE_DEPTH & forall v: way_t do cache[v].valid end))
  ==>
  var
    line: line_t;
    address: address_t;
  begin
    assert mshr[m].state = MSHR_READ "read data for an MSHR that sent no read";
    address := reads[m].address;
    assert mshr[m].address = address "read data for another line";

    if cache[w].valid then
      write_back(cache[w].tag, cache[w].data);
    end;

    for c: counter_t do
      line[c] := saturate(reads[m].data[c] + mshr[m].delta[c]);
      saturated := saturated + excess(reads[m].data[c] + mshr[m].delta[c]);
    end;
    cache[w].valid := true;
    cache[w].tag := address;
    cache[w].data := line;
    clear_mshr(m);
  end;
end;

-- Memory applies writes in order and answers each
rule "memory write"
  write_count > 0 & responses < WRITE_DEPTH
==>
begin
  memory[writes[0].address] := writes[0].data;
  for i: 0..WRITE_DEPTH-2 do
    if i + 1 < write_count then
      writes[i] := writes[i+1];
    else
      undefine writes[i];
    end;
  end;
  undefine writes[WRITE_DEPTH-1];
  write_count := write_count - 1;
  responses := responses + 1;
end;

-- Write response: retire the oldest write-back and release a read held on it
rule "write response"
  responses > 0
==>
var
  address: address_t;
begin
  assert pending_count > 0 "write response with no write-back pending";
  address := pending[0];
  for i: 0..WRITE_DEPTH-2 do
    if i + 1 < pending_count then
      pending[i] := pending[i+1];
    else
      undefine pending[i];
    end;
  end;
  undefine pending[WRITE_DEPTH-1];
  pending_count := pending_count - 1;
  responses := responses - 1;

  for m: mshr_t do
    if mshr[m].state = MSHR_HELD & mshr[m].address = address then
      mshr[m].state := MSHR_READ;
      reads[m].state := READ_ADDRESS;
      reads[m].address := address;
    end;
  end;
end;

-- Frame close at any point of the frame
rule "frame close"
  phase = RUN
==>
begin
  phase := DRAIN;
end;

-- Flush one line once every MSHR has retired
ruleset w: way_t do
  rule "flush line"
    phase = DRAIN & !mshr_busy() & cache[w].valid & pending_count < WRITE_DEPTH
  ==>
  begin
    write_back(cache[w].tag, cache[w].data);
    cache[w].valid := false;
    undefine cache[w].tag;
    undefine cache[w].data;
  end;
end;

-- Done: check memory and start the next frame with the same base
rule "frame done"
  phase = DRAIN & !mshr_busy() & !cache_valid() & pending_count = 0 & write_count = 0 & responses = 0
==>
var
  total: 0..FRAME_INCREMENTS*2;
begin
  total := saturated;
  for a: address_t do
    for c: counter_t do
      assert memory[a][c] = saturate(increments[a][c]) "memory differs from the increments after flush";
      total := total + memory[a][c];
    end;
  end;
  assert total = issued "counters plus saturation differ from the increments";
  clear_frame();
end;

-- One owner per line
invariant "one owner per line"
  forall a: address_t do
    !(cached(a) & in_flight(a))
    & forall v: way_t do forall w: way_t do
        (v != w & cache[v].valid & cache[w].valid) -> cache[v].tag != cache[w].tag
      end end
    & forall m: mshr_t do forall n: mshr_t do
        (m != n & mshr[m].state != MSHR_FREE & mshr[n].state != MSHR_FREE) -> mshr[m].address != mshr[n].address
      end end
  end;

-- No read of a line while its write-back awaits its response
invariant "no read behind a pending write-back"
  forall m: mshr_t do
    reads[m].state != READ_NONE -> !write_pending(reads[m].address)
  end;

-- Every frame can finish
liveness "frame completes"
  phase = RUN & issued = 0;

cover "held read" exists m: mshr_t do mshr[m].state = MSHR_HELD end;
cover "saturated delta" exists m: mshr_t do exists c: counter_t do
  mshr[m].state != MSHR_FREE & mshr[m].delta[c] = COUNTER_MAX end end;
cover "two reads out" forall m: mshr_t do reads[m].state = READ_DATA end;
