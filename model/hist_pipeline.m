-- Histogram cache pipeline, cycle by cycle

-- Two sets of one way, so lines 0 and 2 collide
const
  ADDRESSES: 3;
  SETS: 2;
  WAYS: 1;
  MSHRS: 2;
  COUNTERS: 2;
  COUNTER_MAX: 3;
  PENDING_DEPTH: 2;
  WRITE_DEPTH: 1;
  FRAME_INCREMENTS: 4;

type
  address_t: 0..ADDRESSES-1;
  set_t: 0..SETS-1;
  way_t: 0..WAYS-1;
  slot_t: 0..SETS*WAYS-1;
  mshr_t: 0..MSHRS-1;
  counter_t: 0..COUNTERS-1;
  value_t: 0..COUNTER_MAX;
  total_t: 0..FRAME_INCREMENTS;
  pending_t: 0..PENDING_DEPTH-1;
  pending_count_t: 0..PENDING_DEPTH;
  line_t: array [counter_t] of value_t;

  phase_t: enum {RUN, DRAIN, FLUSH, FINISH};
  mshr_state_t: enum {MSHR_FREE, MSHR_HELD, MSHR_ISSUE, MSHR_READ};
  read_state_t: enum {READ_NONE, READ_DATA};
  offer_t: enum {OFFER_NONE, OFFER_INCREMENT, OFFER_CLOSE};

  -- Lookup stage operations and the RAM operations they become
  lookup_kind_t: enum {LOOKUP_NONE, LOOKUP_INCREMENT, LOOKUP_REFILL, LOOKUP_FLUSH};
  ram_kind_t: enum {RAM_NONE, RAM_LINE, RAM_DELTA, RAM_ALLOCATE, RAM_REFILL, RAM_FLUSH};
  ram_target_t: enum {TARGET_NONE, TARGET_CACHE, TARGET_DELTA};

  lookup_t: record
    kind: lookup_kind_t;
    address: address_t;
    counter: counter_t;
    mshr: mshr_t;
    slot: slot_t;
    data: line_t;
  end;

  ram_op_t: record
    kind: ram_kind_t;
    slot: slot_t;
    mshr: mshr_t;
    counter: counter_t;
    data: line_t;
    write_back: boolean;
    victim: address_t;
    cache_data: line_t;
    delta_data: line_t;
    forward_cache: boolean;
    forward_delta: boolean;
  end;

  tag_t: record
    valid: boolean;
    address: address_t;
  end;

  mshr_entry_t: record
    state: mshr_state_t;
    address: address_t;
    wait_index: pending_t;
  end;

  read_t: record
    state: read_state_t;
    address: address_t;
    data: line_t;
  end;

  write_t: record
    address: address_t;
    data: line_t;
  end;

var
  -- Pipeline registers
  lookup: lookup_t;
  access: ram_op_t;
  update: ram_op_t;
  last_target: ram_target_t;
  last_line: line_t;

  -- Tables
  tags: array [slot_t] of tag_t;
  lru_way: array [set_t] of way_t;
  mshr: array [mshr_t] of mshr_entry_t;
  free_count: 0..MSHRS;
  pending: array [pending_t] of address_t;
  pending_head: pending_t;
  pending_count: pending_count_t;
  cache_ram: array [slot_t] of line_t;
  delta_ram: array [mshr_t] of line_t;

  -- Write-back data queue, read address register, response registers
  write_valid: boolean;
  write_entry: write_t;
  read_valid: boolean;
  read_id: mshr_t;
  data_valid: boolean;
  data_id: mshr_t;
  data_line: line_t;
  response_valid: boolean;

  -- Frame control
  phase: phase_t;
  sweep: 0..SETS*WAYS;
  saturated: total_t;

  -- Environment: input offer, memory
  offer: offer_t;
  offer_address: address_t;
  offer_counter: counter_t;
  reads: array [mshr_t] of read_t;
  memory: array [address_t] of line_t;
  write_count: pending_count_t;
  writes: array [0..PENDING_DEPTH-1] of write_t;
  responses: pending_count_t;
  issued: total_t;
  increments: array [address_t] of array [counter_t] of total_t;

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

function pending_slot(i: pending_t): pending_t;
begin
  return (pending_head + i) % PENDING_DEPTH;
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

function lookup_writes_back(): boolean;
begin
  return lookup.kind = LOOKUP_REFILL | lookup.kind = LOOKUP_FLUSH;
end;

function write_backs_in_flight(): 0..3;
var
  count: 0..3;
