-- =============================================================================
-- ordering_msg.m : ordering lists, posted stamps, credits and flush
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  PORTS           : 2;     -- every port is a source and an egress
  TLPS            : 2;     -- TLPs each source issues in one run
  SRC_P_CREDITS   : 2;     -- posted header credits advertised per source
  SRC_CREDITS     : 2;     -- largest credit count of any class
  PARTNER_CREDITS : 1;     -- header credits of a link partner per class
  STAMP_MOD       : 3;     -- stamp counters start at STAMP_MOD-1 and wrap
  DEPTH           : 4;     -- list slots, every TLP of both sources
  FLUSHES         : 1;     -- link-downs in one run

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  port_t  : scalarset(PORTS);
  seq_t   : 0..TLPS-1;
  count_t : 0..TLPS;
  stamp_t : 0..STAMP_MOD-1;
  slot_t  : 0..DEPTH-1;
  fill_t  : 0..DEPTH;
  cls_t   : enum { P, NP, CPL };

  status_t : enum {
    DECODING,      -- received before link-down, not yet enqueued
    QUEUED,        -- in a list
    IN_FLIGHT,     -- launched, end beat not yet accepted
    DELIVERED,     -- taken by the partner
    DROPPED,       -- flushed, credits returned
    UR_QUEUED,     -- request flushed, its UR completion queued
    UR_IN_FLIGHT,
    ANSWERED,      -- UR completion delivered
    ANSWER_DROPPED -- UR completion flushed at the requester's own port
  };

  link_t : enum { UP, FLUSHING };

  desc_t : record
    src       : port_t;
    seq       : seq_t;
    ur        : boolean;
    cls       : cls_t;
    ro        : boolean;
    stamp_src : port_t;
    stamp     : stamp_t;
    ret_src   : port_t;
    ret_cls   : cls_t;
  end;

  list_t : record
    fill  : fill_t;
    entry : array [slot_t] of desc_t;
  end;

  decode_t : record
    valid : boolean;
    e     : port_t;
    c     : cls_t;
    ro    : boolean;
  end;

  tlp_t : record
    status : status_t;
    egress : port_t;
    cls    : cls_t;
    ro     : boolean;
    after  : count_t;      -- TLPs of the flushed port sent before the UR
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  lists       : array [port_t] of array [cls_t] of list_t;
  p_enq       : array [port_t] of array [port_t] of stamp_t;
  p_deq       : array [port_t] of array [port_t] of stamp_t;
  busy        : array [port_t] of boolean;
  flight      : array [port_t] of desc_t;
  link        : array [port_t] of link_t;
  partner     : array [port_t] of array [cls_t] of 0..PARTNER_CREDITS;
  src_credits : array [port_t] of array [cls_t] of 0..SRC_CREDITS;
  sent        : array [port_t] of count_t;
  tlp         : array [port_t] of array [seq_t] of tlp_t;
  decode      : array [port_t] of decode_t;   -- ingress decode at link-down
  flushes     : 0..FLUSHES;
  posted_drop : 0..PORTS*TLPS;

-- -----------------------------------------------------------------------------
-- List operations
-- -----------------------------------------------------------------------------
procedure push(e: port_t; c: cls_t; d: desc_t);
begin
  if lists[e][c].fill = DEPTH then
    error "enqueue to a full list";
  end;
  lists[e][c].entry[lists[e][c].fill] := d;
  lists[e][c].fill := lists[e][c].fill + 1;
end;

procedure pop(e: port_t; c: cls_t);
begin
  if lists[e][c].fill = 0 then
    error "dequeue from an empty list";
  end;
  for i: slot_t do
    if i + 1 < lists[e][c].fill then
      lists[e][c].entry[i] := lists[e][c].entry[i + 1];
    end;
  end;
  lists[e][c].fill := lists[e][c].fill - 1;
  undefine lists[e][c].entry[lists[e][c].fill];
end;

function head(e: port_t; c: cls_t): desc_t;
begin
  return lists[e][c].entry[0];
end;

-- Posted TLPs still queued ahead of a stamp, counted modulo the stamp width.
-- The compare is exact while fewer than STAMP_MOD posted TLPs from one source
-- are queued for one egress.
function stamp_reached(e: port_t; d: desc_t): boolean;
var behind: stamp_t; queued: stamp_t;
begin
  behind := (p_enq[e][d.stamp_src] + STAMP_MOD - d.stamp) % STAMP_MOD;
  queued := (p_enq[e][d.stamp_src] + STAMP_MOD - p_deq[e][d.stamp_src]) % STAMP_MOD;
  return behind >= queued;
