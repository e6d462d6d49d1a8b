-- ===========================================================================
-- decision.m
-- lrb_decide decision exchange, message level
-- ===========================================================================

const
  NODES         : 2;
  HANDLES       : 3;
  CREDIT_LIMIT  : 2;
  MAX_REASSIGN  : 1;
  GENERATIONS   : 4;
  EPOCHS        : 4;
  CHANNEL_SLOTS : 3;
  L1ID_VALUES   : 4;

  -- design switches, all true in the design
  CHECK_EPOCH   : true;
  CHECK_L1ID    : true;
  CHECK_GEN     : true;
  FORCE_IF_NONE : true;
  SWEEP_FRESH   : true;

type
  node_t     : scalarset(NODES);
  l1id_t     : scalarset(L1ID_VALUES);
  slot_t     : scalarset(CHANNEL_SLOTS);
  handle_t   : 0..HANDLES-1;
  fresh_t    : 0..HANDLES;
  gen_t      : 0..GENERATIONS-1;
  epoch_t    : 0..EPOCHS-1;
  reassign_t : 0..MAX_REASSIGN;
  credit_t   : 0..CREDIT_LIMIT;
  copies_t   : 0..2;

  entry_t : record
    valid      : boolean;
    l1id       : l1id_t;
    node       : node_t;
    gen        : gen_t;
    reassigned : reassign_t;
  end;

  -- live is a model-only flag: the message belongs to the current
  -- dispatch of its handle
  decision_t : record
    handle : handle_t;
    l1id   : l1id_t;
    node   : node_t;
    gen    : gen_t;
    epoch  : epoch_t;
    copies : copies_t;
    live   : boolean;
  end;

var
  table       : array [handle_t] of entry_t;
  on_free     : array [handle_t] of boolean;
  fresh       : fresh_t;
  epoch       : epoch_t;
  reassign    : boolean;
  outstanding : array [node_t] of credit_t;
  alive       : array [node_t] of boolean;
  channel     : array [slot_t] of decision_t;
  quiet       : boolean;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------

function slot_used(s : slot_t) : boolean;
begin
  return !isundefined(channel[s].epoch);
end;

-- A message reduced to its epoch, or to its epoch and L1ID, is one that
-- the epoch or L1ID check is certain to discard (see retire_event)
function reduced(s : slot_t) : boolean;
begin
  return isundefined(channel[s].handle);
end;

function channel_has_room() : boolean;
begin
  return exists s : slot_t do !slot_used(s) endexists;
end;

function channel_empty() : boolean;
begin
  return forall s : slot_t do !slot_used(s) endforall;
end;

-- L1IDs are unique within a run, so a new event never reuses one that a
-- live entry or a decision of this epoch still carries
function l1id_in_use(l : l1id_t) : boolean;
begin
  return (exists h : handle_t do
            h < fresh & table[h].valid & table[h].l1id = l
          endexists)
       | (exists s : slot_t do
            slot_used(s) & channel[s].epoch = epoch & channel[s].l1id = l
          endexists);
end;

function eligible(n : node_t) : boolean;
begin
  return alive[n] & outstanding[n] < CREDIT_LIMIT;
end;

function assigned(n : node_t) : 0..HANDLES;
var count : 0..HANDLES;
begin
  count := 0;
  for h : handle_t do
    if h < fresh then
      if table[h].valid & table[h].node = n then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- A node answers a record or a notice with no decision (lost or dead),
-- one decision, or the same decision twice
procedure send_decision(h : handle_t; c : copies_t);
var placed : boolean;
begin
  if c > 0 then
    placed := false;
    for s : slot_t do
      if !placed & !slot_used(s) then
        channel[s].handle := h;
        channel[s].l1id   := table[h].l1id;
        channel[s].node   := table[h].node;
        channel[s].gen    := table[h].gen;
        channel[s].epoch  := epoch;
        channel[s].copies := c;
        channel[s].live   := true;
        placed := true;
      end;
    end;
    assert placed "decision channel overflow";
  end;
end;

procedure end_dispatch(h : handle_t);
begin
  for s : slot_t do
    if slot_used(s) then
      if channel[s].live then
        if channel[s].handle = h then
          channel[s].live := false;
        end;
      end;
    end;
  end;
