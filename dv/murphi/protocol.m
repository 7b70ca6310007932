-- Veldt-TLB ordering protocol between the units

const
  SLOTS: 2;
  CTXS: 2;
  PAGES: 1;
  WALKS: 1;
  REQS: 2;
  WAYS: 2;
  EPOCHS: 4;
  RETIRE_AHEAD_MIN: 1;
  GSTAGE: true;
  CHANGES: 1;

  -- Context 0 maps every page with one first-stage leaf, which the array
  -- keeps in 4 KiB pieces. Context 1 has one leaf per page below a table.
  BIG_CTX0: true;
  ADDRESS_FENCE: true;

  -- design rules (model.mk also runs the model with each one cleared)
  KILL_ON_EVICT: true;
  RETRY_NO_SLOT: true;
  FENCE_RESERVED: true;
  QUEUE_DROPS_DESC: true;
  GFLUSH_AT_RETIRE: true;
  AFENCE_BY_LEVEL: true;
  AFENCE_LEAF_LEVEL: true;
  SPLINTER_RETIRE: true;

type
  Slot: 0..SLOTS-1;
  Ctx: 0..CTXS-1;
  Page: 0..PAGES-1;
  Walk: scalarset(WALKS);
  Req: scalarset(REQS);
  Way: 0..WAYS-1;
  Epoch: 0..EPOCHS-1;
  Bit: 0..1;

  SlotState: enum { FREE, LIVE, RETIRED, SWEEPING };
  Lst: enum { LST_HIT, LST_NEW, LST_WAIT, LST_NONE };
  ReqState: enum { R_IDLE, R_PIPE, R_QUEUED, R_WALK };
  WalkState: enum { W_FREE, W_RUN, W_DONE };
  FenceKind: enum { FK_VVMA, FK_VVMA_ALL, FK_GVMA, FK_ADDR };
  Level: 0..1;
  FenceState: enum { F_IDLE, F_RETIRED };
  SweepState: enum { SW_IDLE, SW_RUN };
  Change: enum { CH_NONE, CH_VS, CH_G };

  Translation: record
    vs: Bit;
    g: Bit;
    big: boolean;
  end;

  -- walk start descriptor taken in L1 and L2
  Descriptor: record
    nl_hit: boolean;
    nl_owner: Ctx;
    g_hit: boolean;
    g: Bit;
  end;

  SlotEntry: record
    state: SlotState;
    key: Ctx;
    rsv: boolean;
  end;

  -- lag is the distance from the slot's epoch, modulo EPOCHS
  Request: record
    state: ReqState;
    ctx: Ctx;
    page: Page;
    lst: Lst;
    slot: Slot;
    lag: Epoch;
    hit: boolean;
    tr: Translation;
    desc: Descriptor;
    walk: Walk;
    drain: boolean;
    sweep_old: boolean;
  end;

  WalkEntry: record
    state: WalkState;
    page: Page;
    slot: Slot;
    lag: Epoch;
    ctx: Ctx;
    desc: Descriptor;
    lvl: Level;
    stale: boolean;
    retry: boolean;
    tr: Translation;
    fill: boolean;
    retired: boolean;
  end;

  Entry: record
    valid: boolean;
    page: Page;
    tr: Translation;
    sh: array[Slot] of boolean;
  end;

  NonLeaf: record
    valid: boolean;
    owner: Ctx;
  end;

  GEntry: record
    valid: boolean;
    g: Bit;
  end;

  Fence: record
    state: FenceState;
    kind: FenceKind;
    ctx: Ctx;
    page: Page;
    covers: boolean;
    gflushed: boolean;
  end;

var
  slots: array[Slot] of SlotEntry;
  reqs: array[Req] of Request;
  walks: array[Walk] of WalkEntry;
  arr: array[Way] of Entry;
  nlc: array[Slot] of NonLeaf;
  splinter: array[Slot] of boolean;
  gtlb: GEntry;
  fence: Fence;
  sweep: SweepState;
  pt: array[Ctx] of array[Page] of Bit;
  gpt: Bit;
  chg: Change;
  chg_ctx: Ctx;
  chg_page: Page;
  changes: 0..CHANGES;

-- helpers

