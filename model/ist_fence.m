-- Fence, walk fill and ECC drop among ist_shoot, ist_walker, ist_walk_cache,
-- ist_router, ist_slice and the core ports, at the level of messages.

const
  NP      : 2;  -- ports, one miss-queue entry each
  NWAY    : 2;  -- ways of the one slice set
  MAXV    : 2;  -- page-table versions written by software
  MAXERR  : 1;  -- injected errors per run
  GIANT   : 0;  -- 1: the page is a 1 GiB leaf held in the giant array
  QUEUE   : 0;  -- 1: local fences queue while the sequencer runs, and join at the start
  BCAST   : 1;  -- 0: no broadcasts
  BOUND   : 0;  -- 1: check each request's walks against the broadcasts during it
  OTHER   : 0;  -- 1: broadcasts of another page, which cover nothing in the model
  NOLEAF  : 0;  -- 1: the page has no valid leaf, so a walk answers a fault and fills nothing
  CREDIT  : 2;  -- most walks a request may have in hand (BOUND only)
  IOMMU   : 0;  -- places in the IOMMU command queue, 0: no IOMMU commands

  -- Design rules, each cleared alone by run.sh to show the fault it prevents
  FIX_MARK_RESTART : 1;  -- a broadcast-marked walk neither fills nor answers, and restarts
  FIX_MARK_NOWC    : 1;  -- a marked walk does not fill the walk cache
  FIX_LOCAL_NOFILL : 1;  -- a walk marked by a local fence fills nothing
  FIX_NOFILL_MERGE : 1;  -- a walk marked by a local fence takes no new merges
  FIX_FILL_IDLE    : 1;  -- the pool's done waits until every earlier fill is written
  FIX_ERR_FENCE    : 1;  -- a fence also drops flop-array entries with check-bit errors
  FIX_SCRUB_CANCEL : 1;  -- the slice sweep's write cancels a queued scrub or drop of its way
  FIX_PORT_MARK    : 1;  -- a broadcast marks covered miss-queue entries to drop and reissue
  FIX_PORT_NOL1    : 1;  -- a local fence marks covered miss-queue entries not to fill the L1
  FIX_REMARK       : 1;  -- every covering broadcast marks again (0: wait for the answer)
  FIX_LOCAL_GENTLE : 1;  -- a local fence never restarts a walk or reissues a probe
  FIX_JOIN_START   : 1;  -- a local fence joins a merged fence only at its start
  FIX_MERGE_PORTS  : 1;  -- phase 3 of a merged fence covers the port of every member
  FIX_SWEEP_SPARE  : 1;  -- a fill written between the sweep's read and write is not erased
  FIX_ANSWER_COUNT : 1;  -- a broadcast mark drops only a result read before that broadcast
  FIX_COUNT_AGE    : 1;  -- the count compare holds however many broadcasts a result outlives
  FIX_FRESH_COUNT  : 1;  -- a walk that a broadcast does not cover takes the new count
  FIX_IOMMU_PHASES : 1;  -- an IOMMU command completes only after its phase 3
  FIX_IOMMU_COUNT  : 1;  -- an IOMMU command is counted as a broadcast
  FIX_IOMMU_REDO   : 1;  -- an IOMMU command restarts walks and reissues probes
  FIX_TURNS        : 1;  -- local, APB and IOMMU work take turns (0: in that priority)

