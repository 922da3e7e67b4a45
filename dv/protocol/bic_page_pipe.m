-- sizes
const
  REQUESTS : 3;
  LINES : 2;
  IDS : 2;
  SLOTS : 2;
  FRAMES : 2;
  POLICY_MIGRATIONS : 1;

  -- a demotion's frame reads wait for writes issued before its slot existed
  DEMOTION_READ_HOLD : true;

  -- stage 3 compares the page with every slot again before it claims one
  STAGE3_SLOT_COMPARE : true;

type
  request_t : 1..REQUESTS;
  request_or_none_t : 0..REQUESTS;
  token_t : 0..REQUESTS+2;
  slot_t : 0..SLOTS-1;
  slot_or_none_t : 0..SLOTS;
  channel_t : 1..REQUESTS+SLOTS;
  line_t : 0..LINES-1;
  id_t : scalarset(IDS);
  location_t : 0..FRAMES;
  value_t : 0..REQUESTS+1;

  tier_t : enum { ZERO, HOT, COLD };
  owner_t : enum { FREE_LIST, PAGE, SLOT, RETIRING };
  request_state_t : enum { UNUSED, QUEUED, PIPE, PARKED, READY, ISSUED, ACCESS_DONE, RETIRED };
  slot_state_t : enum { IDLE, COPY, DRAIN };
  kind_t : enum { FILL, PROMOTION, DEMOTION };
  copy_t : enum { NOT_SENT, SENT, FINISHED };
  engine_t : enum { NO_OPERATION, ADMIT_QUEUED, ADMIT_PIPE, COMMIT_QUEUED, COMMIT_PIPE };

  request_r : record
    state : request_state_t;
    id : id_t;
    write : boolean;
    first : line_t;
    last : line_t;
    parked_on : channel_t;
    expected : array [line_t] of value_t;
  end;

  slot_r : record
    state : slot_state_t;
    kind : kind_t;
    old_location : location_t;
    new_location : location_t;
    aborted : boolean;
    all_zero : boolean;
    hold : array [request_t] of boolean;
    reads : array [line_t] of copy_t;
    writes : array [line_t] of copy_t;
    data : array [line_t] of value_t;
  end;

  access_r : record
    busy : boolean;
    write : boolean;
    location : location_t;
    value : value_t;
  end;

  stage_r : record
    token : token_t;
    slot : slot_or_none_t;
    tier : tier_t;
    location : location_t;
  end;

var
  tier : tier_t;
  page_location : location_t;
  owner : array [location_t] of owner_t;
  memory : array [location_t] of array [line_t] of value_t;
  accesses : array [channel_t] of array [line_t] of access_r;
  requests : array [request_t] of request_r;
  accepted : request_or_none_t;
  reference : array [line_t] of request_or_none_t;
  slots : array [slot_t] of slot_r;
  stage2 : stage_r;
  stage3 : stage_r;
  engine : engine_t;
  engine_kind : kind_t;
  engine_slot : slot_or_none_t;
  policy_budget : 0..POLICY_MIGRATIONS;

-- helpers
const
  EXTENT : FRAMES;
  GARBAGE : REQUESTS+1;
  ADMIT : REQUESTS+1;
  COMMIT : REQUESTS+2;

function slot_channel(s : slot_t) : channel_t;
begin
  return REQUESTS + 1 + s;
end;

function overlap(a : request_t; b : request_t) : boolean;
begin
  return requests[a].first <= requests[b].last & requests[b].first <= requests[a].last;
end;

function pending(r : request_t) : boolean;
begin
  return requests[r].state = QUEUED | requests[r].state = PIPE | requests[r].state = PARKED
       | requests[r].state = READY | requests[r].state = ISSUED;
end;

function in_flight(r : request_t) : boolean;
begin
  return requests[r].state = PIPE | requests[r].state = ISSUED;
end;

function conflicts(older : request_t; younger : request_t) : boolean;
begin
  return older < younger & pending(older) & overlap(older, younger)
       & (requests[older].write | requests[younger].write);
end;