function big(c: Ctx): boolean;
begin
  return BIG_CTX0 & c = 0;
end;

-- an address fence covers a first-stage change of its context whose leaf
-- maps the fenced page
function fence_covers_addr(fctx: Ctx; p: Page): boolean;
begin
  return chg = CH_VS & chg_ctx = fctx & (chg_page = p | big(fctx));
end;

function fence_covers_key(kind: FenceKind; fctx: Ctx; key: Ctx): boolean;
begin
  return kind != FK_VVMA | key = fctx;
end;

function fence_covers_change(kind: FenceKind; fctx: Ctx): boolean;
begin
  switch chg
  case CH_VS:
    return (kind = FK_VVMA & fctx = chg_ctx) | kind = FK_VVMA_ALL;
  case CH_G:
    return kind = FK_GVMA;
  else
    return false;
  end;
end;

function reserved(s: Slot): boolean;
begin
  return (slots[s].state = RETIRED | slots[s].state = SWEEPING) & slots[s].rsv;
end;

function live_count(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: Slot do
    if slots[s].state = LIVE then
      n := n + 1;
    end;
  end;
  return n;
end;

function walk_matches(w: Walk; p: Page; s: Slot; e: Epoch): boolean;
begin
  return walks[w].state != W_FREE & !walks[w].stale & walks[w].page = p
         & walks[w].slot = s & walks[w].lag = e;
end;

function queued_match(r: Req; p: Page; s: Slot; e: Epoch): boolean;
begin
  if reqs[r].state != R_QUEUED | isundefined(reqs[r].slot) then
    return false;
  end;
  return reqs[r].page = p & reqs[r].slot = s & reqs[r].lag = e;
end;

function has_waiters(w: Walk): boolean;
begin
  return exists r: Req do reqs[r].state = R_WALK & reqs[r].walk = w end;
end;

function free_walk_exists(): boolean;
begin
  return exists v: Walk do walks[v].state = W_FREE end;
end;

-- requests

procedure clear_request(r: Req);
begin
  reqs[r].state := R_IDLE;
  undefine reqs[r].ctx;
  undefine reqs[r].page;
  undefine reqs[r].lst;
  undefine reqs[r].slot;
  undefine reqs[r].lag;
  undefine reqs[r].hit;
  undefine reqs[r].tr;
  undefine reqs[r].desc;
  undefine reqs[r].walk;
  reqs[r].drain := false;
  reqs[r].sweep_old := false;
end;

procedure answer_ok(r: Req; tr: Translation);
var
  c: Ctx;
  p: Page;
begin
  c := reqs[r].ctx;
  p := reqs[r].page;
  assert tr.vs = pt[c][p] | (chg = CH_VS & chg_ctx = c & (chg_page = p | big(c)))
    "answer carries a first-stage translation that a fence removed";
  assert tr.g = gpt | chg = CH_G
    "answer carries a G-stage translation that a fence removed";
  clear_request(r);
end;

procedure answer_retry(r: Req);
begin
  clear_request(r);
end;

procedure no_desc(var d: Descriptor);
begin
  d.nl_hit := false;
  undefine d.nl_owner;
  d.g_hit := false;
  undefine d.g;
end;

-- walks

procedure start_walk(w: Walk; r: Req);
begin
  assert walks[w].state = W_FREE "walk start on a busy walk";
  walks[w].state := W_RUN;
  walks[w].page := reqs[r].page;
  walks[w].slot := reqs[r].slot;
  walks[w].lag := reqs[r].lag;
  walks[w].ctx := reqs[r].ctx;
  walks[w].desc := reqs[r].desc;
  if reqs[r].desc.nl_hit then
    walks[w].lvl := 0;
  else
    walks[w].lvl := 1;
  end;
  walks[w].stale := false;
  walks[w].retry := false;
  walks[w].fill := false;
  walks[w].retired := false;
end;

procedure try_free(w: Walk);
begin
  if walks[w].state = W_DONE & !walks[w].fill & !has_waiters(w) then
    walks[w].state := W_FREE;
    undefine walks[w].page;
    undefine walks[w].slot;
    undefine walks[w].lag;
    undefine walks[w].ctx;
    undefine walks[w].desc;
    undefine walks[w].lvl;
    undefine walks[w].tr;
    walks[w].stale := false;
    walks[w].retry := false;
    walks[w].fill := false;
    walks[w].retired := false;
  end;
end;

-- slot retirement and kill

procedure check_clean(s: Slot);
begin
  for i: Way do
    assert !(arr[i].valid & arr[i].sh[s]) "slot reused before its column was swept";
  end;
  assert !nlc[s].valid "slot reused with a non-leaf entry of its old context";
  for w: Walk do
    if walks[w].state != W_FREE then
      assert walks[w].slot != s | walks[w].stale | walks[w].lag != 0
        "slot reused while a walk of its old context can still fill";
    end;
  end;
end;

-- The RTL answers the killed requests with RETRY over the following
-- cycles, and nothing else can reach them meanwhile.
procedure kill(s: Slot; by_fence: boolean);
begin
  for r: Req do
    if reqs[r].state != R_IDLE & !isundefined(reqs[r].slot) then
      if reqs[r].slot = s then
        reqs[r].lag := (reqs[r].lag + 1) % EPOCHS;
      end;
    end;
  end;
  for w: Walk do
    if walks[w].state != W_FREE then
      if walks[w].slot = s then
        walks[w].lag := (walks[w].lag + 1) % EPOCHS;
      end;
    end;
  end;
  for r: Req do
    if (reqs[r].state = R_QUEUED | reqs[r].state = R_WALK)
       & !isundefined(reqs[r].slot) then
      if reqs[r].slot = s then
        answer_retry(r);
      end;
    end;
  end;
  for w: Walk do
    if walks[w].state != W_FREE then
      if walks[w].slot = s then
        walks[w].retired := true;
        if by_fence | KILL_ON_EVICT then
          walks[w].stale := true;
          walks[w].fill := false;
        end;
      end;
    end;
    try_free(w);
  end;
  nlc[s].valid := false;
  undefine nlc[s].owner;
  splinter[s] := false;
end;

-- An address fence cancels the walk: its waiters are answered RETRY and it
-- fills nothing.
procedure cancel_walk(w: Walk);
begin
  walks[w].stale := true;
  walks[w].fill := false;
  if walks[w].state = W_DONE then
    walks[w].retry := true;
  end;
  for r: Req do
    if reqs[r].state = R_WALK then
      if reqs[r].walk = w then
        answer_retry(r);
      end;
    end;
  end;
  try_free(w);
end;

procedure retire(s: Slot; by_fence: boolean);
begin
  switch slots[s].state
  case LIVE:
    slots[s].state := RETIRED;
    slots[s].rsv := false;
    undefine slots[s].key;
  case RETIRED, SWEEPING:
    if !slots[s].rsv then
      error "retire of a slot that is neither LIVE nor reserved";
    end;
  else
    error "retire of a FREE slot";
  end;
  kill(s, by_fence);
end;

-- start state

startstate
begin
  for s: Slot do
    slots[s].state := FREE;
    undefine slots[s].key;
    slots[s].rsv := false;
    nlc[s].valid := false;
    undefine nlc[s].owner;
    splinter[s] := false;
  end;
  for r: Req do
    clear_request(r);
  end;
  for w: Walk do
    walks[w].state := W_FREE;
    walks[w].stale := false;
    walks[w].retry := false;
    walks[w].fill := false;
    walks[w].retired := false;
  end;
  for i: Way do
    arr[i].valid := false;
    for s: Slot do
      arr[i].sh[s] := false;
    end;
  end;
  gtlb.valid := false;
  fence.state := F_IDLE;
  fence.covers := false;
  fence.gflushed := false;
  sweep := SW_IDLE;

  -- identical page tables at the start
  for c: Ctx do
    for p: Page do
      pt[c][p] := 0;
    end;
  end;
  gpt := 0;
  chg := CH_NONE;
  changes := 0;
end;

-- L0 to L2: accept, slot lookup, array and walk-cache reads

ruleset r: Req; c: Ctx; p: Page; victim: Slot do
  rule "accept request"
    reqs[r].state = R_IDLE
  ==>
  var
    found: boolean;
    need_evict: boolean;
    s: Slot;
  begin
    found := false;
    need_evict := !(exists t: Slot do
      (slots[t].state = LIVE & slots[t].key = c)
      | (reserved(t) & slots[t].key = c)
      | slots[t].state = FREE
      | ((slots[t].state = RETIRED | slots[t].state = SWEEPING) & !slots[t].rsv) end)
      & (exists t: Slot do slots[t].state = LIVE end);

    -- the victim index only matters for an eviction
    if need_evict & slots[victim].state != LIVE then
      return;
    end;
    if !need_evict & victim != 0 then
      return;
    end;

    reqs[r].state := R_PIPE;
    reqs[r].ctx := c;
    reqs[r].page := p;

    -- LIVE slot
    for t: Slot do
      if !found & slots[t].state = LIVE & slots[t].key = c then
        found := true;
        reqs[r].lst := LST_HIT;
        reqs[r].slot := t;
      end;
    end;

    -- join a reservation
    for t: Slot do
      if !found & reserved(t) & slots[t].key = c then
        found := true;
        reqs[r].lst := LST_WAIT;
        reqs[r].slot := t;
      end;
    end;

    -- lowest FREE slot
    for t: Slot do
      if !found & slots[t].state = FREE then
        found := true;
        check_clean(t);
        slots[t].state := LIVE;
        slots[t].key := c;
        slots[t].rsv := false;
        reqs[r].lst := LST_NEW;
        reqs[r].slot := t;
      end;
    end;

    -- reserve a retired slot
    for t: Slot do
      if !found & (slots[t].state = RETIRED | slots[t].state = SWEEPING)
         & !slots[t].rsv then
        found := true;
        slots[t].rsv := true;
        slots[t].key := c;
        reqs[r].lst := LST_WAIT;
        reqs[r].slot := t;
      end;
    end;

    -- evict a LIVE slot
    if !found & need_evict then
      found := true;
      retire(victim, false);
      slots[victim].rsv := true;
      slots[victim].key := c;
      reqs[r].lst := LST_WAIT;
      reqs[r].slot := victim;
    end;

    reqs[r].hit := false;
    no_desc(reqs[r].desc);
    if !found then
      reqs[r].lst := LST_NONE;
    else
      s := reqs[r].slot;
      reqs[r].lag := 0;

      -- main array, only for a LIVE slot
      if reqs[r].lst = LST_HIT then
        for i: Way do
          if arr[i].valid & arr[i].page = p & arr[i].sh[s] then
            assert !reqs[r].hit "two entries match one page and slot";
            reqs[r].hit := true;
            reqs[r].tr := arr[i].tr;
          end;
        end;
      end;

      -- non-leaf cache, one entry a slot
      if nlc[s].valid then
        reqs[r].desc.nl_hit := true;
        reqs[r].desc.nl_owner := nlc[s].owner;
      end;
    end;

    -- G-stage TLB
    if gtlb.valid then
      reqs[r].desc.g_hit := true;
      reqs[r].desc.g := gtlb.g;
    end;
  end;
end;

-- L3: hit answer, or the miss goes to the front end

function l3_can_start(r: Req): boolean;
var
  s: Slot;
  e: Epoch;
  p: Page;
begin
  if reqs[r].lst = LST_NONE | (reqs[r].lst = LST_HIT & reqs[r].hit) then
    return false;
  end;
  s := reqs[r].slot;
  e := reqs[r].lag;
  p := reqs[r].page;
  return e = 0 & slots[s].state = LIVE & free_walk_exists()
         & !(exists v: Walk do walk_matches(v, p, s, e) end)
         & !(exists q: Req do queued_match(q, p, s, e) end);
end;

ruleset r: Req; w: Walk do
  rule "leave L3"
    reqs[r].state = R_PIPE & (!l3_can_start(r) | walks[w].state = W_FREE)
  ==>
  var
    s: Slot;
    e: Epoch;
    p: Page;
    merged: boolean;
  begin
    reqs[r].drain := false;
    reqs[r].sweep_old := false;

    if reqs[r].lst = LST_NONE then
      if RETRY_NO_SLOT then
        answer_retry(r);
      else
        -- no slot: the miss waits with nothing to wait for
        reqs[r].state := R_QUEUED;
        undefine reqs[r].hit;
        undefine reqs[r].desc;
      end;
      return;
    end;

    if reqs[r].lst = LST_HIT & reqs[r].hit then
      answer_ok(r, reqs[r].tr);
      return;
    end;

    -- miss
    s := reqs[r].slot;
    e := reqs[r].lag;
    p := reqs[r].page;
    undefine reqs[r].hit;
    undefine reqs[r].tr;
    if e != 0 then
      answer_retry(r);
      return;
    end;

    merged := false;
    for v: Walk do
      if !merged & walk_matches(v, p, s, e) then
        merged := true;
        reqs[r].state := R_WALK;
        reqs[r].walk := v;
        undefine reqs[r].desc;
      end;
    end;
    if merged then
      return;
    end;

    if slots[s].state = LIVE & walks[w].state = W_FREE
       & !(exists q: Req do queued_match(q, p, s, e) end) then
      start_walk(w, r);
      reqs[r].state := R_WALK;
      reqs[r].walk := w;
      undefine reqs[r].desc;
      return;
    end;

    reqs[r].state := R_QUEUED;
    if QUEUE_DROPS_DESC then
      no_desc(reqs[r].desc);
    end;
  end;
end;

-- miss queue and walk-lane answers

ruleset r: Req; w: Walk do
  rule "start walk from queue"
    reqs[r].state = R_QUEUED & !isundefined(reqs[r].slot) & walks[w].state = W_FREE
  ==>
  var
    s: Slot;
    e: Epoch;
    p: Page;
  begin
    s := reqs[r].slot;
    e := reqs[r].lag;
    p := reqs[r].page;
    if slots[s].state != LIVE then
      return;
    end;
    assert e = 0 "queued miss with an old epoch was not killed";
    assert !(exists v: Walk do walk_matches(v, p, s, e) end)
      "queued miss left behind by a walk of the same page";
    start_walk(w, r);
    for q: Req do
      if queued_match(q, p, s, e) then
        reqs[q].state := R_WALK;
        reqs[q].walk := w;
        undefine reqs[q].desc;
      end;
    end;
  end;

  rule "answer from walk"
    reqs[r].state = R_WALK & reqs[r].walk = w & walks[w].state = W_DONE
  ==>
  begin
    if walks[w].retry then
      answer_retry(r);
    else
      answer_ok(r, walks[w].tr);
    end;
    try_free(w);
  end;
end;

-- walker: a start at the root reads the level-1 entry, which is the leaf of
-- a big context and a table otherwise; a start from the non-leaf cache and
-- the second step read the level-0 leaf

ruleset w: Walk do
  rule "walk"
    walks[w].state = W_RUN
  ==>
  var
    s: Slot;
    owner: Ctx;
  begin
    if walks[w].stale then
      walks[w].state := W_DONE;
      walks[w].retry := true;
      try_free(w);
      return;
    end;
    s := walks[w].slot;

    -- first-stage tables, from the descriptor or from the root
    if walks[w].desc.nl_hit then
      owner := walks[w].desc.nl_owner;
    else
      owner := walks[w].ctx;
    end;
    if walks[w].lvl = 1 & !big(owner) then
      assert !walks[w].retired "walk on a retired slot fills the non-leaf cache";
      nlc[s].valid := true;
      nlc[s].owner := owner;
      walks[w].lvl := 0;

      -- with one page every region holds it, so the level needs no step
      if PAGES > 1 then
        return;
      end;
    end;
    walks[w].state := W_DONE;

    -- G stage, from the descriptor, the G-stage TLB or a G walk
    if walks[w].desc.g_hit then
      walks[w].tr.g := walks[w].desc.g;
    elsif gtlb.valid then
      walks[w].tr.g := gtlb.g;
    else
      walks[w].tr.g := gpt;
      if GSTAGE then
        assert !walks[w].retired "walk on a retired slot fills the G-stage TLB";
        gtlb.valid := true;
        gtlb.g := gpt;
      end;
    end;

    walks[w].tr.vs := pt[owner][walks[w].page];
    walks[w].tr.big := walks[w].lvl = 1;
    walks[w].fill := true;
    undefine walks[w].desc;
  end;
end;

-- dedup fill, with the LIVE and epoch check at the write

ruleset w: Walk; victim: Way do
  rule "fill write"
    walks[w].state = W_DONE & walks[w].fill
  ==>
  var
    s: Slot;
    p: Page;
    same: boolean;
    free_way: boolean;
    target: Way;
    drop: boolean;
  begin
    s := walks[w].slot;
    p := walks[w].page;
    drop := slots[s].state != LIVE | walks[w].lag != 0;
    free_way := exists i: Way do !arr[i].valid end;
    same := exists i: Way do arr[i].valid & arr[i].page = p & arr[i].tr = walks[w].tr end;

    -- the victim index only matters when every way is valid
    if (same | free_way | drop) & victim != 0 then
      return;
    end;

    walks[w].fill := false;
    if drop then
      try_free(w);
      return;
    end;
    assert !walks[w].retired "walk on a retired slot fills the array";

    if same then
      for i: Way do
        if arr[i].valid & arr[i].page = p & arr[i].tr = walks[w].tr then
          arr[i].sh[s] := true;
        end;
      end;
    else
      target := victim;
      for i: Way do
        if !arr[i].valid then
          target := i;
        end;
      end;
      arr[target].valid := true;
      arr[target].page := p;
      arr[target].tr := walks[w].tr;
      for t: Slot do
        arr[target].sh[t] := (t = s);
      end;
    end;
    if walks[w].tr.big then
      splinter[s] := true;
    end;

    -- other matching ways lose the slot
    for i: Way do
      if arr[i].valid & arr[i].page = p & arr[i].tr != walks[w].tr then
        arr[i].sh[s] := false;
        if !(exists t: Slot do arr[i].sh[t] end) then
          arr[i].valid := false;
          undefine arr[i].page;
          undefine arr[i].tr;
        end;
      end;
    end;
    try_free(w);
  end;
end;

-- slot table: retire ahead

ruleset s: Slot do
  rule "retire ahead"
    slots[s].state = LIVE & SLOTS - live_count() < RETIRE_AHEAD_MIN
  ==>
  begin
    retire(s, false);
  end;
end;

-- fence engine

ruleset kind: FenceKind; c: Ctx do
  rule "accept fence and retire its targets"
    fence.state = F_IDLE & kind != FK_ADDR & (kind = FK_VVMA | c = 0)
    & fence_covers_change(kind, c)
  ==>
  begin
    fence.state := F_RETIRED;
    fence.kind := kind;
    if kind = FK_VVMA then
      fence.ctx := c;
    end;
    fence.covers := fence_covers_change(kind, c);
    fence.gflushed := kind != FK_GVMA;

    for s: Slot do
      if slots[s].state = LIVE | (FENCE_RESERVED & reserved(s)) then
        if fence_covers_key(kind, c, slots[s].key) then
          retire(s, true);
        end;
      end;
    end;

    -- the acknowledge waits for every lookup accepted up to now
    for r: Req do
      if reqs[r].state = R_PIPE then
        reqs[r].drain := true;
      end;
    end;

    if kind = FK_GVMA & GFLUSH_AT_RETIRE then
      gtlb.valid := false;
      undefine gtlb.g;
      fence.gflushed := true;
    end;
  end;
end;

-- An address fence clears its page from the array for its LIVE targets,
-- cancels the walks of those targets whose first-stage leaf can map the page,
-- and retires the targets that hold pieces of a larger leaf. It advances no
-- epoch, leaves the non-leaf cache alone and does not touch reserved slots.
ruleset c: Ctx; p: Page do
  rule "accept address fence"
    ADDRESS_FENCE & fence.state = F_IDLE & fence_covers_addr(c, p)
  ==>
  var
    lvl: Level;
  begin
    fence.state := F_RETIRED;
    fence.kind := FK_ADDR;
    fence.ctx := c;
    fence.page := p;
    fence.covers := true;
    fence.gflushed := true;

    for s: Slot do
      if slots[s].state = LIVE & slots[s].key = c then
        for i: Way do
          if arr[i].valid & arr[i].page = p then
            arr[i].sh[s] := false;
            if !(exists t: Slot do arr[i].sh[t] end) then
              arr[i].valid := false;
              undefine arr[i].page;
              undefine arr[i].tr;
            end;
          end;
        end;
        for w: Walk do
          if walks[w].state != W_FREE & !walks[w].stale then
            if walks[w].slot = s then
              lvl := walks[w].lvl;
              if walks[w].state = W_DONE & !AFENCE_LEAF_LEVEL then
                lvl := 0;
              end;
              if (AFENCE_BY_LEVEL & lvl = 1) | walks[w].page = p then
                cancel_walk(w);
              end;
            end;
          end;
        end;
        if SPLINTER_RETIRE & splinter[s] then
          retire(s, true);
        end;
      end;
    end;

    for r: Req do
      if reqs[r].state = R_PIPE then
        reqs[r].drain := true;
      end;
    end;
  end;
end;

rule "fence flushes the G-stage TLB"
  fence.state = F_RETIRED & !fence.gflushed
==>
begin
  gtlb.valid := false;
  undefine gtlb.g;
  fence.gflushed := true;
end;

rule "fence acknowledge"
  fence.state = F_RETIRED & fence.gflushed
  & !(exists r: Req do reqs[r].drain end)
==>
begin
  if fence.covers then
    chg := CH_NONE;
    undefine chg_ctx;
    undefine chg_page;
  end;
  fence.state := F_IDLE;
  undefine fence.kind;
  undefine fence.ctx;
  undefine fence.page;
  fence.covers := false;
  fence.gflushed := false;
end;

-- sweeper

rule "sweep start"
  sweep = SW_IDLE & (exists s: Slot do slots[s].state = RETIRED end)
==>
begin
  for s: Slot do
    if slots[s].state = RETIRED then
      slots[s].state := SWEEPING;
    end;
  end;
  for r: Req do
    if reqs[r].state = R_PIPE then
      reqs[r].sweep_old := true;
    end;
  end;
  sweep := SW_RUN;
end;

-- A pass is hundreds of cycles long, so every lookup that was in the
-- pipeline when it started has left L3 by its end.
rule "sweep clears the set and ends"
  sweep = SW_RUN & !(exists r: Req do reqs[r].sweep_old end)
==>
begin
  for i: Way do
    if arr[i].valid then
      for s: Slot do
        if slots[s].state = SWEEPING then
          arr[i].sh[s] := false;
        end;
      end;
      if !(exists t: Slot do arr[i].sh[t] end) then
        arr[i].valid := false;
        undefine arr[i].page;
        undefine arr[i].tr;
      end;
    end;
  end;
  for s: Slot do
    if slots[s].state = SWEEPING then
      if slots[s].rsv then
        check_clean(s);
        slots[s].state := LIVE;
        slots[s].rsv := false;
      else
        slots[s].state := FREE;
        undefine slots[s].key;
      end;
    end;
  end;
  sweep := SW_IDLE;
end;

-- core: page-table changes, each later covered by a fence

ruleset c: Ctx; p: Page do
  rule "core changes a first-stage leaf"
    chg = CH_NONE & fence.state = F_IDLE & changes < CHANGES
  ==>
  begin
    changes := changes + 1;
    if big(c) then
      for q: Page do
        pt[c][q] := 1 - pt[c][q];
      end;
    else
      pt[c][p] := 1 - pt[c][p];
    end;
    chg := CH_VS;
    chg_ctx := c;
    chg_page := p;
  end;
end;

rule "core changes a G-stage leaf"
  GSTAGE & chg = CH_NONE & fence.state = F_IDLE & changes < CHANGES
==>
begin
  changes := changes + 1;
  gpt := 1 - gpt;
  chg := CH_G;
end;

-- properties

invariant "one LIVE or reserved slot per context"
  forall s: Slot do forall t: Slot do
    (s < t & (slots[s].state = LIVE | reserved(s)) & (slots[t].state = LIVE | reserved(t)))
    -> slots[s].key != slots[t].key
  end end;

invariant "at most one entry matches a page and slot"
  forall i: Way do forall j: Way do
    (i < j & arr[i].valid & arr[j].valid) ->
      (arr[i].page != arr[j].page | !(exists t: Slot do arr[i].sh[t] & arr[j].sh[t] end))
  end end;

liveness "every request is answered"
  forall r: Req do reqs[r].state = R_IDLE end;