begin
  count := 0;
  if lookup_writes_back() then
    count := count + 1;
  end;
  if access.kind != RAM_NONE & access.write_back then
    count := count + 1;
  end;
  if update.kind != RAM_NONE & update.write_back then
    count := count + 1;
  end;
  return count;
end;

procedure clear_lookup();
begin
  lookup.kind := LOOKUP_NONE;
  undefine lookup.address;
  undefine lookup.counter;
  undefine lookup.mshr;
  undefine lookup.slot;
  undefine lookup.data;
end;

procedure clear_ram_op(var op: ram_op_t);
begin
  undefine op;
  op.kind := RAM_NONE;
end;

procedure clear_frame();
begin
  phase := RUN;
  undefine sweep;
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
  clear_lookup();
  clear_ram_op(access);
  clear_ram_op(update);
  last_target := TARGET_NONE;
  undefine last_line;
  for s: slot_t do
    tags[s].valid := false;
    undefine tags[s].address;
  end;
  for t: set_t do
    lru_way[t] := 0;
  end;
  for m: mshr_t do
    mshr[m].state := MSHR_FREE;
    undefine mshr[m].address;
    undefine mshr[m].wait_index;
    reads[m].state := READ_NONE;
    undefine reads[m].address;
    undefine reads[m].data;
  end;
  free_count := MSHRS;
  undefine pending;
  pending_head := 0;
  pending_count := 0;
  undefine cache_ram;
  undefine delta_ram;
  write_valid := false;
  undefine write_entry;
  read_valid := false;
  undefine read_id;
  data_valid := false;
  undefine data_id;
  undefine data_line;
  response_valid := false;
  offer := OFFER_NONE;
  undefine offer_address;
  undefine offer_counter;
  write_count := 0;
  undefine writes;
  responses := 0;
  clear_frame();
end;

-- Host offers an increment or the frame close, held until accepted
ruleset a: address_t; c: counter_t do
  rule "offer increment"
    offer = OFFER_NONE & phase = RUN & issued < FRAME_INCREMENTS
  ==>
  begin
    offer := OFFER_INCREMENT;
    offer_address := a;
    offer_counter := c;
    issued := issued + 1;
    increments[a][c] := increments[a][c] + 1;
  end;
end;

rule "offer close"
  offer = OFFER_NONE & phase = RUN
==>
begin
  offer := OFFER_CLOSE;
end;

-- Memory applies writes in order, some time after it accepts them
rule "memory write"
  write_count > 0 & responses < PENDING_DEPTH
==>
begin
  memory[writes[0].address] := writes[0].data;
  if write_count > 1 then
    writes[0] := writes[1];
  else
    undefine writes[0];
  end;
  undefine writes[PENDING_DEPTH-1];
  write_count := write_count - 1;
  responses := responses + 1;
end;