-- youngest older request in conflict
function conflict_target(r : request_t) : request_or_none_t;
var t : request_or_none_t;
begin
  t := 0;
  for o : request_t do
    if conflicts(o, r) then
      t := o;
    endif;
  endfor;
  return t;
end;

function page_slot() : slot_or_none_t;
begin
  for s : slot_t do
    if slots[s].state != IDLE then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

function free_slot() : slot_or_none_t;
begin
  for s : slot_t do
    if slots[s].state = IDLE then
      return s;
    endif;
  endfor;
  return SLOTS;
end;

function free_frame() : location_t;
begin
  for f : location_t do
    if f < EXTENT & owner[f] = FREE_LIST then
      return f;
    endif;
  endfor;
  return EXTENT;
end;

function oldest_in(st : request_state_t) : request_or_none_t;
begin
  for r : request_t do
    if requests[r].state = st then
      return r;
    endif;
  endfor;
  return 0;
end;

function channel_busy(c : channel_t) : boolean;
begin
  return exists l : line_t do accesses[c][l].busy endexists;
end;

function writes_in_flight(x : location_t) : boolean;
begin
  return exists c : channel_t do exists l : line_t do
           accesses[c][l].busy & accesses[c][l].write & accesses[c][l].location = x
         endexists endexists;
end;

function older_response_open(r : request_t) : boolean;
begin
  return exists o : request_t do
           o < r & requests[o].state != RETIRED & requests[o].id = requests[r].id
           & requests[o].write = requests[r].write
         endexists;
end;

function target_done(r : request_t) : boolean;
var c : channel_t;
begin
  c := requests[r].parked_on;
  if c <= REQUESTS then
    return requests[c].state = ACCESS_DONE | requests[c].state = RETIRED;
  else
    return slots[c - REQUESTS - 1].state = IDLE;
  endif;
end;

function pipeline_busy() : boolean;
begin
  return stage2.token != 0 | stage3.token != 0 | oldest_in(READY) != 0
       | engine = ADMIT_QUEUED | engine = COMMIT_QUEUED | oldest_in(QUEUED) != 0
       | exists r : request_t do requests[r].state = PARKED & target_done(r) endexists;
end;

procedure clear_request(r : request_t);
begin
  undefine requests[r];
  requests[r].state := RETIRED;
end;

procedure clear_slot(s : slot_t);
begin
  undefine slots[s];
  slots[s].state := IDLE;
end;

procedure clear_stage(var st : stage_r);
begin
  undefine st;
  st.token := 0;
end;

procedure clear_access(c : channel_t; l : line_t);
begin
  undefine accesses[c][l];
  accesses[c][l].busy := false;
end;

procedure send(c : channel_t; l : line_t; write : boolean; x : location_t; v : value_t);
begin
  assert !accesses[c][l].busy "second access on one channel and line";
  accesses[c][l].busy := true;
  accesses[c][l].write := write;
  accesses[c][l].location := x;
  if write then
    accesses[c][l].value := v;
  endif;
end;

procedure park(r : request_t; c : channel_t);
begin
  requests[r].state := PARKED;
  requests[r].parked_on := c;
end;

procedure issue(r : request_t; x : location_t);
begin
  for l : line_t do
    if requests[r].first <= l & l <= requests[r].last then
      send(r, l, requests[r].write, x, r);
    endif;
  endfor;
  requests[r].state := ISSUED;
end;

procedure zero_read(r : request_t);
begin
  for l : line_t do
    if requests[r].first <= l & l <= requests[r].last then
      assert requests[r].expected[l] = 0 "read returned zeros over a later write";
    endif;
  endfor;
  requests[r].state := ACCESS_DONE;
  undefine requests[r].expected;
end;

procedure open_slot(s : slot_t; k : kind_t; old : location_t; new : location_t);
begin
  clear_slot(s);
  slots[s].state := COPY;
  slots[s].kind := k;
  slots[s].new_location := new;
  slots[s].aborted := false;
  owner[new] := SLOT;
  if k != FILL then
    slots[s].old_location := old;
  endif;
  for l : line_t do
    slots[s].writes[l] := NOT_SENT;
    if k != FILL then
      slots[s].reads[l] := NOT_SENT;
    endif;
  endfor;
