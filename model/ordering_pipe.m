-- =============================================================================
-- ordering_pipe.m : list heads, descriptor bank and launch, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  SOURCES         : 2;
  TLPS            : 2;     -- TLPs each source enqueues in one run
  CELLS           : 3;     -- head cells, all in one descriptor bank
  PARTNER_CREDITS : 1;     -- header credits of the partner per class
  STAMP_MOD       : 4;
  GHOST_DEPTH     : 6;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  src_t    : 0..SOURCES-1;
  seq_t    : 0..TLPS-1;
  count_t  : 0..TLPS;
  cell_t   : 0..CELLS-1;
  stamp_t  : 0..STAMP_MOD-1;
  credit_t : 0..PARTNER_CREDITS;
  slot_t   : 0..GHOST_DEPTH-1;
  fill_t   : 0..GHOST_DEPTH;
  cls_t    : enum { P, NP, CPL };

  -- request inputs and launch choice, NONE when idle
  pick_t   : enum { NONE, PICK_P, PICK_NP, PICK_CPL, PICK_CPL_RO };

  status_t : enum { WAITING, QUEUED, LAUNCHED };

  desc_t : record
    src   : src_t;
    seq   : seq_t;
    cell  : cell_t;
    stamp : stamp_t;
    ro    : boolean;
  end;

  list_t : record
    valid   : boolean;     -- head flops hold a descriptor
    head    : desc_t;
    loading : boolean;     -- next descriptor read last cycle
    load    : desc_t;      -- descriptor RAM read data
    tail    : cell_t;
  end;

  request_t : record
    valid : boolean;
    cls   : cls_t;
    ro    : boolean;
    cell  : cell_t;
  end;

  ghost_t : record
    fill  : fill_t;
    entry : array [slot_t] of desc_t;
  end;

  tlp_t : record
    status : status_t;
    cls    : cls_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  lists    : array [cls_t] of list_t;
  ram      : array [cell_t] of desc_t;
  request  : array [src_t] of request_t;
  sent     : array [src_t] of count_t;
  p_enq    : array [src_t] of stamp_t;
  p_deq    : array [src_t] of stamp_t;
  credits  : array [cls_t] of credit_t;
  owner    : array [cell_t] of boolean;    -- cell holds a live TLP
  freeing  : boolean;                      -- head cell freed at the end of this cycle
  free_at  : cell_t;
  ghost    : array [cls_t] of ghost_t;     -- reference order of each list
  tlp      : array [src_t] of array [seq_t] of tlp_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function cls_of(p: pick_t): cls_t;
begin
  switch p
  case PICK_P:
    return P;
  case PICK_NP:
    return NP;
  else
    return CPL;
  end;
end;

function free_cell_exists(): boolean;
begin
  return exists c: cell_t do !owner[c] end;
end;

function lowest_free_cell(): cell_t;
begin
  for c: cell_t do
    if !owner[c] then
      return c;
    end;
  end;
  error "no free cell";
end;

function stamp_reached(d: desc_t): boolean;
var behind: stamp_t; queued: stamp_t;
begin
  behind := (p_enq[d.src] + STAMP_MOD - d.stamp) % STAMP_MOD;
  queued := (p_enq[d.src] + STAMP_MOD - p_deq[d.src]) % STAMP_MOD;
  return behind >= queued;
end;

function eligible(c: cls_t): boolean;
begin
  return c = P | (c = CPL & lists[c].head.ro) | stamp_reached(lists[c].head);
end;

function earlier_posted_left(d: desc_t): boolean;
begin
  for m: seq_t do
    if m < d.seq & tlp[d.src][m].cls = P & tlp[d.src][m].status != LAUNCHED then
      return false;
    end;
  end;
  return true;
end;

procedure ghost_push(c: cls_t; d: desc_t);
begin
  if ghost[c].fill = GHOST_DEPTH then
    error "reference list full";
  end;
  ghost[c].entry[ghost[c].fill] := d;
  ghost[c].fill := ghost[c].fill + 1;
end;