type
  port_t : scalarset(NP);
  ver_t  : 0..MAXV;
  way_t  : 0..NWAY-1;
  nerr_t : 0..MAXERR;
  credit_t : 0..CREDIT;

  -- A broadcast count, held as its age: the number of broadcasts started since. A walk
  -- that outlives two broadcasts without a restart answers TOO_OLD, which is older than
  -- any mark. With FIX_COUNT_AGE = 0 it is instead a bare two-bit count that wraps,
  -- compared as a signed difference.
  count_t : 0..4;

  kind_t : enum { K_LOCAL, K_APB, K_IOMMU };
  iommu_t : 0..IOMMU;

  -- E_HIDE is a corrected error that hides a flop-array entry from stored-bit
  -- compares. In a slice word it is a correctable error that a probe scrubs.
  ecc_t : enum { E_OK, E_HIDE, E_UE };

  word_t : record
    valid : boolean;
    ver   : ver_t;
    ecc   : ecc_t;
  end;

  wc_t : record
    valid : boolean;
    tbl   : ver_t;
    ecc   : ecc_t;
  end;

  fphase_t : enum { F_IDLE, F_P1, F_P2, F_P3 };

  mq_state_t : enum { M_IDLE, M_WAIT, M_ISSUED };
  mq_t : record
    st     : mq_state_t;
    marked : boolean;  -- drop a result read before the mark, and reissue
    nol1   : boolean;  -- answer the core without filling the L1
    local  : boolean;  -- the drop mark came from a local fence (FIX_LOCAL_GENTLE = 0 only)
    mark   : count_t;  -- count of the newest broadcast that set the drop mark
    floor  : ver_t;
    credit : credit_t; -- walks still allowed, one plus the covering broadcasts less the walks
  end;

  l1_t : record
    valid : boolean;
    ver   : ver_t;
  end;

  res_kind_t : enum { R_ENTRY, R_RETRY };
  res_t : record
    valid : boolean;
    kind  : res_kind_t;
    ver   : ver_t;
    count : count_t;  -- count of the state the result was read from
  end;

  rq_t : enum { Q_NONE, Q_WAIT, Q_MERGED, Q_PARKED };

  walk_state_t : enum { W_IDLE, W_NL, W_LF, W_FILL, W_ANS };
  walk_t : record
    st        : walk_state_t;
    rd_out    : boolean;  -- memory read outstanding
    rd_val    : ver_t;    -- value the read sampled
    tbl       : ver_t;    -- leaf table from the non-leaf PTE
    ver       : ver_t;    -- leaf version
    marked    : boolean;  -- restart once the outstanding read returns
    nofill    : boolean;  -- answer the held requesters, fill nothing
    local     : boolean;  -- a local fence set the mark (FIX_LOCAL_GENTLE = 0 only)
    restarted : boolean;  -- restarted by a fence (FIX_REMARK = 0 only)
    awaited   : boolean;  -- the running fence waits for its answer (FIX_REMARK = 0 only)
    count     : count_t;  -- pool's count at the walk's start or latest restart
  end;

  fill_t : record
    valid : boolean;
    ver   : ver_t;
  end;

  sfp_t : record  -- fill between its read and its write in the slice pipeline
    valid : boolean;
    ver   : ver_t;
    way   : way_t;
  end;

  scrub_kind_t : enum { SC_SCRUB, SC_DROP };
  scrub_t : record
    valid : boolean;
    kind  : scrub_kind_t;
    way   : way_t;
    ver   : ver_t;
  end;

var
  f_other : boolean;  -- the running broadcast is for another page
  f_iommu : boolean;  -- the running broadcast is an IOMMU command

  -- IOMMU queue and the sequencer's turns (IOMMU > 0 only)
  iommu_held : iommu_t;  -- accepted and not yet completed, the head may be running
  last_kind  : kind_t;
  passed     : array [kind_t] of boolean;  -- kinds that started while the IOMMU head waited

  -- Memory: the non-leaf PTE points at a leaf table, and each table holds a leaf
  mem_nl   : ver_t;
  mem_leaf : array [ver_t] of ver_t;
  mem_cur  : ver_t;  -- newest translation written

  -- Shoot engine
  fphase      : fphase_t;
  f_bcast     : boolean;
  f_core      : port_t;  -- core whose fence was chosen
  f_cores     : array [port_t] of boolean;  -- cores whose fences run in this one
  f_floor     : ver_t;   -- memory version when the fence started
  queued      : array [port_t] of boolean;  -- local fence waiting in its core's queue
  f_walk_pend : boolean;
  f_arr_pend  : boolean; -- slice or giant array
  f_port_pend : array [port_t] of boolean;
  core_floor  : array [port_t] of ver_t;  -- oldest version a new request may see
  glob_floor  : ver_t;   -- oldest version a shared structure may hold
  core_block  : array [port_t] of boolean;

  -- Ports
  mq  : array [port_t] of mq_t;
  l1  : array [port_t] of l1_t;
  res : array [port_t] of res_t;  -- result travelling toward the port

  -- Walker pool and walk cache
  rq       : array [port_t] of rq_t;
  wk       : walk_t;
  hold     : boolean;
  fill_out : fill_t;  -- fill presented to the router, must stay until taken
  wc       : wc_t;

  -- Router and slice
  rfq   : fill_t;  -- router and slice fill queues
  giant : word_t;
  sfp   : sfp_t;
  words : array [way_t] of word_t;
  scq   : scrub_t;
  s_fence_wait : boolean;  -- slice fence started, waiting for fills to drain
  s_read   : boolean;                 -- the sweep has read the set and not yet written it
  s_mask   : array [way_t] of boolean;  -- ways the sweep will write invalid
  s_filled : array [way_t] of boolean;  -- ways a fill wrote since the sweep's read

  nerr : nerr_t;

  count_wrap : count_t;  -- broadcast count modulo 4 (FIX_COUNT_AGE = 0 only)

-- Helpers

procedure clear_word(var w : word_t);
begin
  w.valid := false;
  undefine w.ver;
  undefine w.ecc;
end;

procedure clear_fill(var f : fill_t);
begin
  f.valid := false;
  undefine f.ver;
end;

procedure clear_scrub();
begin
  scq.valid := false;
  undefine scq.kind;
  undefine scq.way;
  undefine scq.ver;
end;

procedure clear_sfp();
begin
  sfp.valid := false;
  undefine sfp.ver;
  undefine sfp.way;
end;