end;

procedure claim(r : request_t; k : kind_t; old : location_t);
var s : slot_or_none_t;
var f : location_t;
begin
  s := free_slot();
  f := free_frame();
  assert s != SLOTS "no migration slot";
  assert f != EXTENT "no frame for a host-triggered migration";
  open_slot(s, k, old, f);
  park(r, slot_channel(s));
end;

-- old locations return to the free list at their last B
procedure retire(x : location_t);
begin
  if owner[x] = RETIRING & !writes_in_flight(x) then
    owner[x] := FREE_LIST;
    for l : line_t do
      memory[x][l] := GARBAGE;
    endfor;
  endif;
end;

procedure release(x : location_t);
begin
  assert owner[x] = PAGE | owner[x] = SLOT "location released by a non-owner";
  owner[x] := RETIRING;
  retire(x);
end;

procedure initialise(t : tier_t);
begin
  undefine requests;
  for r : request_t do
    requests[r].state := UNUSED;
  endfor;
  accepted := 0;
  policy_budget := POLICY_MIGRATIONS;
  for l : line_t do
    reference[l] := 0;
  endfor;
  clear_stage(stage2);
  clear_stage(stage3);
  engine := NO_OPERATION;
  undefine engine_kind;
  undefine engine_slot;
  for s : slot_t do
    clear_slot(s);
  endfor;
  for c : channel_t do
    for l : line_t do
      clear_access(c, l);
    endfor;
  endfor;
  for x : location_t do
    owner[x] := FREE_LIST;
    for l : line_t do
      memory[x][l] := GARBAGE;
    endfor;
  endfor;
  tier := t;
  undefine page_location;
  if t = HOT then
    page_location := 0;
  elsif t = COLD then
    page_location := EXTENT;
  endif;
  if t != ZERO then
    owner[page_location] := PAGE;
    for l : line_t do
      memory[page_location][l] := 0;
    endfor;
  endif;
end;

-- stage 3 decision for a host request
procedure decide(r : request_t; s : slot_or_none_t; t : tier_t; x : location_t);
begin
  assert s = SLOTS | slots[s].state != IDLE "stage 3 saw a retired slot";
  if s != SLOTS then
    switch slots[s].kind
    case FILL:
      if requests[r].write then
        park(r, slot_channel(s));
      else
        zero_read(r);
      endif;
    case PROMOTION:
      if requests[r].write then
        park(r, slot_channel(s));
      else
        issue(r, slots[s].old_location);
      endif;
    case DEMOTION:
      if requests[r].write then
        slots[s].aborted := true;
      endif;
      issue(r, slots[s].old_location);
    endswitch;
  else
    switch t
    case ZERO:
      if requests[r].write then
        claim(r, FILL, 0);
      else
        zero_read(r);
      endif;
    case HOT:
      issue(r, x);
    case COLD:
      if requests[r].write then
        claim(r, PROMOTION, x);
      else
        issue(r, x);
      endif;
    endswitch;
  endif;
end;

-- stage 3 of a policy admission, which rechecks the entry it read
procedure admit(s : slot_or_none_t; t : tier_t; x : location_t);
var n : slot_or_none_t;
var f : location_t;
begin
  n := free_slot();
  f := free_frame();
  if s = SLOTS & n != SLOTS then
    if engine_kind = DEMOTION & t = HOT & owner[EXTENT] = FREE_LIST then
      open_slot(n, DEMOTION, x, EXTENT);
      for r : request_t do
        slots[n].hold[r] := false;
      endfor;
      engine_slot := n;
    elsif engine_kind = PROMOTION & t = COLD & f != EXTENT then
      open_slot(n, PROMOTION, x, f);
    endif;
  endif;
end;

