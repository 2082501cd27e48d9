-- =============================================================================
-- ordering_pipe.m : queue enqueue, next-head reads and launch, per cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  SOURCES         : 2;     -- enqueuers
  TLPS            : 3;     -- TLPs source 1 enqueues in one run, source 0 one fewer
  CELLS           : 4;     -- head cells, all in one descriptor bank
  LISTS           : 3;
  STAMP_MOD       : 4;
  WAIT_LIMIT      : 6;     -- cycles a request or a read may wait

  P   : 0;
  NP  : 1;
  CPL : 2;

-- -----------------------------------------------------------------------------
-- Types
-- -----------------------------------------------------------------------------
type
  src_t    : 0..SOURCES-1;
  seq_t    : 0..TLPS-1;
  count_t  : 0..TLPS;
  cell_t   : 0..CELLS-1;
  list_t   : 0..LISTS-1;
  stamp_t  : 0..STAMP_MOD-1;
  slot_t   : 0..CELLS-1;
  fill_t   : 0..CELLS;
  wait_t   : 0..WAIT_LIMIT;

  -- request inputs and launch, NONE when idle
  pick_t   : enum { NONE, PICK_P, PICK_NP, PICK_CPL, PICK_CPL_RO };

  status_t : enum { QUEUED, LAUNCHED };

  desc_t : record
    src   : src_t;
    seq   : seq_t;
    cell  : cell_t;
    stamp : stamp_t;
    ro    : boolean;
  end;

  -- head flops and read request of one list
  list_r : record
    valid  : boolean;
    head   : desc_t;       -- kept after a dequeue as the read address
    elig   : boolean;
    single : boolean;      -- head cell is the tail cell
    fetch  : boolean;      -- next head on its way
    pend   : boolean;      -- read request not yet issued
    wait   : wait_t;
    tail   : cell_t;
  end;

  request_t : record
    valid : boolean;
    cls   : list_t;
    ro    : boolean;
    cell  : cell_t;
    wait  : wait_t;
  end;

  ghost_t : record
    fill  : fill_t;
    entry : array [slot_t] of desc_t;
  end;

  tlp_t : record
    status : status_t;
    cls    : list_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  lists     : array [list_t] of list_r;
  ram       : array [cell_t] of desc_t;
  request   : array [src_t] of request_t;

  -- enqueue round robin
  enq_ptr   : src_t;
  held      : boolean;                     -- chosen enqueuer not taken last cycle
  blocker   : array [list_t] of boolean;   -- reads the held enqueue's write waits for
  starve    : boolean;                     -- no read issued this cycle

  -- read in flight, macro output valid this cycle
  rd_ptr    : list_t;
  rd_valid  : boolean;
  rd_list   : list_t;
  rd_data   : desc_t;

  -- read data registered, applied this cycle
  rdata_valid  : boolean;
  rdata_list   : list_t;
  rdata        : desc_t;
  rdata_enq    : stamp_t;
  rdata_deq    : stamp_t;
  rdata_left   : boolean;
  rdata_single : boolean;

  sent      : array [src_t] of count_t;
  p_enq     : array [src_t] of stamp_t;
  p_deq     : array [src_t] of stamp_t;
  owner     : array [cell_t] of boolean;   -- cell holds a live TLP
  freeing   : boolean;                     -- launched head cell freed this cycle
  free_at   : cell_t;
  ghost     : array [list_t] of ghost_t;   -- reference order of each list
  tlp       : array [src_t] of array [seq_t] of tlp_t;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
function list_of(p: pick_t): list_t;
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

function free_cells(): fill_t;
var n: fill_t;
begin
  n := 0;
  for c: cell_t do
    if !owner[c] then
      n := n + 1;
    end;
  end;
  return n;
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

function earlier_posted_left(d: desc_t): boolean;
begin
  for m: seq_t do
    if m < d.seq & !isundefined(tlp[d.src][m].cls) & tlp[d.src][m].cls = P
       & tlp[d.src][m].status != LAUNCHED then
      return false;
    end;
  end;
  return true;
