-- ist_slice lookup pipeline, one rule per clock cycle, with one set of two ways.

const
  NWAY   : 2;
  DEPTH  : 2;  -- outcome queue entries, and so probe credits
  MAXERR : 1;

  -- Design rules, each cleared alone by run.sh to show the fault it prevents
  FIX_FENCE_NOFILL   : 1;  -- a fence enters S1 only with no fill in the pipeline
  FIX_ONE_FILL       : 1;  -- one fill in the pipeline at a time
  FIX_CANCEL_WRITE   : 1;  -- any write to a way after a read cancels that read's scrub
  FIX_CREDIT         : 1;  -- a probe is accepted only with room for its outcome
  FIX_SWEEP_SPARE    : 1;  -- a fill written after the fence read leaves the fence write
  FIX_SPARE_FILL     : 1;  -- only fills do that, scrubs and drops leave the mask alone

type
  way_t  : 0..NWAY-1;
  key_t  : enum { KA, KB };  -- KA is the page that the fence covers
  ver_t  : 0..1;             -- KA is 0 before the fence and 1 after, KB is always 0
  ecc_t  : enum { E_OK, E_CE, E_UE };
  nerr_t : 0..MAXERR;
  cnt_t  : 0..DEPTH;

  word_t : record
    valid : boolean;
    key   : key_t;
    ver   : ver_t;
    ecc   : ecc_t;
  end;

  op_kind_t : enum { O_NONE, O_PROBE, O_FILL, O_FENCE };
  op_t : record
    kind  : op_kind_t;
    key   : key_t;    -- probe or fill
    ver   : ver_t;    -- fill
    late  : boolean;  -- probe entered S1 after the fence was done
    snap  : array [way_t] of word_t;   -- words as read in S1
    wrote : array [way_t] of boolean;  -- written since that read
    filled : array [way_t] of boolean; -- written by a fill since that read
  end;

  fill_t : record
    valid : boolean;
    key   : key_t;
    ver   : ver_t;
    way   : way_t;  -- pending write only
  end;

  fence_state_t : enum { F_NONE, F_WAIT, F_IN, F_WRITE, F_DONE };

  scrub_kind_t : enum { SC_SCRUB, SC_DROP };
  scrub_t : record
    valid : boolean;
    kind  : scrub_kind_t;
    way   : way_t;
    key   : key_t;
    ver   : ver_t;
  end;

  src_t : enum { G_NONE, G_INIT, G_FENCE_WR, G_FENCE_RD, G_FILL_WR, G_FILL_RD, G_SCRUB, G_PROBE };

var
  init_pend : boolean;
  words     : array [way_t] of word_t;
  s2        : op_t;
  s3        : op_t;
  fin       : fill_t;   -- fill accepted, not yet in S1
  fwr       : fill_t;   -- fill write chosen in S3, not yet written
  f_st      : fence_state_t;
  f_blind   : boolean;
  f_mask    : array [way_t] of boolean;
  f_filled  : array [way_t] of boolean;  -- fill writes since the fence read
  scq       : scrub_t;
  inflight  : cnt_t;    -- probes in S2 and S3
  queued    : cnt_t;    -- outcomes waiting in the queue
  nerr      : nerr_t;

-- Helpers

procedure clear_word(var w : word_t);
begin
  w.valid := false;
  undefine w.key;
  undefine w.ver;
  undefine w.ecc;
end;

procedure clear_op(var o : op_t);
begin
  o.kind := O_NONE;
  undefine o.key;
  undefine o.ver;
  undefine o.late;
  for w : way_t do
    clear_word(o.snap[w]);
    o.wrote[w] := false;
    o.filled[w] := false;
  end;
end;

procedure clear_fill(var f : fill_t);
begin
  f.valid := false;
  undefine f.key;
  undefine f.ver;
  undefine f.way;
end;

procedure clear_scrub();
begin
  scq.valid := false;
  undefine scq.kind;
  undefine scq.way;
  undefine scq.key;
  undefine scq.ver;
