-- ===========================================================================
-- slot_pipe.m
-- lrb_assemble slot pipeline, cycle by cycle
-- ===========================================================================

const
  SLOTS       : 2;
  LINKS       : 2;
  TOKENS      : 2;
  L1ID_MOD    : 16;
  HALF        : 8;
  LATE_RANGE  : 1;
  AGE_LIMIT   : 3;

  -- design switches, all true in the design
  FORWARD_C   : true;
  FORWARD_W   : true;
  AGEING      : true;

  -- environment
  SKIPS       : true;

type
  slot_t   : 0..SLOTS-1;
  depth_t  : 0..SLOTS;
  link_t   : scalarset(LINKS);
  token_t  : scalarset(TOKENS);
  l1id_t   : 0..L1ID_MOD-1;

  state_t   : enum { FREE, OPEN, QUEUED, RELEASED };
  kind_t    : enum { COMMIT, CLOSE, RELEASE, AGE };
  outcome_t : enum { OPENED, JOINED, COMPLETED, DUPLICATE, LATE, WAIT,
                     TIMED_OUT, IGNORED, FREED, AGED };
  link_st_t : enum { IDLE, REQUEST, IN_PIPE };
  reader_t  : enum { READY, RELEASE_DUE, RELEASE_SENT };
  event_t   : enum { NONE, OPENED_EV, CLOSED_EV, EMITTED_EV };

  -- state and present bits are flops, the tag is RAM
  slot_rec : record
    state     : state_t;
    present   : array [link_t] of boolean;
    timed_out : boolean;
    tag       : l1id_t;
  end;

  op_rec : record
    kind      : kind_t;
    slot      : slot_t;
    link      : link_t;
    l1id      : l1id_t;
    token     : token_t;
    close_tag : l1id_t;
  end;

  -- read to compute
  rc_rec : record
    op   : op_rec;
    snap : slot_rec;
  end;

  -- compute to write
  cw_rec : record
    op      : op_rec;
    outcome : outcome_t;
    next    : slot_rec;
  end;

  link_rec : record
    status : link_st_t;
    l1id   : l1id_t;
    token  : token_t;
  end;

var
  slots      : array [slot_t] of slot_rec;
  desc       : array [slot_t] of array [link_t] of token_t;
  queue      : array [slot_t] of slot_t;
  queued     : depth_t;
  rc         : rc_rec;
  cw         : cw_rec;
  close_req  : op_rec;
  links      : array [link_t] of link_rec;
  free_page  : array [token_t] of boolean;
  reader     : reader_t;
  read_slot  : slot_t;
  events     : array [l1id_t] of event_t;
  offset     : slot_t;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------

function newer(a : l1id_t; b : l1id_t) : boolean;
var d : l1id_t;
begin
  d := (a + L1ID_MOD - b) % L1ID_MOD;
  return d >= 1 & d < HALF;
end;

-- Every L1ID is kept relative to the newest one, which is always 0, so
-- states that differ only by an offset are one state. The compare is
-- still modulo L1ID_MOD and crosses the wrap. The offset keeps the slot
-- of each L1ID.
function behind(a : l1id_t) : l1id_t;
begin
  return (L1ID_MOD - a) % L1ID_MOD;
end;

procedure step(var a : l1id_t);
begin
  if !isundefined(a) then
    a := (a + L1ID_MOD - 1) % L1ID_MOD;
  end;
end;

procedure step_op(var o : op_rec);
begin
  step(o.l1id);
  step(o.close_tag);
end;

procedure step_all();
var old : array [l1id_t] of event_t;
begin
  for s : slot_t do
    step(slots[s].tag);
  end;
  for k : link_t do
    step(links[k].l1id);
  end;
  step_op(rc.op);
  step(rc.snap.tag);
  step_op(cw.op);
  step(cw.next.tag);
  step_op(close_req);
  offset := (offset + 1) % SLOTS;
  old := events;
  for l : l1id_t do
    if l = 0 | behind(l) >= HALF then
      events[l] := NONE;
    else
      events[l] := old[(l + 1) % L1ID_MOD];
    end;
  end;
end;

function slot_of(l : l1id_t) : slot_t;
begin
  return (l + offset) % SLOTS;
end;

function complete(r : slot_rec) : boolean;
begin
  return forall k : link_t do r.present[k] endforall;
end;