procedure clear_res(p : port_t);
begin
  res[p].valid := false;
  undefine res[p].kind;
  undefine res[p].ver;
  undefine res[p].count;
end;

procedure clear_mq(p : port_t);
begin
  mq[p].st := M_IDLE;
  mq[p].marked := false;
  mq[p].nol1 := false;
  mq[p].local := false;
  undefine mq[p].mark;
  undefine mq[p].floor;
  undefine mq[p].credit;
end;

-- Broadcast counts

-- The running broadcast moves the counts
function counted() : boolean;
begin
  return f_bcast & !(f_iommu & FIX_IOMMU_COUNT = 0);
end;

-- The pool counts a broadcast at its start, the slice and the giant array once their
-- phase 2 is done, and a port at its phase 3.
function count_now() : count_t;
begin
  if FIX_COUNT_AGE = 1 then
    return 0;
  end;
  return count_wrap;
end;

function array_count() : count_t;
begin
  if fphase = F_IDLE | !counted() | fphase = F_P3 | (fphase = F_P2 & !f_arr_pend) then
    return count_now();
  end;
  if FIX_COUNT_AGE = 1 then
    return 1;
  end;
  return (count_wrap + 3) % 4;
end;

const
  TOO_OLD : 4;

function older(c : count_t; than : count_t) : boolean;
begin
  if FIX_COUNT_AGE = 1 then
    return c = TOO_OLD | c > than;
  end;
  return (c + 4 - than) % 4 >= 2;
end;

-- A walk count is exact for two broadcasts and then too old, which stands for the
-- RTL's SEEN_WALK_LIMIT
procedure age_walk(var c : count_t);
begin
  if c = 2 then
    c := TOO_OLD;
  elsif c < 2 then
    c := c + 1;
  end;
end;

-- A mark and the result on its way to the same entry age together, and only their
-- order matters, so both step back once they pass 2. A lone mark is compared with
-- results of age 2 at most, so ages of two and more compare alike. A result without
-- a mark only needs to know whether it is older than the newest broadcast.
procedure age_entry(p : port_t);
var marked : boolean;
var live : boolean;
begin
  marked := mq[p].marked & !mq[p].local;
  live := res[p].valid & res[p].count != TOO_OLD;
  if marked then
    mq[p].mark := mq[p].mark + 1;
  end;
  if live then
    res[p].count := res[p].count + 1;
  end;
  if marked & live then
    if res[p].count > 2 | mq[p].mark > 2 then
      if res[p].count >= 2 & mq[p].mark >= 2 then
        res[p].count := res[p].count - 1;
        mq[p].mark := mq[p].mark - 1;
      elsif res[p].count > 2 then
        res[p].count := 2;
      else
        mq[p].mark := 2;
      end;
    end;
  elsif marked then
    if mq[p].mark > 2 then
      mq[p].mark := 2;
    end;
  elsif live then
    if res[p].count > 1 then
      res[p].count := 1;
    end;
  end;
end;

procedure count_broadcast();
begin
  if FIX_COUNT_AGE = 0 then
    count_wrap := (count_wrap + 1) % 4;
  else
    if wk.st != W_IDLE & !isundefined(wk.count) then
      age_walk(wk.count);
    end;
    for p : port_t do
      age_entry(p);
    end;
  end;
end;

-- Walk and broadcast accounting of the answer bound

procedure count_walk(p : port_t);
begin
  if BOUND = 1 then
    if mq[p].credit = 0 then
      error "a request walks more than once for each covering broadcast";
    end;
    mq[p].credit := mq[p].credit - 1;
  end;
end;

procedure count_covering(p : port_t);
begin
  if BOUND = 1 & mq[p].credit < CREDIT then
    mq[p].credit := mq[p].credit + 1;
  end;
end;

procedure send_res(p : port_t; k : res_kind_t; v : ver_t; c : count_t);
begin
  if res[p].valid then
    error "second result for one miss-queue entry";
  end;
  if mq[p].st != M_ISSUED then
    error "result for a miss-queue entry that has no probe out";
  end;
  res[p].valid := true;
  res[p].kind := k;
  res[p].count := c;
  if k = R_ENTRY then
    res[p].ver := v;
  else
    undefine res[p].ver;
  end;
end;

procedure walk_clear();
begin
  wk.st := W_IDLE;
  wk.rd_out := false;
  undefine wk.rd_val;
  undefine wk.tbl;
  undefine wk.ver;
  wk.marked := false;
  wk.nofill := false;
  wk.local := false;
  wk.restarted := false;
  wk.awaited := false;
  undefine wk.count;
end;

-- Every read after the restart samples memory written before the fences that
-- marked the walk, so the restart also clears a local fence's no-fill mark.
procedure walk_restart();
begin
  if wk.local then
    error "a local fence restarts a walk";
  end;
  wk.st := W_NL;
  wk.rd_out := false;
  undefine wk.rd_val;
  undefine wk.tbl;
  undefine wk.ver;
  wk.marked := false;
  wk.nofill := false;
  wk.local := false;
  wk.count := count_now();
  if FIX_REMARK = 0 then
    wk.restarted := true;
  end;
  for p : port_t do
    if rq[p] = Q_MERGED then
      count_walk(p);
    end;
  end;