end;

-- reached once P_deq is no further behind the stamp than P_enq is
function reached(enq: stamp_t; deq: stamp_t; stamp: stamp_t): boolean;
begin
  return (deq + STAMP_MOD - stamp) % STAMP_MOD <= (enq + STAMP_MOD - stamp) % STAMP_MOD;
end;

function head_eligible(k: list_t): boolean;
begin
  return lists[k].valid & (k = P | lists[k].elig);
end;

procedure ghost_push(k: list_t; d: desc_t);
begin
  if ghost[k].fill = CELLS then
    error "reference list full";
  end;
  ghost[k].entry[ghost[k].fill] := d;
  ghost[k].fill := ghost[k].fill + 1;
end;

procedure ghost_pop(k: list_t);
begin
  for i: slot_t do
    if i + 1 < ghost[k].fill then
      ghost[k].entry[i] := ghost[k].entry[i + 1];
    end;
  end;
  ghost[k].fill := ghost[k].fill - 1;
  undefine ghost[k].entry[ghost[k].fill];
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- The inputs of the cycle are the rule parameters: a new request per source
-- and the egress launch (i_deq), any eligible head. Everything else follows
-- from the registered state.
ruleset new0: pick_t; new1: pick_t; launch: pick_t do
  rule "cycle"
    (new0 = NONE | (!request[0].valid & sent[0] < TLPS - 1))
    & (new1 = NONE | (!request[1].valid & sent[1] < TLPS))
    & ((new0 = NONE ? 0 : 1) + (new1 = NONE ? 0 : 1) <= free_cells())
    & launch != PICK_CPL_RO
    & (launch = NONE | head_eligible(list_of(launch)))
  ==>
  var
    req          : array [src_t] of request_t;
    nxt          : array [list_t] of list_r;
    deq          : array [list_t] of boolean;
    empty        : array [list_t] of boolean;
    fetch_start  : array [list_t] of boolean;
    blockers     : array [list_t] of boolean;
    grant        : array [list_t] of boolean;
    hit_enq      : boolean;
    hit_rd       : boolean;
    load         : boolean;
    posted_deq   : boolean;
    posted_src   : src_t;
    posted_after : stamp_t;
    lc           : list_t;
    d            : desc_t;
    enq_valid    : boolean;
    enq_first    : boolean;
    pick         : src_t;
    enq_list     : list_t;
    enq_empty    : boolean;
    enq_bypass   : boolean;
    enq_blocked  : boolean;
    take         : boolean;
    ram_write    : boolean;
    enq_out      : desc_t;
    enq_elig     : boolean;
    any_pend     : boolean;
    rd_pick      : list_t;
    rd_issue     : boolean;
    starve_nxt   : boolean;
    sel_src      : src_t;
    sel_enq      : stamp_t;
    sel_deq      : stamp_t;
    sel_leaves   : boolean;
    rd_elig      : boolean;
    load_desc    : desc_t;
    load_elig    : boolean;
    k            : list_t;
    p_enq_nxt    : array [src_t] of stamp_t;
    p_deq_nxt    : array [src_t] of stamp_t;
  begin
    -- new requests take the lowest free cells
    req := request;
    if new0 != NONE then
      req[0].valid := true;
      req[0].cls   := list_of(new0);
      req[0].ro    := new0 = PICK_CPL_RO;
      req[0].cell  := lowest_free_cell();
      req[0].wait  := 0;
      owner[req[0].cell] := true;
    end;
    if new1 != NONE then
      req[1].valid := true;
      req[1].cls   := list_of(new1);
      req[1].ro    := new1 = PICK_CPL_RO;
      req[1].cell  := lowest_free_cell();
      req[1].wait  := 0;
      owner[req[1].cell] := true;
    end;

    nxt       := lists;
    p_enq_nxt := p_enq;
    p_deq_nxt := p_deq;

    -- dequeue input and list state
    for l: list_t do
      deq[l]         := launch != NONE & list_of(launch) = l;
      empty[l]       := !lists[l].valid & !lists[l].fetch;
      fetch_start[l] := deq[l] & !lists[l].single;
    end;

    posted_deq := deq[P];
    if posted_deq then
      posted_src   := lists[P].head.src;
      posted_after := (lists[P].head.stamp + 1) % STAMP_MOD;
    else
      undefine posted_src;
      undefine posted_after;
    end;

    -- launch checks
    if launch != NONE then
      lc := list_of(launch);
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
      if lc != P & !(lc = CPL & d.ro) & !earlier_posted_left(d) then
        error "TLP passed an earlier posted TLP";
      end;
      tlp[d.src][d.seq].status := LAUNCHED;
      ghost_pop(lc);
    end;

    -- enqueue choice, the lowest request at or after the pointer
    enq_valid := req[0].valid | req[1].valid;
    enq_first := !held;
    if enq_valid then
      pick     := req[enq_ptr].valid ? enq_ptr : (enq_ptr + 1) % SOURCES;
      enq_list := req[pick].cls;
    else
      undefine pick;
      undefine enq_list;
    end;

    -- read choice, the lowest request at or after the pointer
    any_pend := false;
    undefine rd_pick;
    for i: list_t do
      k := (rd_ptr + i) % LISTS;
      if !any_pend & lists[k].pend then
        any_pend := true;
        rd_pick  := k;
      end;
    end;

    -- posted counts of the read in flight, else of the enqueue
    if rd_valid then
      sel_src := rd_data.src;
    elsif enq_valid then
      sel_src := pick;
    else
      undefine sel_src;
    end;
    if rd_valid | enq_valid then
      sel_enq    := p_enq[sel_src];
      sel_deq    := p_deq[sel_src];
      sel_leaves := posted_deq & posted_src = sel_src
                    & posted_after = (rd_valid ? rd_data.stamp : sel_enq);
    else
      undefine sel_enq;
      undefine sel_deq;
      sel_leaves := false;
    end;

    -- enqueue taken or held
    for l: list_t do
      blockers[l] := enq_first ? lists[l].pend : blocker[l];
    end;
    take      := false;
    ram_write := false;
    if enq_valid then
      enq_empty   := empty[enq_list];
      enq_bypass  := enq_empty | (lists[enq_list].valid & lists[enq_list].single);
      enq_blocked := (exists l: list_t do blockers[l] end) & !enq_empty;
      take        := !rd_valid & !(enq_bypass & rdata_valid) & !enq_blocked;
      ram_write   := take & !enq_empty;

      enq_out.src   := pick;
      enq_out.seq   := sent[pick];
      enq_out.cell  := req[pick].cell;
      enq_out.stamp := sel_enq;
      enq_out.ro    := req[pick].ro;
      enq_elig := enq_list = P | (enq_list = CPL & enq_out.ro) | sel_deq = sel_enq | sel_leaves;
    else
      enq_blocked := false;
      enq_bypass  := false;
    end;

    -- reads skip the cycle after an enqueue waited for one
    starve_nxt := enq_valid & !enq_blocked & (rd_valid | (enq_bypass & rdata_valid));
    rd_issue := any_pend & !starve & !ram_write;
    for l: list_t do
      grant[l] := rd_issue & rd_pick = l;
    end;

    -- read head applied from the registered data
    if rdata_valid then
      if ghost[rdata_list].fill = 0 | ghost[rdata_list].entry[0] != rdata then
        error "loaded descriptor is not the next in order";
      end;
      rd_elig := rdata_list = P | (rdata_list = CPL & rdata.ro)
                 | reached(rdata_enq, rdata_deq, rdata.stamp) | rdata_left
                 | (posted_deq & posted_src = rdata.src & posted_after = rdata.stamp);
      load_desc := rdata;
      load_elig := rd_elig;
    elsif take then
      load_desc := enq_out;
      load_elig := enq_elig;
    else
      undefine load_desc;
      load_elig := false;
    end;

    -- heads, eligibility, read requests and tails
    for l: list_t do
      hit_enq := take & enq_list = l;
      hit_rd  := rdata_valid & rdata_list = l;
      load    := hit_rd | (hit_enq & (empty[l] | (lists[l].valid & lists[l].single & deq[l])));

      if load & ((lists[l].valid & !deq[l]) | lists[l].pend) then
        error "head loaded over a live head or before its read";
      end;
      if hit_rd & (!lists[l].fetch | lists[l].pend) then
        error "read head applied to a list not reading";
      end;

      nxt[l].valid := load | (lists[l].valid & !deq[l]);

      if load then
        nxt[l].head := load_desc;
        nxt[l].elig := load_elig;
      elsif nxt[l].valid & l != P & posted_deq & lists[l].head.src = posted_src
            & lists[l].head.stamp = posted_after then
        nxt[l].elig := true;
      end;

      if hit_enq then
        nxt[l].single := empty[l] | (lists[l].valid & lists[l].single & deq[l]);
      elsif hit_rd then
        nxt[l].single := rdata_single;
      end;

      nxt[l].fetch := (lists[l].fetch & !hit_rd) | fetch_start[l];
      nxt[l].pend  := (lists[l].pend & !grant[l]) | fetch_start[l];

      if nxt[l].pend & !fetch_start[l] then
        if lists[l].wait = WAIT_LIMIT - 1 then
          error "read request waited too long";
        end;
        nxt[l].wait := lists[l].wait + 1;
      elsif nxt[l].pend then
        nxt[l].wait := 0;
      else
        undefine nxt[l].wait;
      end;

      if hit_enq then
        nxt[l].tail := enq_out.cell;
      end;
    end;

    -- read pipeline registers
    if rd_valid then
      rdata        := rd_data;
      rdata_list   := rd_list;
      rdata_enq    := sel_enq;
      rdata_deq    := sel_deq;
      rdata_left   := sel_leaves;
      rdata_single := rd_data.cell = lists[rd_list].tail;
    else
      undefine rdata;
      undefine rdata_list;
      undefine rdata_enq;
      undefine rdata_deq;
      undefine rdata_left;
      undefine rdata_single;
    end;
    rdata_valid := rd_valid;
    rd_valid    := rd_issue;
    undefine rd_data;
    undefine rd_list;

    -- descriptor RAM, one port
    if rd_issue then
      if isundefined(ram[lists[rd_pick].head.cell].src) then
        error "read of an unwritten entry";
      end;
      rd_data := ram[lists[rd_pick].head.cell];
      undefine ram[lists[rd_pick].head.cell];
      rd_list := rd_pick;
      rd_ptr  := (rd_pick + 1) % LISTS;
    end;
    if ram_write then
      -- the enqueue behind a single head leaving this cycle also writes the
      -- launched head's entry, which no read names, so the model drops it
      if !(empty[enq_list] | (lists[enq_list].valid & lists[enq_list].single & deq[enq_list])) then
        if !isundefined(ram[lists[enq_list].tail].src) then
          error "entry rewritten before its read";
        end;
        ram[lists[enq_list].tail] := enq_out;
      end;
    end;

    -- enqueue taken
    if take then
      ghost_push(enq_list, enq_out);
      tlp[pick][sent[pick]].status := QUEUED;
      tlp[pick][sent[pick]].cls    := enq_list;
      sent[pick] := sent[pick] + 1;
      if enq_list = P then
        p_enq_nxt[pick] := (sel_enq + 1) % STAMP_MOD;
      end;
      req[pick].valid := false;
      undefine req[pick].cls;
      undefine req[pick].ro;
      undefine req[pick].cell;
      undefine req[pick].wait;
    end;
    for s: src_t do
      if req[s].valid & !(new0 != NONE & s = 0) & !(new1 != NONE & s = 1) then
        if req[s].wait = WAIT_LIMIT - 1 then
          error "enqueue waited too long";
        end;
        req[s].wait := req[s].wait + 1;
      end;
    end;

    -- enqueue round robin, a chosen enqueuer not taken stays chosen
    if take then
      enq_ptr := (pick + 1) % SOURCES;
    elsif enq_valid then
      enq_ptr := pick;
    end;
    held := enq_valid & !take;
    for l: list_t do
      blocker[l] := held & blockers[l] & !grant[l];
    end;
    starve := starve_nxt;

    -- posted departure
    if posted_deq then
      p_deq_nxt[posted_src] := posted_after;
    end;

    -- launched head cell freed in the cycle after the launch
    if freeing then
      owner[free_at] := false;
    end;
    freeing := launch != NONE;
    if launch != NONE then
      free_at := lists[list_of(launch)].head.cell;
    else
      undefine free_at;
    end;

    -- idle fields
    for l: list_t do
      if !nxt[l].valid then
        undefine nxt[l].elig;
        undefine nxt[l].single;
      end;
      if !nxt[l].valid & !nxt[l].pend then
        undefine nxt[l].head;
      end;
      if ghost[l].fill = 0 then
        undefine nxt[l].tail;
      end;
    end;

    lists   := nxt;
    request := req;
    p_enq   := p_enq_nxt;
    p_deq   := p_deq_nxt;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate
begin
  for l: list_t do
    lists[l].valid := false;
    lists[l].fetch := false;
    lists[l].pend  := false;
    undefine lists[l].head;
    undefine lists[l].elig;
    undefine lists[l].single;
    undefine lists[l].wait;
    undefine lists[l].tail;
    blocker[l]     := false;
    ghost[l].fill  := 0;
    undefine ghost[l].entry;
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
    undefine request[s].wait;
    sent[s]  := 0;
    p_enq[s] := STAMP_MOD - 1;
    p_deq[s] := STAMP_MOD - 1;
    for n: seq_t do
      undefine tlp[s][n];
    end;
  end;
  enq_ptr     := 0;
  held        := false;
  starve      := false;
  rd_ptr      := 0;
  rd_valid    := false;
  undefine rd_list;
  undefine rd_data;
  rdata_valid := false;
  undefine rdata_list;
  undefine rdata;
  undefine rdata_enq;
  undefine rdata_deq;
  undefine rdata_left;
  undefine rdata_single;
  freeing     := false;
  undefine free_at;
end;

-- -----------------------------------------------------------------------------
-- Invariants
-- -----------------------------------------------------------------------------
invariant "no descriptor stranded"
  forall k: list_t do
    (ghost[k].fill = 0) = (!lists[k].valid & !lists[k].fetch)
  end;

