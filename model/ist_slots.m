-- VMID slots of the full build among ist_shoot_slots, the core ports, the walker pool
-- and the slices, at the level of messages.

const
  NV    : 3;  -- VMIDs, one page each in every slice
  NS    : 2;  -- slots
  NP    : 2;  -- ports, one miss-queue entry each
  NSL   : 1;  -- slices
  NWAY  : 2;  -- ways of the one slice set
  MAXV  : 1;  -- page versions written by software for each VMID
  FENCE : 1;  -- 0: no fences, so only victims free slots

  -- Design rules, each cleared alone by run.sh to show the fault it prevents
  FIX_FILL_CHECK : 1;  -- a fill is written only while its slot is live
  FIX_FILL_VMID  : 1;  -- and only while that slot still maps the fill's VMID
  FIX_FILL_IDLE  : 1;  -- a fence retires its slot only once no fill waits in a slice
  FIX_NOFILL     : 1;  -- a fence marks the walks of its VMID no-fill
  FIX_SWEEP      : 1;  -- a retired slot is freed only after every slice has swept it
  FIX_SWEEP_MASK : 1;  -- a sweep pass clears only the pending slots it started with
  FIX_HOLD       : 1;  -- a slot carried by an issued probe is not freed
  FIX_PROBE_LIVE : 1;  -- a slice answers a hit only while the probe's slot maps its VMID
  FIX_VICTIM     : 1;  -- with no slot free, a live slot that no port runs is retired

type
  vmid_t  : scalarset(NV);
  slot_t  : scalarset(NS);
  port_t  : scalarset(NP);
  slice_t : scalarset(NSL);
  way_t   : 0..NWAY-1;
  ver_t   : 0..MAXV;

  slot_state_t : enum { S_FREE, S_LIVE, S_RETIRED };
  slot_entry_t : record
    state   : slot_state_t;
    vmid    : vmid_t;
    pending : array [slice_t] of boolean;  -- sweep still owed by each slice
  end;

  -- The word's VMID is the one whose translation it holds. The slice does not compare
  -- it, and the model keeps it to check the answers.
  word_t : record
    valid : boolean;
    slot  : slot_t;
    vmid  : vmid_t;
    ver   : ver_t;
  end;

  sweep_t : record
    busy : boolean;
    mask : array [slot_t] of boolean;
    kill : array [way_t] of boolean;
  end;

  fill_t : record
    valid : boolean;
    bound : boolean;  -- accepted by the slice, which gave it a slot
    vmid  : vmid_t;
    ver   : ver_t;
    slot  : slot_t;
  end;

  -- M_PROBE holds the slot from the issue until the answer is consumed, through M_WALK
  -- and M_ANSWER
  mq_state_t : enum { M_IDLE, M_WAIT, M_PROBE, M_WALK, M_ANSWER };
  mq_t : record
    state  : mq_state_t;
    vmid   : vmid_t;
    slice  : slice_t;
    slot   : slot_t;
    floor  : ver_t;
    nofill : boolean;  -- walk marked by a fence of its VMID
    walked : ver_t;    -- version the walk read
    answer_vmid : vmid_t;
    answer_ver  : ver_t;
  end;

  fphase_t : enum { F_IDLE, F_WALKS };

var
  mem      : array [vmid_t] of ver_t;
  floor    : array [vmid_t] of ver_t;  -- oldest version a new request may see

  table    : array [slot_t] of slot_entry_t;
  running  : array [port_t] of vmid_t;  -- VMID of the core's latest request

  fphase   : fphase_t;
  f_vmid   : vmid_t;
  f_floor  : ver_t;

  mq       : array [port_t] of mq_t;
  words    : array [slice_t] of array [way_t] of word_t;
  fills    : array [slice_t] of fill_t;
  sweeps   : array [slice_t] of sweep_t;

-- Helpers

function live_for(s : slot_t; v : vmid_t) : boolean;
begin
  return table[s].state = S_LIVE & table[s].vmid = v;