function valid_op(o : op_rec) : boolean;
begin
  return !isundefined(o.kind);
end;

-- a wait, a dropped commit and an ignored request leave the slot alone
function writes_slot(c : cw_rec) : boolean;
begin
  return valid_op(c.op)
       & !(c.outcome = WAIT | c.outcome = DUPLICATE
           | c.outcome = LATE | c.outcome = IGNORED);
end;

procedure free_token(t : token_t);
begin
  assert !free_page[t] "page chain freed twice";
  free_page[t] := true;
end;

-- ---------------------------------------------------------------------------
-- Compute stage
-- ---------------------------------------------------------------------------

procedure compute(r : rc_rec; var c : cw_rec);
var s : slot_rec;
    o : op_rec;
begin
  s := r.snap;
  o := r.op;
  c.op := o;
  c.next := s;

  switch o.kind
  case COMMIT:
    if s.state = FREE
       | (s.state = RELEASED & newer(o.l1id, s.tag)) then
      c.outcome := OPENED;
      c.next.state := OPEN;
      for k : link_t do
        c.next.present[k] := (k = o.link);
      end;
      undefine c.next.timed_out;
      c.next.tag := o.l1id;
    elsif s.state = OPEN & s.tag = o.l1id then
      if s.present[o.link] then
        c.outcome := DUPLICATE;
      else
        c.next.present[o.link] := true;
        if complete(c.next) then
          c.outcome := COMPLETED;
          c.next.state := QUEUED;
          c.next.timed_out := false;
        else
          c.outcome := JOINED;
        end;
      end;
    elsif (s.state = OPEN | s.state = QUEUED) & newer(o.l1id, s.tag) then
      c.outcome := WAIT;
    else
      -- closed with this L1ID, or a newer tag
      c.outcome := LATE;
    end;

  case CLOSE:
    if s.state = OPEN then
      assert s.tag = o.close_tag "timeout closes a later occupant of the slot";
      c.outcome := TIMED_OUT;
      c.next.state := QUEUED;
      c.next.timed_out := true;
    else
      c.outcome := IGNORED;
    end;

  case RELEASE:
    assert s.state = QUEUED "release of a slot that is not closed and queued";
    c.outcome := FREED;
    c.next.state := RELEASED;
    for k : link_t do
      c.next.present[k] := false;
    end;
    undefine c.next.timed_out;

  case AGE:
    if s.state = RELEASED & behind(s.tag) >= AGE_LIMIT then
      c.outcome := AGED;
      c.next.state := FREE;
      undefine c.next.tag;
    else
      c.outcome := IGNORED;
    end;
  endswitch;
end;

-- ---------------------------------------------------------------------------
-- Write stage
-- ---------------------------------------------------------------------------

procedure write_back(c : cw_rec);
var o : op_rec;
begin
  o := c.op;

  if writes_slot(c) then
    slots[o.slot] := c.next;
  end;

  switch c.outcome
  case OPENED:
    assert events[o.l1id] = NONE "late or repeated L1ID opens a slot";
    events[o.l1id] := OPENED_EV;
    desc[o.slot][o.link] := o.token;
    undefine links[o.link];
    links[o.link].status := IDLE;
  case JOINED, COMPLETED:
    desc[o.slot][o.link] := o.token;
    undefine links[o.link];
    links[o.link].status := IDLE;
  case DUPLICATE, LATE:
    free_token(o.token);
    undefine links[o.link];
    links[o.link].status := IDLE;
  case WAIT:
    -- back to the head of its link, retried later
    links[o.link].status := REQUEST;
  else
  endswitch;

  if c.outcome = COMPLETED | c.outcome = TIMED_OUT then
    assert events[c.next.tag] = OPENED_EV "slot closed twice for one L1ID";
    events[c.next.tag] := CLOSED_EV;
    queue[queued] := o.slot;
    queued := queued + 1;
  end;

  if c.outcome = FREED then
    for k : link_t do
      undefine desc[o.slot][k];
    end;
    reader := READY;
    undefine read_slot;
  end;
end;

-- ---------------------------------------------------------------------------
-- One clock cycle
-- ---------------------------------------------------------------------------

-- Requests enter in the order sweep request, release, commit. The sweep
-- reads the state flops in this cycle and its request enters next cycle.
procedure cycle(commit : op_rec; sweep : boolean; sweep_kind : kind_t;
                sweep_slot : slot_t);