-- One clock cycle with the handshake inputs chosen by the environment
ruleset data_choice: 0..MSHRS; address_ready: boolean; write_ready: boolean; response_choice: boolean do
  rule "clock"
    (data_choice = 0 | (!data_valid & reads[data_choice-1].state = READ_DATA))
    & (response_choice -> responses > 0)
  ==>
  var
    hit: boolean;
    hit_way: way_t;
    set: set_t;
    slot: slot_t;
    merge: boolean;
    merge_mshr: mshr_t;
    free_mshr: mshr_t;
    held: boolean;
    held_index: pending_t;
    victim: way_t;
    popped: address_t;
    popped_index: pending_t;
    next_access: ram_op_t;
    old_line: line_t;
    old_delta: line_t;
    new_line: line_t;
    take_data: boolean;
    take_input: boolean;
    take_sweep: boolean;
    write_push: boolean;
    write_line: line_t;
    write_address: address_t;
    select_found: boolean;
    select_id: mshr_t;
    allocated: boolean;
    freed: boolean;
    next_lookup: lookup_t;
    write_credit: boolean;
    pending_credit: boolean;
    mshr_credit: boolean;
    issue_ready: array [mshr_t] of boolean;
    release: array [mshr_t] of boolean;
    drained: boolean;
    finished: boolean;
    saturated_total: 0..FRAME_INCREMENTS*2;
  begin
    saturated_total := saturated;
    -- Decisions taken from the registers at the start of the cycle
    write_credit := write_backs_in_flight() + (write_valid ? 1 : 0) < WRITE_DEPTH;
    pending_credit := pending_count + (lookup_writes_back() ? 1 : 0) < PENDING_DEPTH;
    mshr_credit := free_count > (lookup.kind = LOOKUP_INCREMENT ? 1 : 0);
    for m: mshr_t do
      issue_ready[m] := mshr[m].state = MSHR_ISSUE;
      release[m] := response_valid & mshr[m].state = MSHR_HELD & mshr[m].wait_index = pending_head;
    end;
    drained := phase = DRAIN & !mshr_busy();
    finished := phase = FINISH & lookup.kind = LOOKUP_NONE & access.kind = RAM_NONE & update.kind = RAM_NONE
      & !write_valid & pending_count = 0 & !response_valid;

    -- Access stage: RAM read data as it was before this cycle's write
    if (access.kind = RAM_LINE | ((access.kind = RAM_REFILL | access.kind = RAM_FLUSH) & access.write_back))
       & !isundefined(cache_ram[access.slot][0]) then
      access.cache_data := cache_ram[access.slot];
    end;
    if (access.kind = RAM_DELTA | access.kind = RAM_REFILL) & !isundefined(delta_ram[access.mshr][0]) then
      access.delta_data := delta_ram[access.mshr];
    end;

    -- Update stage: take the read or forwarded line, add, write the RAM
    write_push := false;
    undefine write_line;
    undefine write_address;
    if update.kind = RAM_NONE then
      last_target := TARGET_NONE;
      undefine last_line;
    else
      if update.kind = RAM_LINE | ((update.kind = RAM_REFILL | update.kind = RAM_FLUSH) & update.write_back) then
        if update.forward_cache then
          assert last_target = TARGET_CACHE "cache forward without a cache write";
          old_line := last_line;
        else
          old_line := update.cache_data;
        end;
      end;
      if update.kind = RAM_DELTA | update.kind = RAM_REFILL then
        if update.forward_delta then
          assert last_target = TARGET_DELTA "delta forward without a delta write";
          old_delta := last_line;
        else
          old_delta := update.delta_data;
        end;
      end;

      switch update.kind
      case RAM_LINE:
        new_line := old_line;
        if old_line[update.counter] = COUNTER_MAX then
          saturated := saturated + 1;
        end;
        new_line[update.counter] := saturate(old_line[update.counter] + 1);
        cache_ram[update.slot] := new_line;
        last_target := TARGET_CACHE;
        last_line := new_line;
      case RAM_DELTA:
        new_line := old_delta;
        if old_delta[update.counter] = COUNTER_MAX then
          saturated := saturated + 1;
        end;
        new_line[update.counter] := saturate(old_delta[update.counter] + 1);
        delta_ram[update.mshr] := new_line;
        last_target := TARGET_DELTA;
        last_line := new_line;
      case RAM_ALLOCATE:
        for k: counter_t do
          new_line[k] := 0;
        end;
        new_line[update.counter] := 1;
        delta_ram[update.mshr] := new_line;
        last_target := TARGET_DELTA;
        last_line := new_line;
      case RAM_REFILL:
        for k: counter_t do
          new_line[k] := saturate(update.data[k] + old_delta[k]);
          saturated := saturated + excess(update.data[k] + old_delta[k]);
        end;
        if update.write_back then
          write_push := true;
          write_line := old_line;
          write_address := update.victim;
        end;
        cache_ram[update.slot] := new_line;
        undefine delta_ram[update.mshr];
        last_target := TARGET_CACHE;
        last_line := new_line;
      case RAM_FLUSH:
        if update.write_back then
          write_push := true;
          write_line := old_line;
          write_address := update.victim;
        end;
        undefine cache_ram[update.slot];
        last_target := TARGET_NONE;
        undefine last_line;
      end;
    end;

    -- Access stage: mark reads of the line the update stage writes now
    next_access := access;
    if access.kind != RAM_NONE then
      next_access.forward_cache := false;
      next_access.forward_delta := false;
      if (update.kind = RAM_LINE | update.kind = RAM_REFILL)
         & (access.kind = RAM_LINE | access.kind = RAM_REFILL | access.kind = RAM_FLUSH) then
        next_access.forward_cache := update.slot = access.slot;
      end;
      if (update.kind = RAM_DELTA | update.kind = RAM_ALLOCATE)
         & (access.kind = RAM_DELTA | access.kind = RAM_REFILL) then
        next_access.forward_delta := update.mshr = access.mshr;
      end;
    end;
    update := next_access;

    -- Write response: retire the oldest write-back
    popped_index := pending_head;
    if response_valid then
      assert pending_count > 0 "write response with no write-back pending";
      popped := pending[pending_head];
    end;

    -- Lookup stage: tags, MSHRs and pending write-backs in parallel
    clear_ram_op(access);
    allocated := false;
    freed := false;
    if lookup.kind = LOOKUP_INCREMENT then
      set := lookup.address % SETS;
      hit := false;
      for w: way_t do
        if tags[set*WAYS+w].valid & tags[set*WAYS+w].address = lookup.address then
          hit := true;
          hit_way := w;
        end;
      end;
      merge := false;
      for m: mshr_t do
        if mshr[m].state != MSHR_FREE & mshr[m].address = lookup.address then
          merge := true;
          merge_mshr := m;
        end;
      end;
      assert !(hit & merge) "line both cached and in flight";

      access.counter := lookup.counter;
      access.write_back := false;
      if hit then
        access.kind := RAM_LINE;
        access.slot := set*WAYS+hit_way;
        lru_way[set] := (hit_way + 1) % WAYS;
      elsif merge then
        access.kind := RAM_DELTA;
        access.mshr := merge_mshr;
      else
        assert free_count > 0 "miss with no free MSHR";
        for m: mshr_t do
          if mshr[MSHRS-1-m].state = MSHR_FREE then
            free_mshr := MSHRS-1-m;
          end;
        end;
        held := false;
        for i: pending_t do
          if i < pending_count & pending[pending_slot(i)] = lookup.address
             & !(response_valid & pending_slot(i) = popped_index) then
            held := true;
            held_index := pending_slot(i);
          end;
        end;
        mshr[free_mshr].address := lookup.address;
        if held then
          mshr[free_mshr].state := MSHR_HELD;
          mshr[free_mshr].wait_index := held_index;
        else
          mshr[free_mshr].state := MSHR_ISSUE;
        end;
        allocated := true;
        access.kind := RAM_ALLOCATE;
        access.mshr := free_mshr;
      end;

    elsif lookup.kind = LOOKUP_REFILL then
      assert mshr[lookup.mshr].state = MSHR_READ "read data for an MSHR that sent no read";
      set := lookup.address % SETS;
      victim := lru_way[set];
      for w: way_t do
        if !tags[set*WAYS+WAYS-1-w].valid then
          victim := WAYS-1-w;
        end;
      end;
      slot := set*WAYS+victim;
      access.kind := RAM_REFILL;
      access.slot := slot;
      access.mshr := lookup.mshr;
      access.data := lookup.data;
      access.write_back := tags[slot].valid;
      if tags[slot].valid then
        assert pending_count < PENDING_DEPTH "pending table overflow";
        access.victim := tags[slot].address;
        pending[pending_slot(pending_count)] := tags[slot].address;
      end;
      tags[slot].valid := true;
      tags[slot].address := lookup.address;
      lru_way[set] := (victim + 1) % WAYS;
      mshr[lookup.mshr].state := MSHR_FREE;
      undefine mshr[lookup.mshr].address;
      undefine mshr[lookup.mshr].wait_index;
      freed := true;

    elsif lookup.kind = LOOKUP_FLUSH then
      access.kind := RAM_FLUSH;
      access.slot := lookup.slot;
      access.write_back := tags[lookup.slot].valid;
      if tags[lookup.slot].valid then
        assert pending_count < PENDING_DEPTH "pending table overflow";
        access.victim := tags[lookup.slot].address;
        pending[pending_slot(pending_count)] := tags[lookup.slot].address;
      end;
      tags[lookup.slot].valid := false;
      undefine tags[lookup.slot].address;
    end;

    -- Release the read held on the retired write-back
    for m: mshr_t do
      if release[m] then
        mshr[m].state := MSHR_ISSUE;
        undefine mshr[m].wait_index;
      end;
    end;

    -- Pending table and free count
    if access.kind != RAM_NONE & access.write_back then
      pending_count := pending_count + 1;
    end;
    if response_valid then
      undefine pending[pending_head];
      pending_head := (pending_head + 1) % PENDING_DEPTH;
      pending_count := pending_count - 1;
    end;
    response_valid := response_choice;
    if response_choice then
      responses := responses - 1;
    end;
    if allocated then
      free_count := free_count - 1;
    end;
    if freed then
      free_count := free_count + 1;
    end;

    -- Arbitration: read data, then the flush sweep, then the input
    take_data := data_valid & write_credit & pending_credit;
    take_sweep := !take_data & phase = FLUSH & sweep < SETS*WAYS & write_credit & pending_credit;
    take_input := !data_valid & phase = RUN & offer != OFFER_NONE & mshr_credit;

    undefine next_lookup;
    next_lookup.kind := LOOKUP_NONE;
    if take_data then
      next_lookup.kind := LOOKUP_REFILL;
      next_lookup.mshr := data_id;
      next_lookup.address := mshr[data_id].address;
      next_lookup.data := data_line;
      data_valid := false;
      undefine data_id;
      undefine data_line;
    elsif take_sweep then
      next_lookup.kind := LOOKUP_FLUSH;
      next_lookup.slot := sweep;
      sweep := sweep + 1;
    elsif take_input then
      if offer = OFFER_CLOSE then
        phase := DRAIN;
      else
        next_lookup.kind := LOOKUP_INCREMENT;
        next_lookup.address := offer_address;
        next_lookup.counter := offer_counter;
      end;
      offer := OFFER_NONE;
      undefine offer_address;
      undefine offer_counter;
    end;
    lookup := next_lookup;

    -- Read address channel: hold until accepted, then pick the next MSHR
    if read_valid & address_ready then
      assert reads[read_id].state = READ_NONE "second read with one ID";
      reads[read_id].state := READ_DATA;
      reads[read_id].address := mshr[read_id].address;
      reads[read_id].data := memory[mshr[read_id].address];
      read_valid := false;
      undefine read_id;
    end;
    if !read_valid then
      select_found := false;
      for m: mshr_t do
        if !select_found & issue_ready[m] then
          select_found := true;
          select_id := m;
        end;
      end;
      if select_found then
        mshr[select_id].state := MSHR_READ;
        read_valid := true;
        read_id := select_id;
      end;
    end;

    -- Write channel: one entry, address and data together
    if write_valid & write_ready then
      assert write_count < PENDING_DEPTH "write channel overflow";
      writes[write_count] := write_entry;
      write_count := write_count + 1;
      write_valid := false;
      undefine write_entry;
    end;
    if write_push then
      assert !write_valid "write-back queue overflow";
      write_valid := true;
      write_entry.address := write_address;
      write_entry.data := write_line;
    end;

    -- Read data channel register
    if data_choice > 0 then
      assert mshr[data_choice-1].state = MSHR_READ "read data for an MSHR that sent no read";
      data_valid := true;
      data_id := data_choice - 1;
      data_line := reads[data_choice-1].data;
      reads[data_choice-1].state := READ_NONE;
      undefine reads[data_choice-1].address;
      undefine reads[data_choice-1].data;
    end;

    -- Frame control
    if drained then
      phase := FLUSH;
      sweep := 0;
    elsif phase = FLUSH & sweep = SETS*WAYS then
      phase := FINISH;
      undefine sweep;
    elsif finished then
      -- Done: memory must hold the increments of the frame
      for a: address_t do
        for c: counter_t do
          assert memory[a][c] = saturate(increments[a][c]) "memory differs from the increments after flush";
          saturated_total := saturated_total + memory[a][c];
        end;
      end;
      assert saturated_total = issued "counters plus saturation differ from the increments";
      assert !mshr_busy() & !read_valid & write_count = 0 & responses = 0 "traffic left at done";
      clear_frame();
    end;
  end;