end;

function has_live(v : vmid_t) : boolean;
begin
  return exists s : slot_t do live_for(s, v) end;
end;

function holds(p : port_t; s : slot_t) : boolean;
begin
  return (mq[p].state = M_PROBE | mq[p].state = M_WALK | mq[p].state = M_ANSWER) &
         mq[p].slot = s;
end;

function held(s : slot_t) : boolean;
begin
  return exists p : port_t do holds(p, s) end;
end;

function runs(s : slot_t) : boolean;
begin
  return exists p : port_t do
    !isundefined(running[p]) & live_for(s, running[p])
  end;
end;

function asking() : 0..NP;
var n : 0..NP;
begin
  n := 0;
  for p : port_t do
    if mq[p].state = M_WAIT & !has_live(mq[p].vmid) then
      n := n + 1;
    end;
  end;
  return n;
end;

function retired_unheld() : 0..NS;
var n : 0..NS;
begin
  n := 0;
  for s : slot_t do
    if table[s].state = S_RETIRED & !held(s) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A live slot that the table may retire as a victim, preferring slots no port holds
function victim_ok(s : slot_t) : boolean;
begin
  if table[s].state != S_LIVE | runs(s) then
    return false;
  end;
  if held(s) & exists t : slot_t do
       table[t].state = S_LIVE & !runs(t) & !held(t)
     end then
    return false;
  end;
  return true;
end;

function key_match(w : word_t; s : slot_t) : boolean;
begin
  return w.valid & w.slot = s;
end;

procedure retire(s : slot_t);
begin
  table[s].state := S_RETIRED;
  for sl : slice_t do
    table[s].pending[sl] := true;
  end;
end;

procedure clear_fill(sl : slice_t);
begin
  fills[sl].valid := false;
  fills[sl].bound := false;
  undefine fills[sl].vmid;
  undefine fills[sl].ver;
  undefine fills[sl].slot;
end;

procedure clear_sweep(sl : slice_t);
begin
  sweeps[sl].busy := false;
  undefine sweeps[sl].mask;
  undefine sweeps[sl].kill;
end;

procedure clear_mq(p : port_t);
begin
  mq[p].state := M_IDLE;
  undefine mq[p].vmid;
  undefine mq[p].slice;
  undefine mq[p].slot;
  undefine mq[p].floor;
  mq[p].nofill := false;
  undefine mq[p].walked;
  undefine mq[p].answer_vmid;
  undefine mq[p].answer_ver;
end;

procedure answer(p : port_t; v : vmid_t; ver : ver_t);
begin
  mq[p].state := M_ANSWER;
  mq[p].answer_vmid := v;
  mq[p].answer_ver := ver;
  mq[p].nofill := false;
  undefine mq[p].walked;
end;

startstate
begin
  for v : vmid_t do
    mem[v] := 0;
    floor[v] := 0;
  end;
  for s : slot_t do
    table[s].state := S_FREE;
    undefine table[s].vmid;
    for sl : slice_t do
      table[s].pending[sl] := false;
    end;
  end;
  for p : port_t do
    undefine running[p];
    clear_mq(p);
  end;
  fphase := F_IDLE;
  undefine f_vmid;
  undefine f_floor;
  for sl : slice_t do
    for w : way_t do
      words[sl][w].valid := false;
      undefine words[sl][w].slot;
      undefine words[sl][w].vmid;
      undefine words[sl][w].ver;
    end;
    clear_fill(sl);
    clear_sweep(sl);
  end;
end;

-- Software

ruleset v : vmid_t do
  rule "software changes the page of a VMID"
    mem[v] < MAXV
  ==>
  begin
    mem[v] := mem[v] + 1;
  end;
end;

-- Fences