end;

function fill_in_pipe() : boolean;
begin
  return s2.kind = O_FILL | s3.kind = O_FILL | fwr.valid;
end;

function usable(w : word_t) : boolean;
begin
  return w.valid & w.ecc != E_UE;
end;

-- A KA word from before the fence
function stale(w : word_t) : boolean;
begin
  return usable(w) & w.key = KA & w.ver = 0;
end;

-- Every RAM write goes through here, so each write is seen by the reads in flight and
-- by a pending fence write
procedure write_way(w : way_t; var nw : word_t; fill : boolean);
begin
  words[w] := nw;
  if fill | FIX_SPARE_FILL = 0 then
    s2.filled[w] := true;
    s3.filled[w] := true;
    if f_st = F_IN | f_st = F_WRITE then
      f_filled[w] := true;
      if FIX_SWEEP_SPARE = 1 then
        f_mask[w] := false;
      end;
    end;
  end;
  if FIX_CANCEL_WRITE = 1 then
    s2.wrote[w] := true;
    s3.wrote[w] := true;
    if scq.valid then
      if scq.way = w then
        clear_scrub();
      end;
    end;
  end;
end;

procedure read_into(var o : op_t);
begin
  for w : way_t do
    o.snap[w] := words[w];
    o.wrote[w] := false;
    o.filled[w] := false;
  end;
end;

startstate
begin
  init_pend := true;
  for w : way_t do
    clear_word(words[w]);
    f_mask[w] := false;
    f_filled[w] := false;
  end;
  clear_op(s2);
  clear_op(s3);
  clear_fill(fin);
  clear_fill(fwr);
  f_st := F_NONE;
  undefine f_blind;
  clear_scrub();
  inflight := 0;
  queued := 0;
  nerr := 0;
end;

-- One clock cycle. Inputs: a probe (0 none, 1 KA, 2 KB), a fill offered
-- (0 none, 1 KA new, 2 KA old, 3 KB), a fence start (0 none, 1 address,
-- 2 blind), the pseudo-LRU victim, the outcome queue's ready, and whether the
-- running fence leaves this cycle open to the others.