end;

function fill_idle() : boolean;
begin
  return !rfq.valid & !sfp.valid;
end;

function core_covered(p : port_t) : boolean;
begin
  if f_other then
    return false;
  end;
  if f_bcast then
    return true;
  end;
  if FIX_MERGE_PORTS = 0 then
    return p = f_core;
  end;
  return f_cores[p];
end;

-- The fence restarts walks and reissues probes like a broadcast
function fence_redoes() : boolean;
begin
  return (f_bcast & !(f_iommu & FIX_IOMMU_REDO = 0)) | FIX_LOCAL_GENTLE = 0;
end;

-- A marked walk that must restart instead of filling or answering
function walk_stopped() : boolean;
begin
  return wk.marked & FIX_MARK_RESTART = 1;
end;

function walk_may_fill() : boolean;
begin
  return !wk.marked & !(wk.nofill & FIX_LOCAL_NOFILL = 1);
end;

-- A slice word or giant entry that a lookup can use
function usable(w : word_t) : boolean;
begin
  return w.valid & w.ecc != E_UE;
end;

-- Miss from the slice into the requester table
procedure to_walker(p : port_t);
begin
  if rq[p] != Q_NONE then
    error "requester slot already in use";
  end;
  if wk.st = W_IDLE | (wk.nofill & FIX_NOFILL_MERGE = 1) then
    rq[p] := Q_WAIT;
  elsif wk.st = W_NL | wk.st = W_LF then
    rq[p] := Q_MERGED;
    -- a merge into a marked walk pays with the restart
    if !wk.marked then
      count_walk(p);
    end;
  else
    rq[p] := Q_PARKED;
  end;
end;

startstate
begin
  mem_nl := 0;
  for t : ver_t do
    undefine mem_leaf[t];
  end;
  mem_leaf[0] := 0;
  mem_cur := 0;

  fphase := F_IDLE;
  f_other := false;
  f_iommu := false;
  for k : kind_t do
    passed[k] := false;
  end;
  iommu_held := 0;
  last_kind := K_LOCAL;
  undefine f_bcast;
  undefine f_core;
  undefine f_floor;
  f_walk_pend := false;
  f_arr_pend := false;
  glob_floor := 0;
  for p : port_t do
    f_port_pend[p] := false;
    f_cores[p] := false;
    queued[p] := false;
    core_floor[p] := 0;
    core_block[p] := false;
    clear_mq(p);
    l1[p].valid := false;
    undefine l1[p].ver;
    clear_res(p);
    rq[p] := Q_NONE;
  end;

  walk_clear();
  hold := false;
  clear_fill(fill_out);
  wc.valid := false;
  undefine wc.tbl;
  undefine wc.ecc;

  clear_fill(rfq);
  clear_word(giant);
  clear_sfp();
  for w : way_t do
    clear_word(words[w]);
  end;
  clear_scrub();
  s_fence_wait := false;
  s_read := false;
  for w : way_t do
    s_mask[w] := false;
    s_filled[w] := false;
  end;
  nerr := 0;
  count_wrap := 0;
end;

-- Software

rule "software moves the non-leaf PTE to a new leaf table"
  mem_cur < MAXV & fphase = F_IDLE
==>
begin
  mem_cur := mem_cur + 1;
  mem_leaf[mem_cur] := mem_cur;
  mem_nl := mem_cur;
end;

rule "software rewrites the leaf PTE in place"
  mem_cur < MAXV & fphase = F_IDLE
==>
begin
  mem_cur := mem_cur + 1;
  mem_leaf[mem_nl] := mem_cur;
end;

-- A blocking fence that arrives while the sequencer runs closes its core's request
-- channel and waits in the queue
ruleset c : port_t do
  rule "local fence queued"
    QUEUE = 1 & fphase != F_IDLE & !core_block[c]
  ==>
  begin
    queued[c] := true;
    core_block[c] := true;
  end;
end;

-- Turns among the three kinds of work. A queued local fence and a held IOMMU command
-- wait for certain. An APB command may always be taken as not yet written, because
-- the model issues one only when it starts.
function waiting(k : kind_t) : boolean;
begin
  if k = K_LOCAL then
    return exists p : port_t do queued[p] end;
  end;
  if k = K_IOMMU then
    return iommu_held > 0;
  end;
  return false;
end;

function next_kind(k : kind_t) : kind_t;
begin
  if k = K_LOCAL then
    return K_APB;
  end;
  if k = K_APB then
    return K_IOMMU;
  end;
  return K_LOCAL;
end;