var entering : op_rec;
    snap     : slot_rec;
    next_cw  : cw_rec;
begin
  undefine entering;
  undefine next_cw;

  if valid_op(close_req) then
    entering := close_req;
  elsif reader = RELEASE_DUE then
    entering.kind := RELEASE;
    entering.slot := read_slot;
    reader := RELEASE_SENT;
  elsif valid_op(commit) then
    entering := commit;
    links[commit.link].status := IN_PIPE;
  end;

  -- compute
  if valid_op(rc.op) then
    compute(rc, next_cw);
  end;

  -- read with forwarding, newest first
  if valid_op(entering) then
    snap := slots[entering.slot];
    if FORWARD_W & writes_slot(cw) then
      if cw.op.slot = entering.slot then
        snap := cw.next;
      end;
    end;
    if FORWARD_C & writes_slot(next_cw) then
      if next_cw.op.slot = entering.slot then
        snap := next_cw.next;
      end;
    end;
  end;

  -- sweep reads the flops before this cycle's write
  undefine close_req;
  if sweep then
    close_req.kind := sweep_kind;
    close_req.slot := sweep_slot;
    if sweep_kind = CLOSE then
      close_req.close_tag := slots[sweep_slot].tag;
    end;
  end;

  -- write
  if valid_op(cw.op) then
    write_back(cw);
  end;

  cw := next_cw;
  undefine rc;
  if valid_op(entering) then
    rc.op := entering;
    rc.snap := snap;
  end;
end;

procedure commit_op(k : link_t; var o : op_rec);
begin
  undefine o;
  o.kind  := COMMIT;
  o.slot  := slot_of(links[k].l1id);
  o.link  := k;
  o.l1id  := links[k].l1id;
  o.token := links[k].token;
end;

function commit_can_enter(k : link_t) : boolean;
begin
  return links[k].status = REQUEST
       & !valid_op(close_req)
       & reader != RELEASE_DUE;
end;

-- ---------------------------------------------------------------------------
-- Clock
-- ---------------------------------------------------------------------------

rule "cycle"
  true
==>
var none : op_rec;
begin
  undefine none;
  cycle(none, false, CLOSE, 0);
end;

-- The sweep flags an open slot as overdue, or an old released slot for
-- ageing. An ageing request that would be ignored is left out, because it
-- acts as an idle cycle.
function sweep_may(kind : kind_t; s : slot_t) : boolean;
begin
  return (kind = CLOSE & slots[s].state = OPEN)
       | (AGEING & kind = AGE & slots[s].state = RELEASED
          & behind(slots[s].tag) >= AGE_LIMIT);
end;

ruleset kind : kind_t; s : slot_t do
  rule "cycle, sweep request"
    sweep_may(kind, s)
  ==>
  var none : op_rec;
  begin
    undefine none;
    cycle(none, true, kind, s);
  end;
endruleset;

ruleset k : link_t do
  rule "cycle, commit enters"
    commit_can_enter(k)
  ==>
  var o : op_rec;
  begin
    commit_op(k, o);
    cycle(o, false, CLOSE, 0);
  end;
endruleset;

ruleset k : link_t; kind : kind_t; s : slot_t do
  rule "cycle, commit enters, sweep request"
    commit_can_enter(k) & sweep_may(kind, s)
  ==>
  var o : op_rec;
  begin
    commit_op(k, o);
    cycle(o, true, kind, s);
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Links
-- ---------------------------------------------------------------------------

-- The newest L1ID steps only when no held L1ID would pass the ageing
-- limit. An open or queued slot is closed and read out, and a waiting
-- fragment placed, long before that many L1IDs go by. A released slot is
-- freed by the ageing pass, which is the case this model checks.
function aged() : boolean;
begin
  return (forall s : slot_t do
            (slots[s].state = OPEN | slots[s].state = QUEUED
             | (AGEING & slots[s].state = RELEASED))
            -> behind(slots[s].tag) < AGE_LIMIT
          endforall)
       & (forall k : link_t do
            links[k].status != IDLE -> behind(links[k].l1id) < AGE_LIMIT - 1
          endforall);
end;