end;

-- Once an event leaves the table, no later event of this epoch takes its
-- L1ID while a decision for it is in flight, so with the L1ID check those
-- decisions are certain to be discarded. They keep only epoch and L1ID,
-- which is exact and keeps the state space small.
procedure retire_event(h : handle_t);
begin
  for s : slot_t do
    if slot_used(s) then
      if !reduced(s) then
        if CHECK_L1ID & channel[s].epoch = epoch
           & channel[s].l1id = table[h].l1id then
          undefine channel[s].handle;
          undefine channel[s].node;
          undefine channel[s].gen;
          channel[s].copies := 1;
        end;
      end;
    end;
  end;
end;

procedure release_entry(h : handle_t);
begin
  outstanding[table[h].node] := outstanding[table[h].node] - 1;
  end_dispatch(h);
  retire_event(h);
  table[h].valid := false;
  undefine table[h].l1id;
  undefine table[h].node;
  undefine table[h].gen;
  undefine table[h].reassigned;
  on_free[h] := true;
end;

function reduced_copy(d : decision_t) : boolean;
begin
  return isundefined(d.handle);
end;

procedure take_copy(s : slot_t);
begin
  if channel[s].copies = 2 then
    channel[s].copies := 1;
  else
    undefine channel[s];
  end;
end;

-- ---------------------------------------------------------------------------
-- Start
-- ---------------------------------------------------------------------------

startstate "reset"
begin
  undefine table;
  for h : handle_t do
    on_free[h] := false;
  end;
  fresh := 0;
  epoch := 0;
  reassign := true;
  for n : node_t do
    outstanding[n] := 0;
    alive[n] := true;
  end;
  undefine channel;
  quiet := false;
end;

-- ---------------------------------------------------------------------------
-- Dispatch
-- ---------------------------------------------------------------------------

-- Never-used handles are handed out before recycled ones
ruleset h : handle_t; n : node_t; l : l1id_t; c : copies_t do
  rule "dispatch record"
    !quiet
    & ((fresh < HANDLES & h = fresh) | (fresh = HANDLES & on_free[h]))
    & eligible(n)
    & (c = 0 | channel_has_room())
    & !l1id_in_use(l)
  ==>
  begin
    if h = fresh then
      fresh := fresh + 1;
    end;
    on_free[h] := false;
    table[h].valid      := true;
    table[h].l1id       := l;
    table[h].node       := n;
    table[h].gen        := 0;
    table[h].reassigned := 0;
    outstanding[n] := outstanding[n] + 1;
    send_decision(h, c);
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Decision input
-- ---------------------------------------------------------------------------

ruleset s : slot_t do
  rule "decision arrives"
    slot_used(s)
  ==>
  var d : decision_t;
      h : handle_t;
  begin
    d := channel[s];
    take_copy(s);
    if !reduced_copy(d) then
      h := d.handle;
    end;

    if reduced_copy(d) then
      -- discarded by the epoch or L1ID check whatever else it held
      assert !d.live "live decision reduced";
      if d.epoch = epoch then
        assert !exists g : handle_t do
                  g < fresh & table[g].valid & table[g].l1id = d.l1id
                endexists "reduced decision matches a live event";
      end;
    elsif CHECK_EPOCH & d.epoch != epoch then
      assert !d.live "live decision rejected as stale epoch";
    elsif h >= fresh then
      -- unknown handle, rejected without a read
      assert d.epoch != epoch "handle above the fresh counter in the current epoch";
      assert !d.live "live decision rejected as unknown handle";
    elsif !table[h].valid then
      assert !d.live "live decision rejected as duplicate";
    elsif CHECK_L1ID & table[h].l1id != d.l1id then
      assert !d.live "live decision rejected on L1ID";
    elsif CHECK_GEN & table[h].gen != d.gen then
      assert !d.live "live decision rejected as stale generation";
    elsif table[h].node != d.node then
      assert !d.live "live decision rejected as wrong node";
    else
      -- forwarded
      assert d.live "decision forwarded for a dispatch it was not made for";
      release_entry(h);
    end;
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Sweep
-- ---------------------------------------------------------------------------