function may_start(k : kind_t) : boolean;
var ahead : kind_t;
begin
  if IOMMU = 0 then
    return true;
  end;
  if FIX_TURNS = 1 then
    ahead := next_kind(last_kind);
  else
    ahead := K_LOCAL;
  end;
  if ahead = k then
    return true;
  end;
  if waiting(ahead) then
    return false;
  end;
  ahead := next_kind(ahead);
  return ahead = k | !waiting(ahead);
end;

-- The IOMMU head waits for at most one operation of each other kind
procedure take_turn(k : kind_t);
begin
  if IOMMU > 0 then
    if k = K_IOMMU then
      for j : kind_t do
        passed[j] := false;
      end;
    elsif iommu_held > 0 then
      if passed[k] then
        error "an IOMMU command waits behind two operations of one other kind";
      end;
      passed[k] := true;
    end;
    last_kind := k;
  end;
end;

-- Every queued local fence joins the chosen local fence or broadcast, because in the
-- model each of them covers the one page. A joined fence gets the promise of the
-- start, which is at least as new as the one it was issued with.
procedure start_operation(b : boolean; from_iommu : boolean);
begin
  fphase := F_P1;
  f_bcast := b;
  f_iommu := from_iommu;
  for p : port_t do
    if queued[p] then
      f_cores[p] := true;
      queued[p] := false;
    end;
  end;
  f_floor := mem_cur;
  if b then
    if counted() then
      count_broadcast();
    end;
    for p : port_t do
      if mq[p].st != M_IDLE then
        count_covering(p);
      end;
    end;
  end;

  -- Phase 1: marks, walk cache and the fill hold start in the same cycle
  if wk.st != W_IDLE then
    if fence_redoes() then
      wk.local := wk.local | !b;
      if FIX_REMARK = 1 | !wk.restarted then
        wk.marked := true;
      else
        wk.awaited := true;
      end;
    else
      wk.nofill := true;
    end;
  end;
  if walk_stopped() then
    -- the restart sets a new count
    undefine wk.count;
  end;
  if wc.valid & (wc.ecc = E_OK | wc.ecc = E_UE | FIX_ERR_FENCE = 1) then
    wc.valid := false;
    undefine wc.tbl;
    undefine wc.ecc;
  end;
  hold := true;
  f_walk_pend := true;
end;

ruleset c : port_t; b : boolean do
  rule "fence starts"
    fphase = F_IDLE & (b | queued[c] | !core_block[c]) & (BCAST = 1 | !b) &
    ((b & may_start(K_APB)) | (!b & may_start(K_LOCAL)))
  ==>
  begin
    if b then
      undefine f_core;
      take_turn(K_APB);
    else
      f_core := c;
      core_block[c] := true;
      f_cores[c] := true;
      take_turn(K_LOCAL);
    end;
    start_operation(b, false);
  end;
end;

-- IOMMU commands are accepted at any time and run one by one from the queue head
rule "IOMMU command accepted"
  iommu_held < IOMMU
==>
begin
  iommu_held := iommu_held + 1;
end;

rule "IOMMU command starts"
  fphase = F_IDLE & iommu_held > 0 & may_start(K_IOMMU)
==>
begin
  undefine f_core;
  take_turn(K_IOMMU);
  start_operation(true, true);
end;

-- A broadcast of another page changes nothing here but the counts. Queued local fences
-- wait for the next operation, because the broadcast does not cover them. Phase 1 finds
-- the walk not covered, and with FIX_FRESH_COUNT the walk takes the new count as a
-- restarted walk does.
rule "broadcast of another page starts"
  OTHER = 1 & BCAST = 1 & fphase = F_IDLE & may_start(K_APB)
==>
begin
  take_turn(K_APB);
  fphase := F_P1;
  f_bcast := true;
  f_other := true;
  undefine f_core;
  f_floor := 0;
  count_broadcast();
  if wk.st != W_IDLE & !wk.marked & FIX_FRESH_COUNT = 1 then
    wk.count := count_now();
  end;
  hold := true;
  f_walk_pend := true;
end;

-- Shoot engine phases

-- Without FIX_JOIN_START a new fence joins a running one after phase 1 began, and
-- its port may then have passed phase 3 already
ruleset c : port_t do
  rule "new fence joins a running fence"
    FIX_JOIN_START = 0 & fphase != F_IDLE & !f_bcast & !core_block[c]
  ==>
  begin
    f_cores[c] := true;
    core_block[c] := true;
  end;
end;

-- A broadcast promises that no core uses the old translation after completion,
-- so requests still in flight then take its floor as well.
procedure keep_promise();
begin
  for p : port_t do
    if (f_bcast | f_cores[p]) & core_floor[p] < f_floor then
      core_floor[p] := f_floor;
    end;
    if f_bcast & mq[p].st != M_IDLE then
      if mq[p].floor < f_floor then
        mq[p].floor := f_floor;
      end;
    end;
  end;
  if glob_floor < f_floor then
    glob_floor := f_floor;
  end;
end;