end;

function eligible(e: port_t; c: cls_t): boolean;
var d: desc_t;
begin
  d := head(e, c);
  if c = P then
    return true;
  end;
  if c = CPL & d.ro then
    return true;
  end;
  return stamp_reached(e, d);
end;

function quiescent(): boolean;
begin
  for e: port_t do
    if busy[e] | link[e] != UP | decode[e].valid then
      return false;
    end;
    for c: cls_t do
      if lists[e][c].fill != 0 then
        return false;
      end;
    end;
  end;
  return true;
end;

function held(s: port_t; c: cls_t): 0..TLPS;
var count: 0..TLPS;
begin
  count := 0;
  for n: seq_t do
    if n < sent[s] & tlp[s][n].cls = c then
      switch tlp[s][n].status
      case DECODING, QUEUED, IN_FLIGHT, UR_QUEUED, UR_IN_FLIGHT:
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function posted_dropped(): 0..PORTS*TLPS;
var count: 0..PORTS*TLPS;
begin
  count := 0;
  for s: port_t do
    for n: seq_t do
      if n < sent[s] & tlp[s][n].cls = P & tlp[s][n].status = DROPPED then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function advertised(c: cls_t): 0..SRC_CREDITS;
begin
  return (c = P) ? SRC_P_CREDITS : 1;
end;

-- -----------------------------------------------------------------------------
-- Credit return to the source
-- -----------------------------------------------------------------------------
procedure return_credit(d: desc_t);
begin
  if src_credits[d.ret_src][d.ret_cls] = advertised(d.ret_cls) then
    error "credit returned with none outstanding";
  end;
  src_credits[d.ret_src][d.ret_cls] := src_credits[d.ret_src][d.ret_cls] + 1;
end;

-- -----------------------------------------------------------------------------
-- Order checks at the partner
-- -----------------------------------------------------------------------------
function left(s: port_t; m: seq_t): boolean;
begin
  return tlp[s][m].status != QUEUED & tlp[s][m].status != IN_FLIGHT;
end;

procedure check_order(e: port_t; d: desc_t);
var a: tlp_t; f: port_t;
begin
  if !d.ur then
    for m: seq_t do
      if m < d.seq then
        a := tlp[d.src][m];
        if a.egress = e then
          if a.cls = P & !(d.cls = CPL & d.ro) & !left(d.src, m) then
            error "TLP passed an earlier posted TLP";
          end;
          if a.cls = d.cls & d.cls != P & !left(d.src, m) then
            error "TLP passed an earlier TLP of its class";
          end;
        end;
      end;
    end;
  else
    -- a UR completion is ordered as if received on the flushed port
    f := tlp[d.src][d.seq].egress;
    for m: seq_t do
      if m < tlp[d.src][d.seq].after then
        a := tlp[f][m];
        if a.egress = e & !left(f, m) then
          if a.cls = P & !d.ro then
            error "UR completion passed an earlier posted TLP";
          end;
          if a.cls = CPL then
            error "UR completion passed an earlier completion";
          end;
        end;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Flush of one TLP
-- -----------------------------------------------------------------------------
procedure flush_one(f: port_t; d: desc_t; cut: boolean);
var u: desc_t;
begin
  if d.ur then
    if tlp[d.src][d.seq].status != UR_QUEUED & tlp[d.src][d.seq].status != UR_IN_FLIGHT then
      error "flush of a UR completion in an unexpected state";
    end;
    tlp[d.src][d.seq].status := ANSWER_DROPPED;
    return_credit(d);
    return;
  end;

  if cut then
    if tlp[d.src][d.seq].status != IN_FLIGHT then
      error "cut TLP not in flight";
    end;
  else
    if tlp[d.src][d.seq].status != QUEUED then
      error "flushed TLP not queued";
    end;
  end;

  switch d.cls
  case P:
    -- a cut TLP left the list at launch and is already in p_deq
    if !cut then
      p_deq[f][d.src] := (p_deq[f][d.src] + 1) % STAMP_MOD;
    end;
    posted_drop := posted_drop + 1;
    tlp[d.src][d.seq].status := DROPPED;
    return_credit(d);

  case NP:
    u.src       := d.src;
    u.seq       := d.seq;
    u.ur        := true;
    u.cls       := CPL;
    u.ro        := d.ro;
    u.stamp_src := f;
    u.stamp     := p_enq[d.src][f];
    u.ret_src   := d.src;
    u.ret_cls   := NP;
    tlp[d.src][d.seq].status := UR_QUEUED;
    tlp[d.src][d.seq].after  := sent[f];
    push(d.src, CPL, u);

  case CPL:
    tlp[d.src][d.seq].status := DROPPED;
    return_credit(d);
  end;