-- stage 3 of a commit, the atomic entry write
procedure commit(s : slot_t);
begin
  switch slots[s].kind
  case FILL:
    tier := HOT;
    page_location := slots[s].new_location;
    owner[page_location] := PAGE;
  case PROMOTION:
    release(slots[s].old_location);
    tier := HOT;
    page_location := slots[s].new_location;
    owner[page_location] := PAGE;
  case DEMOTION:
    if slots[s].aborted then
      release(EXTENT);
    elsif slots[s].all_zero then
      release(EXTENT);
      release(slots[s].old_location);
      tier := ZERO;
      undefine page_location;
    else
      release(slots[s].old_location);
      tier := COLD;
      page_location := EXTENT;
      owner[EXTENT] := PAGE;
    endif;
  endswitch;
  clear_slot(s);
end;

ruleset t : tier_t do
  startstate "page" begin
    initialise(t);
  end;
endruleset;

-- host acceptance
ruleset i : id_t; w : boolean; first_line : line_t; last_line : line_t do
  rule "accept"
    accepted < REQUESTS & first_line <= last_line
  ==>
  var r : request_t;
  begin
    accepted := accepted + 1;
    r := accepted;
    requests[r].state := QUEUED;
    requests[r].id := i;
    requests[r].write := w;
    requests[r].first := first_line;
    requests[r].last := last_line;
    for l : line_t do
      if first_line <= l & l <= last_line then
        if w then
          reference[l] := r;
        else
          requests[r].expected[l] := reference[l];
        endif;
      endif;
    endfor;
  end;
endruleset;

-- one clock of the request pipeline
rule "clock"
  pipeline_busy()
==>
var source : token_t;
var target : request_or_none_t;
var seen : slot_or_none_t;
var draining : boolean;
var next2 : stage_r;
var s : slot_or_none_t;
var r : request_t;
var claimed : boolean;
var entry_tier : tier_t;
var entry_location : location_t;
begin
  -- stage 1 source: replays, then migration operations, then intake
  source := oldest_in(READY);
  if source = 0 then
    if engine = ADMIT_QUEUED | engine = COMMIT_QUEUED then
      if engine = ADMIT_QUEUED then
        source := ADMIT;
      else
        source := COMMIT;
      endif;
    else
      source := oldest_in(QUEUED);
    endif;
  endif;

  -- stage 1 compare against the table, stages 2 and 3, and last cycle's slots
  target := 0;
  seen := page_slot();
  draining := seen != SLOTS & slots[seen].state = DRAIN;
  if source != 0 & source <= REQUESTS then
    target := conflict_target(source);
  endif;

  entry_tier := tier;
  if tier != ZERO then
    entry_location := page_location;
  endif;

  -- stage 3
  claimed := false;
  if stage3.token != 0 then
    if stage3.token <= REQUESTS then
      if STAGE3_SLOT_COMPARE then
        s := page_slot();
      else
        s := stage3.slot;
      endif;
      decide(stage3.token, s, stage3.tier, stage3.location);
    elsif stage3.token = ADMIT then
      if STAGE3_SLOT_COMPARE then
        s := page_slot();
      else
        s := stage3.slot;
      endif;
      engine_slot := SLOTS;
      admit(s, stage3.tier, stage3.location);
      claimed := engine_slot != SLOTS;
      engine := NO_OPERATION;
      undefine engine_kind;
      undefine engine_slot;
    else
      commit(engine_slot);
      engine := NO_OPERATION;
      undefine engine_slot;
    endif;
  endif;

  -- stage 2 entry read
  stage3 := stage2;
  if stage3.token != 0 then
    stage3.tier := entry_tier;
    if entry_tier != ZERO then
      stage3.location := entry_location;
    endif;
  endif;

  -- stage 1 result
  clear_stage(next2);
  if source != 0 then
    if source <= REQUESTS then
      if target != 0 then
        park(source, target);
      elsif draining then
        park(source, slot_channel(seen));
      else
        requests[source].state := PIPE;
        next2.token := source;
        if !STAGE3_SLOT_COMPARE then
          next2.slot := seen;
        endif;
      endif;
    else
      next2.token := source;
      if source = ADMIT then
        engine := ADMIT_PIPE;
        if !STAGE3_SLOT_COMPARE then
          next2.slot := seen;
        endif;
      else
        engine := COMMIT_PIPE;
      endif;
    endif;
  endif;
  stage2 := next2;

  -- the hold set is taken once the slot is visible, including this cycle's stage 1
  if claimed & DEMOTION_READ_HOLD then
    s := page_slot();
    for o : request_t do
      slots[s].hold[o] := in_flight(o) & requests[o].write;
    endfor;
  endif;

  -- parked requests replay once their target is done, checked every cycle
  for o : request_t do
    if requests[o].state = PARKED then
      if target_done(o) then
        requests[o].state := READY;
        undefine requests[o].parked_on;
      endif;
    endif;
  endfor;