procedure ghost_pop(c: cls_t);
begin
  for i: slot_t do
    if i + 1 < ghost[c].fill then
      ghost[c].entry[i] := ghost[c].entry[i + 1];
    end;
  end;
  ghost[c].fill := ghost[c].fill - 1;
  undefine ghost[c].entry[ghost[c].fill];
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Every input of the cycle is a rule parameter: a new request per source, the
-- winner of a list both sources want, the list whose RAM write goes first, the
-- egress launch and a partner UpdateFC.
ruleset new0: pick_t; new1: pick_t; winner: src_t; first: cls_t; launch: pick_t; update: pick_t do
  rule "cycle"
    (new0 = NONE | (!request[0].valid & sent[0] < TLPS))
    & (new1 = NONE | (!request[1].valid & sent[1] < TLPS))
    & (new0 = NONE | new1 = NONE | (exists a: cell_t do exists b: cell_t do
         a != b & !owner[a] & !owner[b] end end))
    & (new0 = NONE | free_cell_exists())
    & (new1 = NONE | free_cell_exists())
    & (launch = NONE | (lists[cls_of(launch)].valid & eligible(cls_of(launch))
                        & credits[cls_of(launch)] > 0))
    & (update = NONE | credits[cls_of(update)] < PARTNER_CREDITS)
  ==>
  var
    req       : array [src_t] of request_t;
    bank_busy : boolean;
    empty     : array [cls_t] of boolean;
    granted   : array [src_t] of boolean;
    nxt       : array [cls_t] of list_t;
    want      : array [cls_t] of boolean;
    pick      : src_t;
    lc        : cls_t;
    d         : desc_t;
    p_enq_nxt : array [src_t] of stamp_t;
    p_deq_nxt : array [src_t] of stamp_t;
    cred_nxt  : array [cls_t] of credit_t;
    ram_write : boolean;
    ram_addr  : cell_t;
    ram_data  : desc_t;
    c         : cls_t;
  begin
    -- requests raised this cycle take the lowest free cells
    req := request;
    if new0 != NONE then
      req[0].valid := true;
      req[0].cls   := cls_of(new0);
      req[0].ro    := new0 = PICK_CPL_RO;
      req[0].cell  := lowest_free_cell();
      owner[req[0].cell] := true;
    end;
    if new1 != NONE then
      req[1].valid := true;
      req[1].cls   := cls_of(new1);
      req[1].ro    := new1 = PICK_CPL_RO;
      req[1].cell  := lowest_free_cell();
      owner[req[1].cell] := true;
    end;

    nxt       := lists;
    p_enq_nxt := p_enq;
    p_deq_nxt := p_deq;
    cred_nxt  := credits;
    bank_busy := false;
    ram_write := false;
    undefine ram_addr;
    undefine ram_data;
    for s: src_t do
      granted[s] := false;
    end;

    -- head load from last cycle's read
    for k: cls_t do
      if lists[k].loading then
        if isundefined(lists[k].load.src) then
          error "stale descriptor loaded";
        end;
        if ghost[k].fill = 0 | ghost[k].entry[0] != lists[k].load then
          error "loaded descriptor is not the next in order";
        end;
        nxt[k].valid   := true;
        nxt[k].head    := lists[k].load;
        nxt[k].loading := false;
        undefine nxt[k].load;
      end;
    end;

    -- launch and dequeue
    for k: cls_t do
      empty[k] := !lists[k].valid & !lists[k].loading;
    end;

    if launch != NONE then
      lc := cls_of(launch);
      d  := lists[lc].head;

      if ghost[lc].fill = 0 | ghost[lc].entry[0] != d then
        error "launch out of order";
      end;
      if tlp[d.src][d.seq].status != QUEUED then
        error "descriptor launched twice";
      end;
      if !owner[d.cell] then
        error "launch of a freed head cell";
      end;
      if lc != P & !d.ro & !earlier_posted_left(d) then
        error "TLP passed an earlier posted TLP";
      end;
      if credits[lc] = 0 then
        error "partner credit overdrawn";
      end;

      tlp[d.src][d.seq].status := LAUNCHED;
      ghost_pop(lc);
      cred_nxt[lc] := cred_nxt[lc] - 1;
      if lc = P then
        p_deq_nxt[d.src] := (p_deq[d.src] + 1) % STAMP_MOD;
      end;

      nxt[lc].valid := false;
      undefine nxt[lc].head;
      if d.cell != lists[lc].tail then
        -- next descriptor sits in the launched head's slot
        bank_busy        := true;
        nxt[lc].loading  := true;
        nxt[lc].load     := ram[d.cell];
      else
        empty[lc] := true;
      end;
    end;

    -- enqueue, one per list, bypass to an empty list
    for k: cls_t do
      want[k] := exists s: src_t do req[s].valid & req[s].cls = k end;
    end;

    for i: 0..2 do
      -- the first list's write, then the others in class order
      if i = 0 then
        c := first;
      elsif i = 1 then
        c := (first = P) ? NP : P;
      else
        c := (first = CPL) ? NP : CPL;
      end;
      if want[c] then
        if req[0].valid & req[0].cls = c & req[1].valid & req[1].cls = c then
          pick := winner;
        elsif req[0].valid & req[0].cls = c then
          pick := 0;
        else
          pick := 1;
        end;

        d.src  := pick;
        d.seq  := sent[pick];
        d.cell := req[pick].cell;
        d.ro   := req[pick].ro;
        if c != P then
          d.stamp := p_enq[pick];
        else
          undefine d.stamp;
        end;

        if empty[c] then
          nxt[c].valid := true;
          nxt[c].head  := d;
          nxt[c].tail  := d.cell;
          granted[pick] := true;
        elsif !bank_busy then
          bank_busy := true;
          ram_write := true;
          ram_addr  := lists[c].tail;
          ram_data  := d;
          nxt[c].tail := d.cell;
          granted[pick] := true;
        end;

        if granted[pick] then
          ghost_push(c, d);
          tlp[pick][sent[pick]].status := QUEUED;
          tlp[pick][sent[pick]].cls    := c;
          sent[pick] := sent[pick] + 1;
          if c = P then
            p_enq_nxt[pick] := (p_enq[pick] + 1) % STAMP_MOD;
          end;
        end;
      end;
    end;

    if ram_write then
      ram[ram_addr] := ram_data;
    end;

    for s: src_t do
      if granted[s] then
        req[s].valid := false;
        undefine req[s].cls;
        undefine req[s].ro;
        undefine req[s].cell;
      end;
    end;

    -- partner credits, a consumption shows next cycle
    if update != NONE then
      cred_nxt[cls_of(update)] := cred_nxt[cls_of(update)] + 1;
    end;

    -- head cell free, one cycle after launch
    if freeing then
      owner[free_at] := false;
      undefine ram[free_at];
    end;
    freeing := launch != NONE;
    if launch != NONE then
      free_at := lists[cls_of(launch)].head.cell;
    else
      undefine free_at;
    end;

    -- register update
    for k: cls_t do
      if !nxt[k].valid & !nxt[k].loading then
        undefine nxt[k].tail;
      end;
    end;
    lists   := nxt;
    request := req;
    p_enq   := p_enq_nxt;
    p_deq   := p_deq_nxt;
    credits := cred_nxt;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate
begin
  for k: cls_t do
    lists[k].valid   := false;
    lists[k].loading := false;
    undefine lists[k].head;
    undefine lists[k].load;
    undefine lists[k].tail;
    ghost[k].fill := 0;
    undefine ghost[k].entry;
    credits[k] := PARTNER_CREDITS;
  end;
  for c: cell_t do
    owner[c] := false;
    undefine ram[c];
  end;
  for s: src_t do
    request[s].valid := false;
    undefine request[s].cls;
    undefine request[s].ro;
    undefine request[s].cell;
    sent[s]  := 0;
    p_enq[s] := STAMP_MOD - 1;
    p_deq[s] := STAMP_MOD - 1;
    for n: seq_t do
      undefine tlp[s][n];
    end;
  end;
  freeing := false;
  undefine free_at;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "no descriptor stranded"
  forall k: cls_t do
    (ghost[k].fill = 0) = (!lists[k].valid & !lists[k].loading)
  end;

invariant "head flops hold the oldest descriptor"
  forall k: cls_t do
    lists[k].valid -> (ghost[k].fill > 0 & lists[k].head = ghost[k].entry[0])
  end;

invariant "tail is the newest descriptor"
  forall k: cls_t do
    ghost[k].fill > 0 -> lists[k].tail = ghost[k].entry[ghost[k].fill - 1].cell
  end;

invariant "RAM links each descriptor to its successor"
  forall k: cls_t do forall i: slot_t do
    i + 1 < ghost[k].fill
      -> ram[ghost[k].entry[i].cell] = ghost[k].entry[i + 1]
  end end;

invariant "head blocked only by earlier posted"
  forall k: cls_t do
    (lists[k].valid & (earlier_posted_left(lists[k].head) | (k = CPL & lists[k].head.ro)))
      -> eligible(k)
  end;

invariant "one list per cell"
  forall k: cls_t do forall i: slot_t do
    i < ghost[k].fill -> owner[ghost[k].entry[i].cell]
  end end;
