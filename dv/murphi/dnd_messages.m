-- Time messages from two masters through faulty links, the per-port sequence window
-- with candidate resync and clears, the per-port FIFOs and the oldest-first merge.
-- Sizes are cut to the point where requests collide: a 3-bit sequence, a window of
-- two below the highest, FIFOs of two and four messages per master.

const
  NPORTS: 2;
  NMSG: 3;
  SEQN: 8;
  WIN: 2;
  FAR: 3;          -- ahead by WIN+1 .. FAR is a candidate, beyond FAR is behind
  LINKCAP: 2;
  FIFOD: 2;
  MAXSTAMP: 12;
  FAULTS: 2;       -- faults of any kind over the whole run

type
  port_t: 0..NPORTS-1;
  idx_t: 0..NMSG-1;
  seq_t: 0..SEQN-1;
  slot_t: 0..LINKCAP-1;
  fifo_slot_t: 0..FIFOD-1;
  stamp_t: 0..MAXSTAMP;
  kind_t: enum { GOOD, BADCHECK, FORGED };

  flight_t: record
    busy: boolean;
    idx: idx_t;
    kind: kind_t;
    fseq: seq_t;
  end;

  window_t: record
    anchored: boolean;
    high: seq_t;
    seen: array [1..WIN] of boolean;
    cand_valid: boolean;
    cand: seq_t;
  end;

  entry_t: record
    idx: idx_t;
    forged: boolean;
    stamp: stamp_t;
  end;

var
  next_idx: array [port_t] of 0..NMSG;
  link: array [port_t] of array [slot_t] of flight_t;
  window: array [port_t] of window_t;
  fifo: array [port_t] of array [fifo_slot_t] of entry_t;
  fill: array [port_t] of 0..FIFOD;
  stamp: stamp_t;
  accepted: array [port_t] of array [idx_t] of 0..3;
  delivered: array [port_t] of array [idx_t] of 0..3;
  last_out: array [port_t] of stamp_t;
  any_out: array [port_t] of boolean;
  cleared: array [port_t] of boolean;
  faults: 0..FAULTS;

-- Ahead distance of s over h, modulo the sequence space
function ahead(s: seq_t; h: seq_t): seq_t;
begin
  if s >= h then
    return s - h;
  else
    return s + SEQN - h;
  endif;
end;

procedure shift_window(p: port_t; d: seq_t);
var fresh: array [1..WIN] of boolean;
begin
  -- the old highest becomes d below the new one
  for b: 1..WIN do
    if b = d then
      fresh[b] := true;
    elsif b > d then
      fresh[b] := window[p].seen[b - d];
    else
      fresh[b] := false;
    endif;
  endfor;
  for b: 1..WIN do
    window[p].seen[b] := fresh[b];
  endfor;
end;

procedure anchor(p: port_t; s: seq_t);
begin
  window[p].anchored := true;
  window[p].high := s;
  for b: 1..WIN do
    window[p].seen[b] := false;
  endfor;
  window[p].cand_valid := false;
  undefine window[p].cand;
end;

procedure enqueue(p: port_t; i: idx_t; forged: boolean);
begin
  assert fill[p] < FIFOD "enqueue into a full FIFO";
  assert stamp < MAXSTAMP "stamp space too small for the run";
  fifo[p][fill[p]].idx := i;
  fifo[p][fill[p]].forged := forged;
  fifo[p][fill[p]].stamp := stamp;
  fill[p] := fill[p] + 1;
  stamp := stamp + 1;
  if !forged then
    accepted[p][i] := accepted[p][i] + 1;
  endif;
end;

-- Window decision for one message; returns true when it is accepted, and updates the
-- window only when the FIFO takes it
function receive(p: port_t; s: seq_t; i: idx_t; forged: boolean): boolean;
var d: seq_t;
var back: seq_t;
var take: boolean;
var resync: boolean;
begin
  take := false;
  resync := false;
  if !window[p].anchored then
    take := true;
  else
    -- rows in the order of the specification's table, first match wins
    d := ahead(s, window[p].high);
    back := ahead(window[p].high, s);
    if d >= 1 & d <= WIN then
      take := true;
    elsif back >= 1 & back <= WIN then
      take := !window[p].seen[back];
    elsif d != 0 & window[p].cand_valid & ahead(s, window[p].cand) >= 1
          & ahead(s, window[p].cand) <= WIN then
      take := true;
      resync := true;
    elsif d > WIN & d <= FAR then
      -- far ahead: held as the candidate, dropped
      window[p].cand_valid := true;
      window[p].cand := s;
      return false;
    endif;
  endif;

  if !take then
    -- a candidate lives for one following message only
    window[p].cand_valid := false;
    undefine window[p].cand;
    return false;
  endif;

  -- a full FIFO drops the message and leaves the window as it was
  if fill[p] = FIFOD then
    return false;
  endif;

  enqueue(p, i, forged);
  if !window[p].anchored | resync then
    anchor(p, s);
  else
    d := ahead(s, window[p].high);
    if d >= 1 & d <= WIN then
      shift_window(p, d);
      window[p].high := s;
    else
      window[p].seen[ahead(window[p].high, s)] := true;
    endif;
    window[p].cand_valid := false;
    undefine window[p].cand;
  endif;
  return true;
end;