end;

-- One owner per line: cache line or MSHR
invariant "one owner per line"
  forall w: slot_t do forall m: mshr_t do
    (tags[w].valid & mshr[m].state != MSHR_FREE) -> tags[w].address != mshr[m].address
  end end
  & forall v: slot_t do forall w: slot_t do
    (v != w & tags[v].valid & tags[w].valid) -> tags[v].address != tags[w].address
  end end
  & forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].state != MSHR_FREE & mshr[n].state != MSHR_FREE) -> mshr[m].address != mshr[n].address
  end end;

-- No read of a line while its write-back awaits its response
invariant "no read behind a pending write-back"
  forall m: mshr_t do
    (reads[m].state != READ_NONE | (read_valid & read_id = m)) ->
      forall i: pending_t do
        i < pending_count -> pending[pending_slot(i)] != mshr[m].address
      end
  end;

function free_mshrs(): 0..MSHRS;
var
  count: 0..MSHRS;
begin
  count := 0;
  for m: mshr_t do
    if mshr[m].state = MSHR_FREE then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "free count"
  free_count = free_mshrs();

liveness "frame completes"
  phase = RUN & issued = 0;

cover "held read" exists m: mshr_t do mshr[m].state = MSHR_HELD end;
cover "forwarded delta" update.kind = RAM_REFILL & update.forward_delta;
cover "forwarded victim" update.kind = RAM_REFILL & update.forward_cache & update.write_back;
cover "read issued after its write response" exists m: mshr_t do mshr[m].state = MSHR_ISSUE end & response_valid;
cover "miss meets its write response"
  lookup.kind = LOOKUP_INCREMENT & response_valid & pending_count > 0 & pending[pending_head] = lookup.address;