invariant "head flops hold the oldest descriptor"
  forall k: list_t do
    lists[k].valid -> (ghost[k].fill > 0 & lists[k].head = ghost[k].entry[0])
  end;

invariant "tail is the newest descriptor"
  forall k: list_t do
    ghost[k].fill > 0 -> lists[k].tail = ghost[k].entry[ghost[k].fill - 1].cell
  end;

invariant "single flag matches the fill"
  forall k: list_t do
    lists[k].valid -> (lists[k].single = (ghost[k].fill = 1))
  end;

invariant "RAM links each descriptor to its successor"
  forall k: list_t do forall i: slot_t do
    i + 1 < ghost[k].fill
      -> ram[ghost[k].entry[i].cell] = ghost[k].entry[i + 1]
  end end;

invariant "pending read names the next head"
  forall k: list_t do
    lists[k].pend -> (ghost[k].fill > 0 & ram[lists[k].head.cell] = ghost[k].entry[0])
  end;

invariant "posted head stamp equals P_deq"
  lists[P].valid -> p_deq[lists[P].head.src] = lists[P].head.stamp;

invariant "head blocked only by earlier posted"
  forall k: list_t do
    (lists[k].valid & (earlier_posted_left(lists[k].head) | (k = CPL & lists[k].head.ro)))
      -> head_eligible(k)
  end;

invariant "every queued TLP owns its cell"
  forall k: list_t do forall i: slot_t do
    i < ghost[k].fill -> owner[ghost[k].entry[i].cell]
  end end;