startstate
begin
  stamp := 0;
  faults := 0;
  for p: port_t do
    next_idx[p] := 0;
    fill[p] := 0;
    cleared[p] := false;
    any_out[p] := false;
    last_out[p] := 0;
    window[p].anchored := false;
    window[p].high := 0;
    for b: 1..WIN do
      window[p].seen[b] := false;
    endfor;
    window[p].cand_valid := false;
    undefine window[p].cand;
    for k: slot_t do
      link[p][k].busy := false;
      undefine link[p][k].idx;
      undefine link[p][k].kind;
      undefine link[p][k].fseq;
    endfor;
    for k: fifo_slot_t do
      undefine fifo[p][k];
    endfor;
    for i: idx_t do
      accepted[p][i] := 0;
      delivered[p][i] := 0;
    endfor;
  endfor;
end;

ruleset p: port_t do

  ruleset k: slot_t do

    rule "master sends"
      next_idx[p] < NMSG & !link[p][k].busy
    ==>
    begin
      link[p][k].busy := true;
      link[p][k].idx := next_idx[p];
      link[p][k].kind := GOOD;
      undefine link[p][k].fseq;
      next_idx[p] := next_idx[p] + 1;
    end;

    rule "link delivers"
      link[p][k].busy
    ==>
    var s: seq_t;
    var taken: boolean;
    begin
      if link[p][k].kind = BADCHECK then
        taken := false;
      else
        if link[p][k].kind = FORGED then
          s := link[p][k].fseq;
        else
          s := link[p][k].idx % SEQN;
        endif;
        taken := receive(p, s, link[p][k].idx, link[p][k].kind = FORGED);
        -- a fresh good message next to the window must never be turned away
        if link[p][k].kind = GOOD & !taken & fill[p] < FIFOD & accepted[p][link[p][k].idx] = 0
           & !cleared[p] & faults = 0 & window[p].anchored then
          assert ahead(s, window[p].high) = 0 | ahead(s, window[p].high) > WIN
            "fresh message next to the window rejected";
        endif;
      endif;
      link[p][k].busy := false;
      undefine link[p][k].idx;
      undefine link[p][k].kind;
      undefine link[p][k].fseq;
    end;

    rule "link corrupts the check"
      link[p][k].busy & link[p][k].kind = GOOD & faults < FAULTS
    ==>
    begin
      link[p][k].kind := BADCHECK;
      faults := faults + 1;
    end;

    rule "link loses"
      link[p][k].busy & faults < FAULTS
    ==>
    begin
      link[p][k].busy := false;
      undefine link[p][k].idx;
      undefine link[p][k].kind;
      undefine link[p][k].fseq;
      faults := faults + 1;
    end;

    ruleset s: seq_t do
      rule "corruption passes the check"
        link[p][k].busy & link[p][k].kind = GOOD & faults < FAULTS
      ==>
      begin
        link[p][k].kind := FORGED;
        link[p][k].fseq := s;
        faults := faults + 1;
      end;
    end;

    ruleset j: slot_t do
      rule "link duplicates"
        link[p][k].busy & !link[p][j].busy & faults < FAULTS
      ==>
      begin
        link[p][j] := link[p][k];
        faults := faults + 1;
      end;
    end;

  end;

  rule "port requalifies"
    faults < FAULTS & !cleared[p]
  ==>
  begin
    window[p].anchored := false;
    window[p].high := 0;
    for b: 1..WIN do
      window[p].seen[b] := false;
    endfor;
    window[p].cand_valid := false;
    undefine window[p].cand;
    cleared[p] := true;
    faults := faults + 1;
  end;

  -- the servo takes the oldest head, lowest port on a tie
  rule "servo takes"
    fill[p] > 0
    & forall q: port_t do
        fill[q] = 0 | fifo[q][0].stamp > fifo[p][0].stamp
        | (fifo[q][0].stamp = fifo[p][0].stamp & q >= p)
      end
  ==>
  var e: entry_t;
  begin
    e := fifo[p][0];
    if any_out[p] then
      assert e.stamp > last_out[p] "port order broken";
    endif;
    any_out[p] := true;
    last_out[p] := e.stamp;
    if !e.forged then
      delivered[p][e.idx] := delivered[p][e.idx] + 1;
    endif;
    for k: fifo_slot_t do
      if k < FIFOD - 1 then
        fifo[p][k] := fifo[p][k + 1];
      endif;
    endfor;
    undefine fifo[p][FIFOD - 1];
    fill[p] := fill[p] - 1;
  end;

end;

rule "all done"
  forall p: port_t do
    next_idx[p] = NMSG & fill[p] = 0 & forall k: slot_t do !link[p][k].busy end
  end
==>
begin
end;

function queued(p: port_t; i: idx_t): 0..FIFOD;
var n: 0..FIFOD;
begin
  n := 0;
  for k: fifo_slot_t do
    if k < fill[p] then
      if !fifo[p][k].forged & fifo[p][k].idx = i then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function fifo_ordered(p: port_t): boolean;
begin
  for k: fifo_slot_t do
    if k + 1 < fill[p] then
      if fifo[p][k].stamp >= fifo[p][k + 1].stamp then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Nothing accepted is lost or duplicated on its way to the servo
invariant "conservation"
  forall p: port_t do
    forall i: idx_t do
      delivered[p][i] + queued(p, i) = accepted[p][i]
    end
  end;

-- Without a clear of its window a port accepts each message at most once
invariant "no duplicate acceptance"
  forall p: port_t do
    cleared[p] | forall i: idx_t do accepted[p][i] <= 1 end
  end;

-- Stamps within one FIFO rise
invariant "fifo order"
  forall p: port_t do
    fifo_ordered(p)
  end;