end;

-- -----------------------------------------------------------------------------
-- Sources
-- -----------------------------------------------------------------------------
procedure enqueue(s: port_t; n: seq_t; e: port_t; c: cls_t; ro: boolean);
var d: desc_t;
begin
  d.src       := s;
  d.seq       := n;
  d.ur        := false;
  d.cls       := c;
  d.ro        := ro;
  d.stamp_src := s;
  d.stamp     := p_enq[e][s];
  d.ret_src   := s;
  d.ret_cls   := c;
  push(e, c, d);

  if c = P then
    p_enq[e][s] := (p_enq[e][s] + 1) % STAMP_MOD;
  end;

  tlp[s][n].status := QUEUED;
  tlp[s][n].egress := e;
  tlp[s][n].cls    := c;
  tlp[s][n].ro     := ro;
end;

ruleset s: port_t; e: port_t; c: cls_t; ro: boolean do
  rule "enqueue"
    sent[s] < TLPS & link[s] = UP & src_credits[s][c] > 0 & (c = CPL | !ro)
  ==>
  begin
    enqueue(s, sent[s], e, c, ro);
    sent[s] := sent[s] + 1;
    src_credits[s][c] := src_credits[s][c] - 1;
  end;
end;

-- A TLP received whole before link-down still leaves the ingress pipeline.
ruleset s: port_t do
  rule "decode enqueue"
    decode[s].valid
  ==>
  begin
    enqueue(s, sent[s] - 1, decode[s].e, decode[s].c, decode[s].ro);
    decode[s].valid := false;
    undefine decode[s].e;
    undefine decode[s].c;
    undefine decode[s].ro;
  end;
end;

-- -----------------------------------------------------------------------------
-- Egress launch and end beat
-- -----------------------------------------------------------------------------
ruleset e: port_t; c: cls_t do
  rule "launch"
    link[e] = UP & !busy[e] & lists[e][c].fill > 0 & partner[e][c] > 0 & eligible(e, c)
  ==>
  var d: desc_t;
  begin
    d := head(e, c);
    pop(e, c);
    if c = P then
      p_deq[e][d.src] := (p_deq[e][d.src] + 1) % STAMP_MOD;
    end;
    partner[e][c] := partner[e][c] - 1;

    if d.ur then
      if tlp[d.src][d.seq].status != UR_QUEUED then
        error "launch of a UR completion in an unexpected state";
      end;
      tlp[d.src][d.seq].status := UR_IN_FLIGHT;
    else
      if tlp[d.src][d.seq].status != QUEUED then
        error "launch of a TLP that is not queued";
      end;
      tlp[d.src][d.seq].status := IN_FLIGHT;
    end;

    busy[e]   := true;
    flight[e] := d;
  end;
end;

ruleset e: port_t do
  rule "end beat"
    link[e] = UP & busy[e]
  ==>
  var d: desc_t;
  begin
    d := flight[e];
    check_order(e, d);

    if d.ur then
      if tlp[d.src][d.seq].status != UR_IN_FLIGHT then
        error "UR completion delivered twice";
      end;
      tlp[d.src][d.seq].status := ANSWERED;
    else
      if tlp[d.src][d.seq].status != IN_FLIGHT then
        error "TLP delivered twice";
      end;
      tlp[d.src][d.seq].status := DELIVERED;
    end;
    return_credit(d);

    busy[e] := false;
    undefine flight[e];
  end;
end;

-- -----------------------------------------------------------------------------
-- Link partner
-- -----------------------------------------------------------------------------
ruleset e: port_t; c: cls_t do
  rule "partner UpdateFC"
    link[e] = UP & partner[e][c] < PARTNER_CREDITS
  ==>
  begin
    partner[e][c] := partner[e][c] + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Link-down and flush
-- -----------------------------------------------------------------------------
ruleset f: port_t do
  rule "link down"
    link[f] = UP & flushes > 0
  ==>
  begin
    link[f] := FLUSHING;
    flushes := flushes - 1;
    for c: cls_t do
      partner[f][c] := 0;
    end;
  end;
end;