end;

-- policy hints
ruleset k : kind_t do
  rule "policy hint"
    k != FILL & policy_budget > 0 & engine = NO_OPERATION
  ==>
  begin
    policy_budget := policy_budget - 1;
    engine := ADMIT_QUEUED;
    engine_kind := k;
  end;
endruleset;

-- copy phase
ruleset s : slot_t; l : line_t do
  rule "copy read"
    slots[s].state = COPY & slots[s].kind != FILL & slots[s].reads[l] = NOT_SENT
    & !(slots[s].kind = DEMOTION & slots[s].aborted)
    & !(slots[s].kind = DEMOTION
        & exists r : request_t do slots[s].hold[r] & in_flight(r) endexists)
  ==>
  begin
    send(slot_channel(s), l, false, slots[s].old_location, 0);
    slots[s].reads[l] := SENT;
  end;

  rule "copy write"
    slots[s].state = COPY & slots[s].writes[l] = NOT_SENT
    & (slots[s].kind = FILL
       | slots[s].kind = PROMOTION & slots[s].reads[l] = FINISHED
       | slots[s].kind = DEMOTION & !slots[s].aborted
         & forall m : line_t do slots[s].reads[m] = FINISHED endforall
         & exists m : line_t do slots[s].data[m] != 0 endexists)
  ==>
  var v : value_t;
  begin
    if slots[s].kind = FILL then
      v := 0;
    else
      v := slots[s].data[l];
    endif;
    send(slot_channel(s), l, true, slots[s].new_location, v);
    slots[s].writes[l] := SENT;
  end;
endruleset;

ruleset s : slot_t do
  rule "copy end"
    slots[s].state = COPY & !channel_busy(slot_channel(s))
    & (slots[s].kind != DEMOTION & forall l : line_t do slots[s].writes[l] = FINISHED endforall
       | slots[s].kind = DEMOTION & slots[s].aborted
       | slots[s].kind = DEMOTION
         & forall l : line_t do slots[s].reads[l] = FINISHED endforall
         & (forall l : line_t do slots[s].writes[l] = FINISHED endforall
            | forall l : line_t do slots[s].data[l] = 0 endforall))
  ==>
  begin
    if slots[s].kind = DEMOTION & !slots[s].aborted then
      slots[s].all_zero := forall l : line_t do slots[s].data[l] = 0 endforall;
    endif;
    slots[s].state := DRAIN;
    undefine slots[s].reads;
    undefine slots[s].writes;
    undefine slots[s].hold;
  end;

  -- the commit operation enters the pipeline once the drain is complete
  rule "drain complete"
    slots[s].state = DRAIN & engine = NO_OPERATION
    & !(exists r : request_t do in_flight(r) endexists)
  ==>
  begin
    engine := COMMIT_QUEUED;
    engine_slot := s;
  end;
endruleset;