-- A VMID-wide fence marks the walks of its VMID in phase 1, then retires the VMID's
-- slot on the array start pulse and completes without reading the slices.
ruleset v : vmid_t do
  rule "VMID-wide fence starts"
    FENCE = 1 & fphase = F_IDLE
  ==>
  begin
    fphase := F_WALKS;
    f_vmid := v;
    f_floor := mem[v];
    if FIX_NOFILL = 1 then
      for p : port_t do
        if mq[p].state = M_WALK & mq[p].vmid = v then
          mq[p].nofill := true;
        end;
      end;
    end;
  end;
end;

rule "fence retires the slot and completes"
  fphase = F_WALKS &
  (FIX_FILL_IDLE = 0 | forall sl : slice_t do !fills[sl].valid end)
==>
begin
  for s : slot_t do
    if live_for(s, f_vmid) then
      retire(s);
    end;
  end;
  if floor[f_vmid] < f_floor then
    floor[f_vmid] := f_floor;
  end;
  fphase := F_IDLE;
  undefine f_vmid;
  undefine f_floor;
end;

-- Slot table

ruleset p : port_t; s : slot_t do
  rule "table maps a free slot for a port"
    mq[p].state = M_WAIT & !has_live(mq[p].vmid) & table[s].state = S_FREE
  ==>
  begin
    table[s].state := S_LIVE;
    table[s].vmid := mq[p].vmid;
  end;

  rule "table retires a victim for a port"
    FIX_VICTIM = 1 & mq[p].state = M_WAIT & !has_live(mq[p].vmid) &
    !(exists t : slot_t do table[t].state = S_FREE end) &
    retired_unheld() < asking() & victim_ok(s)
  ==>
  begin
    retire(s);
  end;
end;

ruleset s : slot_t do
  rule "retired slot freed"
    table[s].state = S_RETIRED &
    (FIX_SWEEP = 0 | forall sl : slice_t do !table[s].pending[sl] end) &
    (FIX_HOLD = 0 | !held(s))
  ==>
  begin
    table[s].state := S_FREE;
    undefine table[s].vmid;
    for sl : slice_t do
      table[s].pending[sl] := false;
    end;
  end;
end;

-- Ports

ruleset p : port_t; v : vmid_t; sl : slice_t do
  rule "port takes a guest miss"
    mq[p].state = M_IDLE
  ==>
  begin
    mq[p].state := M_WAIT;
    mq[p].vmid := v;
    mq[p].slice := sl;
    mq[p].floor := floor[v];
    running[p] := v;
  end;
end;

-- The port looks the VMID up again in every cycle, so the model merges the lookup
-- with the offer to the router.
ruleset p : port_t; s : slot_t do
  rule "port issues its probe with the live slot"
    mq[p].state = M_WAIT & live_for(s, mq[p].vmid)
  ==>
  begin
    mq[p].state := M_PROBE;
    mq[p].slot := s;
  end;
end;

ruleset p : port_t do
  rule "slice looks up the probe"
    mq[p].state = M_PROBE
  ==>
  var sl : slice_t;
      hit : boolean;
  begin
    sl := mq[p].slice;
    hit := false;
    if FIX_PROBE_LIVE = 0 | live_for(mq[p].slot, mq[p].vmid) then
      for w : way_t do
        if !hit & key_match(words[sl][w], mq[p].slot) then
          hit := true;
          answer(p, words[sl][w].vmid, words[sl][w].ver);
        end;
      end;
    end;
    if !hit then
      mq[p].state := M_WALK;
      mq[p].walked := mem[mq[p].vmid];
    end;
  end;

  -- The pool holds new fills while a fence is in phase 1
  rule "walk answers and fills"
    mq[p].state = M_WALK &
    (mq[p].nofill | (fphase = F_IDLE & !fills[mq[p].slice].valid))
  ==>
  var sl : slice_t;
  begin
    sl := mq[p].slice;
    if !mq[p].nofill then
      fills[sl].valid := true;
      fills[sl].vmid := mq[p].vmid;
      fills[sl].ver := mq[p].walked;
    end;
    answer(p, mq[p].vmid, mq[p].walked);
  end;

  rule "port consumes the answer"
    mq[p].state = M_ANSWER
  ==>
  begin
    if mq[p].answer_vmid != mq[p].vmid then
      error "an answer carries the translation of another VMID";
    end;
    if mq[p].answer_ver < mq[p].floor then
      error "an answer is older than a fence of its VMID completed before the request";
    end;
    clear_mq(p);
  end;