ruleset f: port_t; e: port_t; c: cls_t; ro: boolean do
  rule "link down, one TLP in decode"
    link[f] = UP & flushes > 0
    & sent[f] < TLPS & src_credits[f][c] > 0 & (c = CPL | !ro)
  ==>
  begin
    link[f] := FLUSHING;
    flushes := flushes - 1;
    for k: cls_t do
      partner[f][k] := 0;
    end;
    decode[f].valid := true;
    decode[f].e     := e;
    decode[f].c     := c;
    decode[f].ro    := ro;
    tlp[f][sent[f]].status := DECODING;
    tlp[f][sent[f]].egress := e;
    tlp[f][sent[f]].cls    := c;
    tlp[f][sent[f]].ro     := ro;
    sent[f] := sent[f] + 1;
    src_credits[f][c] := src_credits[f][c] - 1;
  end;
end;

ruleset f: port_t do
  rule "flush cut TLP"
    link[f] = FLUSHING & !decode[f].valid & busy[f]
  ==>
  begin
    flush_one(f, flight[f], true);
    busy[f] := false;
    undefine flight[f];
  end;

  rule "link up"
    link[f] = FLUSHING & !decode[f].valid & !busy[f]
    & lists[f][P].fill = 0 & lists[f][NP].fill = 0 & lists[f][CPL].fill = 0
  ==>
  begin
    link[f] := UP;
    for c: cls_t do
      partner[f][c] := PARTNER_CREDITS;
    end;
  end;
end;

ruleset f: port_t; c: cls_t do
  rule "flush head"
    link[f] = FLUSHING & !decode[f].valid & lists[f][c].fill > 0
  ==>
  var d: desc_t;
  begin
    d := head(f, c);
    pop(f, c);
    flush_one(f, d, false);
  end;
end;

-- -----------------------------------------------------------------------------
-- End of run
-- -----------------------------------------------------------------------------
rule "idle"
  quiescent() & forall s: port_t do sent[s] = TLPS end
==>
begin
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate
begin
  for e: port_t do
    for c: cls_t do
      lists[e][c].fill := 0;
      undefine lists[e][c].entry;
      partner[e][c] := PARTNER_CREDITS;
      src_credits[e][c] := advertised(c);
    end;
    for s: port_t do
      p_enq[e][s] := STAMP_MOD - 1;
      p_deq[e][s] := STAMP_MOD - 1;
    end;
    busy[e] := false;
    undefine flight[e];
    decode[e].valid := false;
    undefine decode[e].e;
    undefine decode[e].c;
    undefine decode[e].ro;
    link[e] := UP;
    sent[e] := 0;
    for n: seq_t do
      undefine tlp[e][n];
    end;
  end;
  flushes     := FLUSHES;
  posted_drop := 0;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "no credit overdrawn at a partner"
  forall e: port_t do forall c: cls_t do
    partner[e][c] >= 0
  end end;

invariant "stamp counters bounded by the lists"
  forall e: port_t do forall s: port_t do
    (p_enq[e][s] + STAMP_MOD - p_deq[e][s]) % STAMP_MOD <= lists[e][P].fill
  end end;

invariant "every TLP in exactly one place"
  forall s: port_t do forall n: seq_t do
    n < sent[s] ->
      ((tlp[s][n].status = QUEUED | tlp[s][n].status = UR_QUEUED)
        = exists e: port_t do exists c: cls_t do exists i: slot_t do
            i < lists[e][c].fill & lists[e][c].entry[i].src = s & lists[e][c].entry[i].seq = n
          end end end)
      & ((tlp[s][n].status = IN_FLIGHT | tlp[s][n].status = UR_IN_FLIGHT)
        = exists e: port_t do busy[e] & flight[e].src = s & flight[e].seq = n end)
  end end;

invariant "source credits match TLPs held"
  forall s: port_t do forall c: cls_t do
    advertised(c) - src_credits[s][c] = held(s, c)
  end end;

invariant "posted drops counted"
  posted_drop = posted_dropped();

invariant "quiescent means every TLP finished"
  quiescent() ->
    forall s: port_t do
      (forall n: seq_t do
         n < sent[s] ->
           (tlp[s][n].cls = NP
             -> (tlp[s][n].status = DELIVERED
                 | tlp[s][n].status = ANSWERED | tlp[s][n].status = ANSWER_DROPPED))
           & (tlp[s][n].cls != NP
             -> (tlp[s][n].status = DELIVERED | tlp[s][n].status = DROPPED))
       end)
      & (forall c: cls_t do src_credits[s][c] = advertised(c) end)
      & (forall e: port_t do p_enq[e][s] = p_deq[e][s] end)
    end;