-- memory completes accesses in any order
ruleset c : channel_t; l : line_t do
  rule "memory complete"
    accesses[c][l].busy
  ==>
  var x : location_t;
  var v : value_t;
  var r : request_t;
  var s : slot_t;
  begin
    x := accesses[c][l].location;
    assert owner[x] != FREE_LIST "memory access to a free location";
    if accesses[c][l].write then
      memory[x][l] := accesses[c][l].value;
    else
      v := memory[x][l];
    endif;

    if c <= REQUESTS then
      r := c;
      if requests[r].state != ISSUED then
        error "memory response to a request that is not issued";
      endif;
      if !requests[r].write then
        assert v = requests[r].expected[l] "read did not return the last write accepted before it";
        undefine requests[r].expected[l];
      endif;
      clear_access(c, l);
      if !channel_busy(c) then
        requests[r].state := ACCESS_DONE;
      endif;
    else
      s := c - REQUESTS - 1;
      if slots[s].state != COPY then
        error "memory response to a slot that is not copying";
      endif;
      if accesses[c][l].write then
        slots[s].writes[l] := FINISHED;
      else
        slots[s].reads[l] := FINISHED;
        slots[s].data[l] := v;
      endif;
      clear_access(c, l);
    endif;
    retire(x);
  end;
endruleset;

-- responses in acceptance order per ID and direction
ruleset r : request_t do
  rule "respond"
    requests[r].state = ACCESS_DONE & !older_response_open(r)
  ==>
  begin
    clear_request(r);
  end;
endruleset;

rule "end of sequence"
  accepted = REQUESTS & forall r : request_t do requests[r].state = RETIRED endforall
  & page_slot() = SLOTS & engine = NO_OPERATION & !pipeline_busy()
  & forall x : location_t do owner[x] != RETIRING endforall
==>
begin
  initialise(tier);
end;

-- ownership
invariant "page location owned by the page"
  tier = ZERO | owner[page_location] = PAGE;

invariant "hot page in a frame, cold page in the extent"
  tier = HOT & page_location < EXTENT | tier = COLD & page_location = EXTENT | tier = ZERO;

invariant "one page owner"
  forall x : location_t do owner[x] = PAGE -> tier != ZERO & page_location = x endforall;

invariant "one slot owner"
  forall x : location_t do
    owner[x] = SLOT ->
      exists s : slot_t do slots[s].state != IDLE & slots[s].new_location = x endexists
  endforall
  & forall s : slot_t do
      slots[s].state != IDLE -> owner[slots[s].new_location] = SLOT
    endforall;

invariant "retiring location referenced by nobody"
  forall x : location_t do
    owner[x] = RETIRING ->
      !(tier != ZERO & page_location = x)
      & forall s : slot_t do slots[s].state = IDLE | slots[s].new_location != x endforall
  endforall;

invariant "one migration per page"
  forall s : slot_t do forall t : slot_t do
    s != t & slots[s].state != IDLE -> slots[t].state = IDLE
  endforall endforall;

-- scenarios that must be reached
cover "read parked on an older write"
  exists r : request_t do requests[r].state = PARKED & !requests[r].write
    & requests[r].parked_on <= REQUESTS endexists;

cover "write parked on a migration"
  exists r : request_t do requests[r].state = PARKED & requests[r].write
    & requests[r].parked_on > REQUESTS endexists;

cover "response held behind a parked request of its ID"
  exists r : request_t do exists o : request_t do
    o < r & requests[o].state = PARKED & requests[r].state = ACCESS_DONE
    & requests[o].id = requests[r].id & requests[o].write = requests[r].write
  endexists endexists;

cover "demotion reads held for an earlier write"
  exists s : slot_t do slots[s].state = COPY & slots[s].kind = DEMOTION
    & exists r : request_t do slots[s].hold[r] & in_flight(r) endexists endexists;

cover "aborted demotion draining"
  exists s : slot_t do slots[s].state = DRAIN & slots[s].kind = DEMOTION & slots[s].aborted endexists;

cover "demotion to the extent draining"
  exists s : slot_t do slots[s].state = DRAIN & slots[s].kind = DEMOTION & !slots[s].aborted
    & !slots[s].all_zero endexists;

cover "demotion to a zero page draining"
  exists s : slot_t do slots[s].state = DRAIN & slots[s].kind = DEMOTION & !slots[s].aborted
    & slots[s].all_zero endexists;

cover "promotion draining"
  exists s : slot_t do slots[s].state = DRAIN & slots[s].kind = PROMOTION endexists;

cover "host requests in stages 2 and 3"
  stage2.token != 0 & stage2.token <= REQUESTS & stage3.token != 0 & stage3.token <= REQUESTS;