-- The IOMMU completion leaves with the queue head
procedure complete_iommu();
begin
  keep_promise();
  iommu_held := iommu_held - 1;
end;

rule "phase 1 done: walker pool"
  fphase = F_P1 & f_walk_pend & !fill_out.valid &
  (fill_idle() | FIX_FILL_IDLE = 0) &
  !(wk.st != W_IDLE & wk.awaited)
==>
begin
  if f_iommu & FIX_IOMMU_PHASES = 0 then
    complete_iommu();
  end;
  f_walk_pend := false;
  hold := false;
  fphase := F_P2;
  f_arr_pend := true;
  s_fence_wait := (GIANT = 0) & !f_other;
end;

-- The slice reads the sets of the other page, and the giant array compares
rule "phase 2: arrays for another page"
  fphase = F_P2 & f_arr_pend & f_other
==>
begin
  f_arr_pend := false;
end;

-- Giant array invalidates by compare in the cycle of its start
rule "phase 2: giant array"
  fphase = F_P2 & f_arr_pend & GIANT = 1 & !f_other
==>
begin
  if giant.valid & (giant.ecc != E_HIDE | FIX_ERR_FENCE = 1) then
    clear_word(giant);
  end;
  f_arr_pend := false;
end;

-- The slice sweep enters only with no fill between its read and its write. Probes,
-- fills, scrubs and drops go on between the sweep's read of the set and its write.
-- Every word of the set is the fenced page, so every valid word is covered.
rule "phase 2: slice sweep reads the set"
  fphase = F_P2 & f_arr_pend & GIANT = 0 & !sfp.valid & !s_read & !f_other
==>
begin
  for w : way_t do
    s_mask[w] := words[w].valid;
    s_filled[w] := false;
  end;
  s_read := true;
  s_fence_wait := false;
end;

rule "phase 2: slice sweep writes the set"
  fphase = F_P2 & f_arr_pend & s_read
==>
begin
  for w : way_t do
    if s_mask[w] then
      if s_filled[w] then
        error "the sweep erases a fill written after its read";
      end;
      clear_word(words[w]);
      if scq.valid & FIX_SCRUB_CANCEL = 1 then
        if scq.way = w then
          clear_scrub();
        end;
      end;
    end;
    s_mask[w] := false;
    s_filled[w] := false;
  end;
  s_read := false;
  f_arr_pend := false;
end;

rule "phase 2 done"
  fphase = F_P2 & !f_arr_pend
==>
begin
  fphase := F_P3;
  for p : port_t do
    f_port_pend[p] := true;
  end;
end;

ruleset p : port_t do
  rule "phase 3: port"
    fphase = F_P3 & f_port_pend[p]
  ==>
  begin
    if core_covered(p) then
      l1[p].valid := false;
      undefine l1[p].ver;
      if mq[p].st = M_ISSUED then
        if fence_redoes() then
          if FIX_PORT_MARK = 1 then
            mq[p].marked := true;
            mq[p].local := mq[p].local | !f_bcast;
            if mq[p].local then
              undefine mq[p].mark;
            else
              mq[p].mark := count_now();
            end;
          end;
        elsif FIX_PORT_NOL1 = 1 then
          mq[p].nol1 := true;
        end;
      end;
    end;
    f_port_pend[p] := false;
  end;
end;

rule "fence complete"
  fphase = F_P3 & forall p : port_t do !f_port_pend[p] end
==>
begin
  if f_iommu & FIX_IOMMU_PHASES = 1 then
    complete_iommu();
  else
    keep_promise();
  end;
  for p : port_t do
    if f_cores[p] then
      core_block[p] := false;
      f_cores[p] := false;
    end;
  end;
  fphase := F_IDLE;
  f_other := false;
  f_iommu := false;
  undefine f_bcast;
  undefine f_core;
  undefine f_floor;
end;

-- Core requests and the L1