ruleset pin : 0..2; fk : 0..3; fs : 0..2; victim : way_t; drain : boolean;
        open : boolean do
  rule "clock"
    -- an old KA fill is never offered once the fence has started, and never
    -- waits at the input when it starts (phase 1 of the shoot engine)
    !(fk = 2 & (f_st != F_NONE | fs != 0)) &
    !(fs != 0 & (f_st != F_NONE | (fin.valid & fin.key = KA & fin.ver = 0))) &
    !(drain & queued = 0)
  ==>
  var grant : src_t;
  var ngrant : 0..8;
  var nw : word_t;
  var probe_ready : boolean;
  var fill_ready : boolean;
  var hits : 0..NWAY;
  var hv : ver_t;
  var hk : key_t;
  var cnt : 0..NWAY;
  var s1 : op_t;
  var credit : boolean;
  var sweep : src_t;
  begin
    clear_op(s1);
    credit := inflight + queued < DEPTH;

    -- S3: compare and choose, queue scrubs and drops, choose the fill way
    if s3.kind = O_PROBE then
      hits := 0;
      for w : way_t do
        if usable(s3.snap[w]) & s3.snap[w].key = s3.key then
          if hits > 0 then
            if s3.snap[w].ver != hv then
              error "two ways answer one key differently";
            end;
          end;
          hits := hits + 1;
          hv := s3.snap[w].ver;
          if s3.snap[w].ecc = E_CE & !s3.wrote[w] & !scq.valid then
            scq.valid := true;
            scq.kind := SC_SCRUB;
            scq.way := w;
            scq.key := s3.snap[w].key;
            scq.ver := s3.snap[w].ver;
          end;
        end;
        if s3.snap[w].valid & s3.snap[w].ecc = E_UE & !s3.wrote[w] & !scq.valid then
          scq.valid := true;
          scq.kind := SC_DROP;
          scq.way := w;
          undefine scq.key;
          undefine scq.ver;
        end;
      end;
      if hits > 0 & s3.key = KA & s3.late then
        if hv = 0 then
          error "probe after the fence hit the covered translation";
        end;
      end;
      if inflight = 0 then
        error "outcome for a probe that is not in flight";
      end;
      if queued = DEPTH then
        error "outcome queue full at S3, the pipeline would stall";
      end;
      inflight := inflight - 1;
      queued := queued + 1;
    elsif s3.kind = O_FILL then
      -- match way, else an invalid way, else the victim
      fwr.valid := true;
      fwr.key := s3.key;
      fwr.ver := s3.ver;
      cnt := 0;
      for w : way_t do
        if usable(s3.snap[w]) & s3.snap[w].key = s3.key & cnt = 0 then
          fwr.way := w;
          cnt := 1;
        end;
      end;
      for w : way_t do
        if !s3.snap[w].valid & cnt = 0 then
          fwr.way := w;
          cnt := 1;
        end;
      end;
      if cnt = 0 then
        fwr.way := victim;
      end;
    elsif s3.kind = O_FENCE then
      -- Corrected compare. An uncorrectable word is dropped as well, and a way that a
      -- fill wrote since the read is spared.
      for w : way_t do
        f_mask[w] := s3.snap[w].valid & (s3.snap[w].key = KA | s3.snap[w].ecc = E_UE) &
                     !(s3.filled[w] & FIX_SWEEP_SPARE = 1);
      end;
      f_st := F_WRITE;
    end;

    -- Outcome queue drains
    if drain then
      queued := queued - 1;
    end;

    -- S1 arbitration: initialization, then the fence unless the cycle is open, then
    -- fill, scrub and drop, probe, and the fence takes an open cycle left over
    sweep := G_NONE;
    if f_st = F_WRITE & s3.kind != O_FENCE then
      sweep := G_FENCE_WR;
    elsif f_st = F_WAIT & (!fill_in_pipe() | FIX_FENCE_NOFILL = 0) then
      sweep := G_FENCE_RD;
    end;
    grant := G_NONE;
    if init_pend then
      grant := G_INIT;
    elsif sweep != G_NONE & !open then
      grant := sweep;
    elsif fwr.valid & s3.kind != O_FILL then
      grant := G_FILL_WR;
    elsif fin.valid & f_st != F_WAIT & (!fill_in_pipe() | FIX_ONE_FILL = 0) then
      grant := G_FILL_RD;
    elsif scq.valid then
      grant := G_SCRUB;
    elsif pin != 0 & (credit | FIX_CREDIT = 0) then
      grant := G_PROBE;
    else
      grant := sweep;
    end;

    -- One writer per way per cycle
    ngrant := 0;
    if grant = G_INIT then ngrant := ngrant + 1; end;
    if grant = G_FENCE_WR | (grant = G_FENCE_RD & f_blind) then ngrant := ngrant + 1; end;
    if grant = G_FILL_WR then ngrant := ngrant + 1; end;
    if grant = G_SCRUB then ngrant := ngrant + 1; end;
    if ngrant > 1 then
      error "two writers in one cycle";
    end;

    probe_ready := grant = G_PROBE;
    fill_ready := !fin.valid;

    -- S1 work
    switch grant
    case G_INIT:
      for w : way_t do
        clear_word(nw);
        write_way(w, nw, false);
      end;
      init_pend := false;
    case G_FENCE_WR:
      for w : way_t do
        if f_mask[w] then
          if f_filled[w] then
            error "the fence write erases a fill written after its read";
          end;
          clear_word(nw);
          write_way(w, nw, false);
        end;
        f_mask[w] := false;
        f_filled[w] := false;
      end;
      f_st := F_DONE;
    case G_FENCE_RD:
      if f_blind then
        for w : way_t do
          clear_word(nw);
          write_way(w, nw, false);
        end;
        f_st := F_DONE;
      else
        s1.kind := O_FENCE;
        read_into(s1);
        f_st := F_IN;
      end;
    case G_FILL_WR:
      nw.valid := true;
      nw.key := fwr.key;
      nw.ver := fwr.ver;
      nw.ecc := E_OK;
      write_way(fwr.way, nw, true);
      clear_fill(fwr);
    case G_FILL_RD:
      s1.kind := O_FILL;
      s1.key := fin.key;
      s1.ver := fin.ver;
      read_into(s1);
      clear_fill(fin);
    case G_SCRUB:
      -- the word must still hold what the scrub or drop read
      if scq.kind = SC_SCRUB then
        if !words[scq.way].valid then
          error "scrub rewrites a word changed after its read";
        elsif words[scq.way].key != scq.key | words[scq.way].ver != scq.ver then
          error "scrub rewrites a word changed after its read";
        end;
      elsif !words[scq.way].valid then
        error "drop hits a word changed after its read";
      elsif words[scq.way].ecc != E_UE then
        error "drop hits a word changed after its read";
      end;
      if scq.kind = SC_SCRUB then
        nw.valid := true;
        nw.key := scq.key;
        nw.ver := scq.ver;
        nw.ecc := E_OK;
      else
        clear_word(nw);
      end;
      -- the scrub queue entry is consumed by its own write
      words[scq.way] := nw;
      s2.wrote[scq.way] := s2.wrote[scq.way] | (FIX_CANCEL_WRITE = 1);
      s3.wrote[scq.way] := s3.wrote[scq.way] | (FIX_CANCEL_WRITE = 1);
      if FIX_SPARE_FILL = 0 then
        s2.filled[scq.way] := true;
        s3.filled[scq.way] := true;
        if f_st = F_IN | f_st = F_WRITE then
          f_mask[scq.way] := false;
        end;
      end;
      clear_scrub();
    case G_PROBE:
      s1.kind := O_PROBE;
      if pin = 1 then s1.key := KA; else s1.key := KB; end;
      s1.late := f_st = F_DONE;
      read_into(s1);
      inflight := inflight + 1;
    else
    end;

    -- A new fill is taken when the input buffer is free
    if fill_ready & fk != 0 then
      fin.valid := true;
      if fk = 3 then fin.key := KB; else fin.key := KA; end;
      if fk = 1 then fin.ver := 1; else fin.ver := 0; end;
    end;

    -- Fence start pulse
    if fs != 0 then
      f_st := F_WAIT;
      f_blind := fs = 2;
    end;

    -- Advance
    s3 := s2;
    s2 := s1;
    if probe_ready & pin = 0 then
      error "probe granted without a probe";
    end;
  end;
end;

-- A stored bit flips

ruleset w : way_t; e : ecc_t do
  rule "error in a word"
    nerr < MAXERR & words[w].valid & words[w].ecc = E_OK & e != E_OK
  ==>
  begin
    words[w].ecc := e;
    nerr := nerr + 1;
  end;
end;

-- Properties

invariant "a covered word never survives the fence"
  f_st = F_DONE ->
  (forall w : way_t do !stale(words[w]) end &
   !(scq.valid & scq.kind = SC_SCRUB & scq.key = KA & scq.ver = 0));

invariant "one key never has two usable words"
  forall a : way_t do forall b : way_t do
    (a != b & usable(words[a]) & usable(words[b])) -> words[a].key != words[b].key
  end end;

invariant "probe count matches the pipeline"
  inflight = (s2.kind = O_PROBE ? 1 : 0) + (s3.kind = O_PROBE ? 1 : 0);

liveness "every probe, fill and fence finishes"
  inflight = 0 & queued = 0 & !fin.valid & !fwr.valid & !scq.valid &
  (f_st = F_NONE | f_st = F_DONE);