-- A fragment carries an L1ID from LATE_RANGE behind the newest up to one
-- ahead of it, which gives in-sequence, skipped, duplicate and late
-- fragments. Its page chain is one token.
ruleset k : link_t; t : token_t; d : 0..LATE_RANGE+1 do
  rule "link commits fragment"
    links[k].status = IDLE & free_page[t]
    & (d <= LATE_RANGE | aged())
  ==>
  var l : l1id_t;
  begin
    if d = LATE_RANGE + 1 then
      step_all();
      l := 0;
    else
      l := (L1ID_MOD - LATE_RANGE + d) % L1ID_MOD;
    end;
    links[k].status := REQUEST;
    links[k].l1id := l;
    links[k].token := t;
    free_page[t] := false;
  end;
endruleset;

-- No link sends the next L1ID, as after an ECR or a lost trigger. This
-- happens only between fragments to keep the state space small, and a late
-- commit covers most of the rest.
rule "every link skips an L1ID"
  SKIPS & aged() & forall k : link_t do links[k].status = IDLE endforall
==>
begin
  step_all();
end;

-- ---------------------------------------------------------------------------
-- Record reader
-- ---------------------------------------------------------------------------

rule "reader takes closed slot"
  reader = READY & queued > 0
==>
var s : slot_t;
begin
  s := queue[0];
  for i : slot_t do
    if i + 1 < queued then
      queue[i] := queue[i + 1];
    end;
  end;
  queued := queued - 1;
  undefine queue[queued];

  assert slots[s].state = QUEUED "record of a slot that is not closed";
  assert events[slots[s].tag] = CLOSED_EV "second record for one L1ID";
  assert slots[s].timed_out = !complete(slots[s]) "TOUT does not match the missing links";
  events[slots[s].tag] := EMITTED_EV;
  -- pages are freed as they are read, all at once here
  for k : link_t do
    if slots[s].present[k] then
      free_token(desc[s][k]);
    end;
  end;
  read_slot := s;
  reader := RELEASE_DUE;
end;

-- ---------------------------------------------------------------------------
-- Start
-- ---------------------------------------------------------------------------

startstate "reset"
begin
  for s : slot_t do
    slots[s].state := FREE;
    for k : link_t do
      slots[s].present[k] := false;
    end;
    undefine slots[s].timed_out;
    undefine slots[s].tag;
  end;
  undefine desc;
  undefine queue;
  queued := 0;
  undefine rc;
  undefine cw;
  undefine close_req;
  for k : link_t do
    undefine links[k];
    links[k].status := IDLE;
  end;
  for t : token_t do
    free_page[t] := true;
  end;
  reader := READY;
  undefine read_slot;
  for l : l1id_t do
    events[l] := NONE;
  end;
  offset := 0;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

function references(t : token_t) : 0..8;
var n : 0..8;
begin
  n := 0;
  for k : link_t do
    if links[k].status = REQUEST then
      if links[k].token = t then
        n := n + 1;
      end;
    end;
  end;
  if valid_op(rc.op) then
    if rc.op.kind = COMMIT then
      if rc.op.token = t then
        n := n + 1;
      end;
    end;
  end;
  if valid_op(cw.op) then
    if cw.op.kind = COMMIT then
      if cw.op.token = t then
        n := n + 1;
      end;
    end;
  end;
  -- a slot being read out has freed its chains
  for s : slot_t do
    for k : link_t do
      if slots[s].present[k] & (reader = READY | read_slot != s) then
        if desc[s][k] = t then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

invariant "every page chain is free or owned exactly once"
  forall t : token_t do
    references(t) = (free_page[t] ? 0 : 1)
  endforall;

invariant "every L1ID in play lies inside the compare window"
  (forall s : slot_t do
     slots[s].state != FREE -> behind(slots[s].tag) < HALF
   endforall)
  & (forall k : link_t do
       links[k].status != IDLE -> behind(links[k].l1id) < HALF
     endforall);

invariant "slot state matches the events it holds"
  forall s : slot_t do
    (slots[s].state = OPEN -> events[slots[s].tag] = OPENED_EV)
    & (slots[s].state = QUEUED
       -> (events[slots[s].tag] = CLOSED_EV
           | events[slots[s].tag] = EMITTED_EV))
    & (slots[s].state = RELEASED
       -> (events[slots[s].tag] = EMITTED_EV | events[slots[s].tag] = NONE))
  endforall;

liveness "every opened slot is closed and read out"
  forall s : slot_t do
    slots[s].state = FREE | slots[s].state = RELEASED
  endforall
  & queued = 0 & reader = READY;