ruleset p : port_t do
  rule "request hits the L1"
    mq[p].st = M_IDLE & !core_block[p] & l1[p].valid
  ==>
  begin
    if l1[p].ver < core_floor[p] then
      error "L1 hit older than the last covering fence";
    end;
  end;

  rule "request misses the L1"
    mq[p].st = M_IDLE & !core_block[p] & !l1[p].valid
  ==>
  begin
    mq[p].st := M_WAIT;
    mq[p].floor := core_floor[p];
    if BOUND = 1 then
      mq[p].credit := 1;
    end;
  end;

  -- Probe crosses the router (giant compare) and is looked up in its slice
  rule "probe looked up"
    mq[p].st = M_WAIT
  ==>
  var hit : boolean;
  var hv : ver_t;
  begin
    mq[p].st := M_ISSUED;
    hit := false;
    if GIANT = 1 then
      if usable(giant) then
        hit := true;
        hv := giant.ver;
        giant.ecc := E_OK;
      elsif giant.valid then
        clear_word(giant);
      end;
    else
      for w : way_t do
        if words[w].valid then
          if words[w].ecc = E_UE then
            if !scq.valid then
              scq.valid := true;
              scq.kind := SC_DROP;
              scq.way := w;
              undefine scq.ver;
            end;
          elsif !hit then
            hit := true;
            hv := words[w].ver;
            if words[w].ecc = E_HIDE & !scq.valid then
              scq.valid := true;
              scq.kind := SC_SCRUB;
              scq.way := w;
              scq.ver := words[w].ver;
            end;
          end;
        end;
      end;
    end;
    if hit then
      send_res(p, R_ENTRY, hv, array_count());
    else
      to_walker(p);
    end;
  end;

  rule "result consumed by the port"
    res[p].valid
  ==>
  begin
    if mq[p].st != M_ISSUED then
      error "result for an idle miss-queue entry";
    end;
    if mq[p].marked &
       (mq[p].local | FIX_ANSWER_COUNT = 0 | older(res[p].count, mq[p].mark)) then
      if mq[p].local then
        error "a local fence reissues a probe";
      end;
      -- The reissued probe follows the marking broadcasts, so no mark is kept
      mq[p].marked := false;
      undefine mq[p].mark;
      mq[p].nol1 := false;
      mq[p].st := M_WAIT;
    elsif res[p].kind = R_RETRY then
      -- The probe goes out again after the marking broadcast reached this port, so it
      -- needs no mark
      mq[p].st := M_WAIT;
      mq[p].marked := false;
      undefine mq[p].mark;
    else
      if res[p].ver < mq[p].floor then
        error "response older than the last covering fence before the request";
      end;
      if !mq[p].nol1 & NOLEAF = 0 then
        l1[p].valid := true;
        l1[p].ver := res[p].ver;
      end;
      clear_mq(p);
    end;
    clear_res(p);
  end;
end;

-- Walker pool

rule "walk starts"
  wk.st = W_IDLE & exists p : port_t do rq[p] = Q_WAIT end
==>
begin
  for p : port_t do
    if rq[p] = Q_WAIT then
      rq[p] := Q_MERGED;
      count_walk(p);
    end;
  end;
  wk.st := W_NL;
  wk.count := count_now();
end;

rule "non-leaf step: walk cache hit"
  wk.st = W_NL & !wk.rd_out & wc.valid & wc.ecc != E_UE
==>
begin
  wk.tbl := wc.tbl;
  wc.ecc := E_OK;
  wk.st := W_LF;
end;

rule "non-leaf step: read issued"
  wk.st = W_NL & !wk.rd_out & !(wc.valid & wc.ecc != E_UE)
==>
begin
  if wc.valid then
    -- uncorrectable: dropped and counted as a miss
    wc.valid := false;
    undefine wc.tbl;
    undefine wc.ecc;
  end;
  wk.rd_out := true;
  wk.rd_val := mem_nl;
end;

rule "non-leaf read returns"
  wk.st = W_NL & wk.rd_out
==>
begin
  if (!wk.marked & !wk.nofill) | FIX_MARK_NOWC = 0 then
    wc.valid := true;
    wc.tbl := wk.rd_val;
    wc.ecc := E_OK;
  end;
  if walk_stopped() then
    walk_restart();
  else
    wk.tbl := wk.rd_val;
    wk.rd_out := false;
    undefine wk.rd_val;
    wk.st := W_LF;
  end;
end;

rule "leaf read issued"
  wk.st = W_LF & !wk.rd_out
==>
begin
  wk.rd_out := true;
  wk.rd_val := mem_leaf[wk.tbl];
end;

rule "leaf read returns"
  wk.st = W_LF & wk.rd_out
==>
begin
  if walk_stopped() then
    walk_restart();
  else
    wk.ver := wk.rd_val;
    wk.rd_out := false;
    undefine wk.rd_val;
    undefine wk.tbl;
    wk.st := W_FILL;
  end;
end;

-- A marked walk with nothing outstanding restarts at once
rule "marked walk restarts"
  (wk.st = W_FILL | wk.st = W_ANS) & walk_stopped()
==>
begin
  walk_restart();
end;

rule "walk sends its fill"
  wk.st = W_FILL & !hold & !fill_out.valid & !walk_stopped()
==>
begin
  if walk_may_fill() & NOLEAF = 0 then
    fill_out.valid := true;
    fill_out.ver := wk.ver;
  end;
  wk.st := W_ANS;
end;

ruleset p : port_t do
  rule "walk answers a merged requester"
    wk.st = W_ANS & rq[p] = Q_MERGED & !walk_stopped()
  ==>
  begin
    send_res(p, R_ENTRY, wk.ver, wk.count);
    rq[p] := Q_NONE;
  end;

  rule "walk retries a parked requester"
    wk.st = W_ANS & rq[p] = Q_PARKED &
    !(exists q : port_t do rq[q] = Q_MERGED end) & !walk_stopped()
  ==>
  begin
    send_res(p, R_RETRY, 0, count_now());
    rq[p] := Q_NONE;
  end;