end;

-- Slices

ruleset sl : slice_t do
  rule "slice accepts a fill"
    fills[sl].valid & !fills[sl].bound
  ==>
  begin
    if has_live(fills[sl].vmid) then
      for s : slot_t do
        if live_for(s, fills[sl].vmid) then
          fills[sl].slot := s;
        end;
      end;
      fills[sl].bound := true;
    else
      clear_fill(sl);
    end;
  end;

  rule "slice writes a fill"
    fills[sl].bound
  ==>
  var s : slot_t;
      way : way_t;
      found : boolean;
  begin
    s := fills[sl].slot;
    if FIX_FILL_CHECK = 0 |
       (table[s].state = S_LIVE & (FIX_FILL_VMID = 0 | table[s].vmid = fills[sl].vmid)) then
      found := false;
      for w : way_t do
        if !found & key_match(words[sl][w], s) then
          found := true;
          way := w;
        end;
      end;
      for w : way_t do
        if !found & !words[sl][w].valid then
          found := true;
          way := w;
        end;
      end;
      if !found then
        way := 0;
      end;
      words[sl][way].valid := true;
      words[sl][way].slot := s;
      words[sl][way].vmid := fills[sl].vmid;
      words[sl][way].ver := fills[sl].ver;
      if sweeps[sl].busy then
        sweeps[sl].kill[way] := false;
      end;
    end;
    clear_fill(sl);
  end;

  -- The model has one set, so a pass is its read of that set and its write
  rule "sweep pass starts and reads the set"
    !sweeps[sl].busy & exists s : slot_t do table[s].pending[sl] end
  ==>
  begin
    sweeps[sl].busy := true;
    for s : slot_t do
      sweeps[sl].mask[s] := table[s].pending[sl];
    end;
    for w : way_t do
      sweeps[sl].kill[w] := words[sl][w].valid & sweeps[sl].mask[words[sl][w].slot];
    end;
  end;

  rule "sweep pass writes the set and ends"
    sweeps[sl].busy
  ==>
  begin
    for w : way_t do
      if sweeps[sl].kill[w] then
        words[sl][w].valid := false;
        undefine words[sl][w].slot;
        undefine words[sl][w].vmid;
        undefine words[sl][w].ver;
      end;
    end;
    for s : slot_t do
      if sweeps[sl].mask[s] | FIX_SWEEP_MASK = 0 then
        table[s].pending[sl] := false;
      end;
    end;
    clear_sweep(sl);
  end;
end;

-- Properties

invariant "live VMIDs are unique"
  forall s : slot_t do forall t : slot_t do
    (s != t & table[s].state = S_LIVE & table[t].state = S_LIVE) ->
    table[s].vmid != table[t].vmid
  end end;

invariant "a free slot is in no slice word and owes no sweep"
  forall s : slot_t do
    table[s].state = S_FREE ->
    forall sl : slice_t do
      !table[s].pending[sl] &
      forall w : way_t do !(words[sl][w].valid & words[sl][w].slot = s) end
    end
  end;

invariant "a live slot's words hold its VMID at or above the last fence"
  forall sl : slice_t do forall w : way_t do
    (words[sl][w].valid & table[words[sl][w].slot].state = S_LIVE) ->
    (words[sl][w].vmid = table[words[sl][w].slot].vmid &
     words[sl][w].ver >= floor[words[sl][w].vmid])
  end end;

liveness "every miss can be answered"
  forall p : port_t do mq[p].state = M_IDLE end;