-- The old node reaches its miss limit (one in this model) and is declared
-- dead, then the entry moves to an eligible node with a new generation
ruleset h : handle_t; n : node_t; c : copies_t do
  rule "sweep reassigns overdue entry"
    (h < fresh | !SWEEP_FRESH)
    & table[h].valid
    & reassign
    & table[h].reassigned < MAX_REASSIGN
    & table[h].node != n
    & eligible(n)
    & (c = 0 | channel_has_room())
  ==>
  begin
    alive[table[h].node] := false;
    outstanding[table[h].node] := outstanding[table[h].node] - 1;
    end_dispatch(h);
    table[h].node := n;
    table[h].gen := (table[h].gen + 1) % GENERATIONS;
    table[h].reassigned := table[h].reassigned + 1;
    outstanding[n] := outstanding[n] + 1;
    send_decision(h, c);
  end;
endruleset;

ruleset h : handle_t do
  rule "sweep force-accepts overdue entry"
    (h < fresh | !SWEEP_FRESH)
    & table[h].valid
    & (!reassign
       | table[h].reassigned = MAX_REASSIGN
       | (FORCE_IF_NONE
          & !exists n : node_t do
               n != table[h].node & eligible(n)
             endexists))
  ==>
  begin
    alive[table[h].node] := false;
    release_entry(h);
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Software
-- ---------------------------------------------------------------------------

ruleset n : node_t do
  rule "software revives node"
    !quiet & !alive[n]
  ==>
  begin
    alive[n] := true;
  end;
endruleset;

rule "software changes overdue mode"
  !quiet
==>
begin
  reassign := !reassign;
end;

-- Every entry is dropped without an outcome, the epoch steps and the
-- decisions of older epochs stay in flight. A decision must not outlive
-- three flushes, or the 2-bit epoch would match again.
rule "software flushes the datapath"
  !quiet
  & !exists s : slot_t do
       slot_used(s) & channel[s].epoch = (epoch + 1) % EPOCHS
     endexists
==>
begin
  for s : slot_t do
    if slot_used(s) then
      channel[s].live := false;
      if CHECK_EPOCH then
        undefine channel[s].handle;
        undefine channel[s].l1id;
        undefine channel[s].node;
        undefine channel[s].gen;
        channel[s].copies := 1;
      end;
    end;
  end;
  undefine table;
  for h : handle_t do
    on_free[h] := false;
  end;
  fresh := 0;
  for n : node_t do
    outstanding[n] := 0;
    alive[n] := true;
  end;
  epoch := (epoch + 1) % EPOCHS;
end;

-- Quiet stops new work and software so that only the block and the nodes
-- act, and the deadlock and liveness checks then see the block alone
rule "traffic stops"
  !quiet
==>
begin
  quiet := true;
end;

rule "traffic resumes"
  quiet
  & channel_empty()
  & !exists h : handle_t do h < fresh & table[h].valid endexists
==>
begin
  quiet := false;
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------

invariant "credits match the entries of each node"
  forall n : node_t do
    outstanding[n] = assigned(n) & outstanding[n] <= CREDIT_LIMIT
  endforall;

invariant "every issued handle is either in use or on the free list"
  forall h : handle_t do
    h < fresh -> (table[h].valid != on_free[h])
  endforall;

invariant "handles above the fresh counter are neither used nor free"
  forall h : handle_t do
    h >= fresh -> (!on_free[h] & isundefined(table[h].valid))
  endforall;

invariant "at most one live decision per handle"
  forall s1 : slot_t do forall s2 : slot_t do
    (s1 != s2 & slot_used(s1) & slot_used(s2)
     & channel[s1].live & channel[s2].live)
    -> channel[s1].handle != channel[s2].handle
  endforall endforall;

invariant "a live decision matches its entry"
  forall s : slot_t do
    (slot_used(s) & channel[s].live)
    -> (channel[s].handle < fresh
        & channel[s].epoch = epoch
        & table[channel[s].handle].valid
        & table[channel[s].handle].l1id = channel[s].l1id
        & table[channel[s].handle].node = channel[s].node
        & table[channel[s].handle].gen = channel[s].gen)
  endforall;

liveness "every outstanding entry is resolved once traffic stops"
  !quiet | !exists h : handle_t do h < fresh & table[h].valid endexists;