end;

rule "walk ends"
  wk.st = W_ANS & !walk_stopped() &
  forall p : port_t do rq[p] != Q_MERGED & rq[p] != Q_PARKED end
==>
begin
  walk_clear();
end;

-- Fill path: router queue, giant array or slice fill queue, slice pipeline

rule "router takes the fill"
  fill_out.valid & !rfq.valid
==>
begin
  rfq := fill_out;
  clear_fill(fill_out);
end;

rule "router writes the giant array"
  rfq.valid & GIANT = 1
==>
begin
  giant.valid := true;
  giant.ver := rfq.ver;
  giant.ecc := E_OK;
  clear_fill(rfq);
end;

-- Fill read: match way, else an invalid way, else the victim
ruleset v : way_t do
  rule "fill read in the slice"
    rfq.valid & GIANT = 0 & !sfp.valid & !s_fence_wait &
    ((exists w : way_t do usable(words[w]) end & usable(words[v])) |
     (!exists w : way_t do usable(words[w]) end & !words[v].valid) |
     (!exists w : way_t do usable(words[w]) | !words[w].valid end))
  ==>
  begin
    sfp.valid := true;
    sfp.ver := rfq.ver;
    sfp.way := v;
    clear_fill(rfq);
  end;
end;

rule "fill write in the slice"
  sfp.valid
==>
begin
  words[sfp.way].valid := true;
  words[sfp.way].ver := sfp.ver;
  words[sfp.way].ecc := E_OK;
  if scq.valid then
    if scq.way = sfp.way then
      clear_scrub();
    end;
  end;
  if s_read then
    s_filled[sfp.way] := true;
    if FIX_SWEEP_SPARE = 1 then
      s_mask[sfp.way] := false;
    end;
  end;
  clear_sfp();
end;

rule "scrub or drop written"
  scq.valid & !sfp.valid
==>
begin
  if scq.kind = SC_SCRUB then
    words[scq.way].valid := true;
    words[scq.way].ver := scq.ver;
    words[scq.way].ecc := E_OK;
  else
    clear_word(words[scq.way]);
  end;
  clear_scrub();
end;

-- Error injection

ruleset w : way_t; e : ecc_t do
  rule "error in a slice word"
    nerr < MAXERR & GIANT = 0 & words[w].valid & words[w].ecc = E_OK & e != E_OK
  ==>
  begin
    words[w].ecc := e;
    nerr := nerr + 1;
  end;
end;

ruleset e : ecc_t do
  rule "error in the walk cache"
    nerr < MAXERR & wc.valid & wc.ecc = E_OK & e != E_OK
  ==>
  begin
    wc.ecc := e;
    nerr := nerr + 1;
  end;

  rule "error in the giant array"
    nerr < MAXERR & GIANT = 1 & giant.valid & giant.ecc = E_OK & e != E_OK
  ==>
  begin
    giant.ecc := e;
    nerr := nerr + 1;
  end;
end;

-- Properties

invariant "no shared structure holds a translation older than the last fence"
  (forall w : way_t do usable(words[w]) -> words[w].ver >= glob_floor end) &
  (usable(giant) -> giant.ver >= glob_floor) &
  ((wc.valid & wc.ecc != E_UE) -> mem_leaf[wc.tbl] >= glob_floor | wc.tbl = mem_nl);

invariant "no L1 holds a translation older than its core's last fence"
  forall p : port_t do l1[p].valid -> l1[p].ver >= core_floor[p] end;

invariant "no walk that may still fill carries an old translation after a fence"
  (fphase = F_IDLE & walk_may_fill() & (wk.st = W_FILL | wk.st = W_ANS)) ->
  wk.ver >= glob_floor;

invariant "no fill in flight is older than the last fence"
  (fphase = F_IDLE ->
   ((fill_out.valid -> fill_out.ver >= glob_floor) &
    (rfq.valid -> rfq.ver >= glob_floor) &
    (sfp.valid -> sfp.ver >= glob_floor)));

invariant "one page never has two usable slice words that differ"
  forall a : way_t do forall b : way_t do
    (a != b & usable(words[a]) & usable(words[b])) -> words[a].ver = words[b].ver
  end end;

invariant "a live walk's count is at most one broadcast behind the pool's"
  (FIX_FRESH_COUNT = 1 & FIX_COUNT_AGE = 1 & FIX_REMARK = 1 & FIX_MARK_RESTART = 1 &
   FIX_IOMMU_REDO = 1 & wk.st != W_IDLE & !wk.marked) -> wk.count <= 1;

invariant "a requester slot is used only by a miss waiting for its result"
  forall p : port_t do
    rq[p] != Q_NONE -> (mq[p].st = M_ISSUED & !res[p].valid)
  end;

liveness "every request and fence can complete"
  fphase = F_IDLE & iommu_held = 0 & forall p : port_t do mq[p].st = M_IDLE end;
