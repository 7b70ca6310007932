-- Veldt-TLB main-array pipeline, one rule per clock cycle

const
  SLOTS: 2;
  CTXS: 2;
  PAGES: 1;
  WAYS: 2;
  EPOCHS: 4;
  CHANGES: 1;
  DATA_PORT: true;
  HIT_LIMIT: 5;
  ACK_LIMIT: 16;

  -- design rules (model.mk also runs the model with each one cleared)
  ONE_IN_THREE: true;
  ACK_AFTER_DRAIN: true;
  FILL_CHECKS_EPOCH: true;

  -- Fences are address fences or retiring fences. An address fence clears
  -- its page and, with CANCEL_WALKS, cancels the walks and fills that match
  -- it two cycles after its accept.
  ADDRESS_FENCE: true;
  CANCEL_WALKS: true;

  -- One walker context and twice as many walk entries. A walk frees its
  -- context when it finishes and keeps its entry until its fill is taken.
  WALK_ENTRIES: 2;

  -- The address-fence compare also covers finished walks whose fills wait.
  CANCEL_FINISHED: true;

type
  Slot: 0..SLOTS-1;
  Ctx: 0..CTXS-1;
  Page: 0..PAGES-1;
  Way: 0..WAYS-1;
  Epoch: 0..EPOCHS-1;
  Bit: 0..1;
  Port: 0..1;
  Wait: 0..HIT_LIMIT-3;
  Age: 0..ACK_LIMIT;
  Choice: 0..CTXS*PAGES;
  WalkIdx: scalarset(WALK_ENTRIES);

  SlotState: enum { FREE, LIVE, RETIRED, SWEEPING };
  OpKind: enum { OP_NONE, OP_FOP, OP_FILL, OP_SWEEP };
  OpStage: enum { ST_READ, ST_CMP, ST_WRITE };
  WalkState: enum { W_IDLE, W_RUN, W_FILL };
  FenceState: enum { F_IDLE, F_RETIRE, F_OP, F_DRAIN };
  SweepState: enum { SW_IDLE, SW_OP, SW_END };

  SlotEntry: record
    state: SlotState;
    key: Ctx;
    rsv: boolean;
    kill: boolean;
  end;

  Request: record
    valid: boolean;
    ctx: Ctx;
    page: Page;
    wait: Wait;
  end;

  -- lag is the distance from the slot's epoch, modulo EPOCHS
  Stage: record
    valid: boolean;
    ctx: Ctx;
    page: Page;
    slotted: boolean;
    slot: Slot;
    live: boolean;
    lag: Epoch;
    hit: boolean;
    tr: Bit;
    drain: boolean;
  end;

  WalkEntry: record
    state: WalkState;
    ctx: Ctx;
    page: Page;
    slot: Slot;
    lag: Epoch;
    tr: Bit;
    retired: boolean;
    doomed: boolean;
    -- the oldest of the finished walks that wait to fill
    first: boolean;
  end;

  Operation: record
    kind: OpKind;
    stage: OpStage;
    page: Page;
    slot: Slot;
    lag: Epoch;
    tr: Bit;
    mask: array[Slot] of boolean;
    retired: boolean;
    doomed: boolean;
  end;

  Entry: record
    valid: boolean;
    page: Page;
    tr: Bit;
    sh: array[Slot] of boolean;
  end;

  Fence: record
    state: FenceState;
    ctx: Ctx;
    page: Page;
    age: Age;
    covers: boolean;
    cmp: boolean;
    mask: array[Slot] of boolean;
  end;

var
  ports: array[Port] of Request;
  rr: Port;
  hist: array[0..1] of boolean;
  l1: Stage;
  l2: Stage;
  l3: Stage;
  slots: array[Slot] of SlotEntry;
  walks: array[WalkIdx] of WalkEntry;
  op: Operation;
  arr: array[Way] of Entry;
  plru: Way;
  fence: Fence;
  sweep: SweepState;
  sweep_mask: array[Slot] of boolean;
  pt: array[Ctx] of array[Page] of Bit;
  chg: boolean;
  chg_ctx: Ctx;
  chg_page: Page;
  changes: 0..CHANGES;

-- helpers

procedure clear_stage(var s: Stage);
begin
  s.valid := false;
  undefine s.ctx;
  undefine s.page;
  s.slotted := false;
  undefine s.slot;
  undefine s.live;
  undefine s.lag;
  undefine s.hit;
  undefine s.tr;
  s.drain := false;
end;

procedure clear_walk(w: WalkIdx);
begin
  walks[w].state := W_IDLE;
  undefine walks[w].ctx;
  undefine walks[w].page;
  undefine walks[w].slot;
  undefine walks[w].lag;
  undefine walks[w].tr;
  walks[w].retired := false;
  walks[w].doomed := false;
  walks[w].first := false;
end;

function running(): boolean;
begin
  return exists w: WalkIdx do walks[w].state = W_RUN end;
end;

function filling(v: WalkIdx): boolean;
begin
  return exists w: WalkIdx do w != v & walks[w].state = W_FILL end;
end;

procedure clear_op();
begin
  op.kind := OP_NONE;
  undefine op.stage;
  undefine op.page;
  undefine op.slot;
  undefine op.lag;
  undefine op.tr;
  for s: Slot do
    op.mask[s] := false;
  end;
  op.retired := false;
  op.doomed := false;
end;

procedure clear_entry(i: Way);
begin
  arr[i].valid := false;
  undefine arr[i].page;
  undefine arr[i].tr;
  for s: Slot do
    arr[i].sh[s] := false;
  end;
end;

function reserved(s: Slot): boolean;
begin
  return (slots[s].state = RETIRED | slots[s].state = SWEEPING) & slots[s].rsv;
end;

procedure check_hit(c: Ctx; p: Page; tr: Bit);
begin
  assert tr = pt[c][p] | (chg & chg_ctx = c & chg_page = p)
    "hit returns a translation that an acknowledged fence removed";
end;

procedure check_clean(s: Slot);
begin
  for i: Way do
    assert !(arr[i].valid & arr[i].sh[s]) "slot reused before its column was swept";
  end;
end;

procedure check_unique();
begin
  for i: Way do
    for j: Way do
      if i < j & arr[i].valid & arr[j].valid then
        if arr[i].page = arr[j].page then
          assert !(exists t: Slot do arr[i].sh[t] & arr[j].sh[t] end)
            "two entries match one page and slot";
        end;
      end;
    end;
  end;
end;

procedure drop_empty(i: Way);
begin
  if arr[i].valid & !(exists t: Slot do arr[i].sh[t] end) then
    clear_entry(i);
  end;
end;

-- array writes

procedure write_fill();
var
  s: Slot;
  p: Page;
  same: boolean;
  target: Way;
  free_way: boolean;
begin
  s := op.slot;
  p := op.page;
  if slots[s].state != LIVE | (FILL_CHECKS_EPOCH & op.lag != 0) then
    return;
  end;
  assert !op.retired "walk on a retired slot fills the array";

  same := exists i: Way do arr[i].valid & arr[i].page = p & arr[i].tr = op.tr end;
  if same then
    for i: Way do
      if arr[i].valid & arr[i].page = p & arr[i].tr = op.tr then
        arr[i].sh[s] := true;
      end;
    end;
  else
    -- invalid way first, then the PLRU way
    free_way := false;
    target := plru;
    for i: Way do
      if !free_way & !arr[i].valid then
        free_way := true;
        target := i;
      end;
    end;
    arr[target].valid := true;
    arr[target].page := p;
    arr[target].tr := op.tr;
    for t: Slot do
      arr[target].sh[t] := (t = s);
    end;
    plru := 1 - target;
  end;

  -- other matching ways lose the slot
  for i: Way do
    if arr[i].valid & arr[i].page = p & arr[i].tr != op.tr then
      arr[i].sh[s] := false;
      drop_empty(i);
    end;
  end;
end;

procedure write_sweep();
begin
  for i: Way do
    if arr[i].valid then
      for s: Slot do
        if op.mask[s] then
          arr[i].sh[s] := false;
        end;
      end;
      drop_empty(i);
    end;
  end;
end;

procedure write_fop();
begin
  for i: Way do
    if arr[i].valid & arr[i].page = op.page then
      for s: Slot do
        if op.mask[s] then
          arr[i].sh[s] := false;
        end;
      end;
      drop_empty(i);
    end;
  end;
end;

-- retirement, seen by every holder as a new epoch from the next cycle

procedure bump(var st: Stage; s: Slot);
begin
  if st.valid & st.slotted then
    if st.slot = s then
      st.lag := (st.lag + 1) % EPOCHS;
    end;
  end;
end;

procedure retire(s: Slot; var l0: Stage);
begin
  if slots[s].state = LIVE then
    slots[s].state := RETIRED;
    slots[s].rsv := false;
    undefine slots[s].key;
  end;
  slots[s].kill := true;
  bump(l0, s);
  bump(l1, s);
  bump(l2, s);
  bump(l3, s);
  for w: WalkIdx do
    if walks[w].state != W_IDLE then
      if walks[w].slot = s then
        walks[w].lag := (walks[w].lag + 1) % EPOCHS;
        walks[w].retired := true;
      end;
    end;
  end;
  if op.kind = OP_FILL then
    if op.slot = s then
      op.lag := (op.lag + 1) % EPOCHS;
      op.retired := true;
    end;
  end;
end;

-- start state

startstate
begin
  for p: Port do
    ports[p].valid := false;
    undefine ports[p].ctx;
    undefine ports[p].page;
    undefine ports[p].wait;
  end;
  rr := 0;
  hist[0] := false;
  hist[1] := false;
  clear_stage(l1);
  clear_stage(l2);
  clear_stage(l3);
  for s: Slot do
    slots[s].state := FREE;
    undefine slots[s].key;
    slots[s].rsv := false;
    slots[s].kill := false;
    sweep_mask[s] := false;
  end;
  for w: WalkIdx do
    clear_walk(w);
  end;
  clear_op();
  for i: Way do
    clear_entry(i);
  end;
  plru := 0;
  fence.state := F_IDLE;
  undefine fence.ctx;
  undefine fence.page;
  undefine fence.age;
  fence.covers := false;
  fence.cmp := false;
  for s: Slot do
    fence.mask[s] := false;
  end;
  sweep := SW_IDLE;
  for c: Ctx do
    for p: Page do
      pt[c][p] := 0;
    end;
  end;
  chg := false;
  changes := 0;
end;

-- core: a page-table change, later covered by a fence

ruleset c: Ctx; p: Page do
  rule "core changes a leaf"
    !chg & fence.state = F_IDLE & changes < CHANGES
  ==>
  begin
    changes := changes + 1;
    pt[c][p] := 1 - pt[c][p];
    chg := true;
    chg_ctx := c;
    chg_page := p;
  end;
end;

-- one clock cycle

ruleset new_i: Choice; new_d: Choice; walk_done: boolean; fence_new: boolean;
        fence_addr: boolean do
  rule "clock"
    (new_i = 0 | !ports[0].valid)
    & (new_d = 0 | (DATA_PORT & !ports[1].valid))
    & (!walk_done | running())
    & (!fence_new | (fence.state = F_IDLE & chg))
    & (!fence_addr | (fence_new & ADDRESS_FENCE))
  ==>
  var
    present: boolean;
    op_wants: boolean;
    op_go: boolean;
    pick: OpKind;
    lkp_rdy: boolean;
    acc: boolean;
    acc_port: Port;
    l0: Stage;
    found: boolean;
    fill_taken: boolean;
    fop_written: boolean;
    kill_now: array[Slot] of boolean;
    retire_now: boolean;
    sweep_written: boolean;
    cmp_walk: array[WalkIdx] of boolean;
    cmp_op: boolean;
    fill_from: WalkIdx;
    started: boolean;
  begin
    -- L1 requests presented this cycle
    if new_i != 0 then
      ports[0].valid := true;
      ports[0].ctx := (new_i - 1) / PAGES;
      ports[0].page := (new_i - 1) % PAGES;
      ports[0].wait := 0;
    end;
    if new_d != 0 then
      ports[1].valid := true;
      ports[1].ctx := (new_d - 1) / PAGES;
      ports[1].page := (new_d - 1) % PAGES;
      ports[1].wait := 0;
    end;

    -- kill pulses from last cycle
    for s: Slot do
      kill_now[s] := slots[s].kill;
      slots[s].kill := false;
    end;

    -- address-fence compare, on the walk and fill that exist at the start of
    -- the cycle after the accept; the cancel acts from the next cycle
    cmp_op := false;
    for w: WalkIdx do
      cmp_walk[w] := false;
      if fence.cmp & CANCEL_WALKS & walks[w].state != W_IDLE
         & (CANCEL_FINISHED | walks[w].state = W_RUN) then
        cmp_walk[w] := fence.mask[walks[w].slot];
      end;
    end;
    if fence.cmp & CANCEL_WALKS then
      if op.kind = OP_FILL then
        cmp_op := fence.mask[op.slot];
      end;
    end;
    fence.cmp := false;

    -- operation select: fence op, then the oldest fill, then sweep
    pick := OP_NONE;
    undefine fill_from;
    for w: WalkIdx do
      if walks[w].state = W_FILL & walks[w].first & !kill_now[walks[w].slot] then
        fill_from := w;
      end;
    end;
    if op.kind = OP_NONE then
      if fence.state = F_OP then
        pick := OP_FOP;
      elsif !isundefined(fill_from) then
        pick := OP_FILL;
      elsif sweep = SW_OP then
        pick := OP_SWEEP;
      end;
    end;
    op_wants := pick != OP_NONE
      | (op.kind != OP_NONE & (op.stage = ST_READ | op.stage = ST_WRITE));

    -- SRAM cycle: at most one in three goes to an operation while a request waits
    present := ports[0].valid | ports[1].valid;
    op_go := op_wants & (!present | !ONE_IN_THREE | (!hist[0] & !hist[1]));
    lkp_rdy := !op_go;

    -- L3: hit lane or miss
    if l3.valid then
      if l3.live & l3.hit then
        check_hit(l3.ctx, l3.page, l3.tr);
      elsif l3.slotted then
        -- a start needs the walker context and a free entry
        started := false;
        if l3.lag = 0 & !kill_now[l3.slot] & !running() & slots[l3.slot].state = LIVE then
          for w: WalkIdx do
            if !started & walks[w].state = W_IDLE then
              started := true;
              walks[w].state := W_RUN;
              walks[w].ctx := l3.ctx;
              walks[w].page := l3.page;
              walks[w].slot := l3.slot;
              walks[w].lag := 0;
              walks[w].retired := false;
            end;
          end;
        end;
      end;
    end;

    -- walker: a finish frees the context and keeps the entry
    for w: WalkIdx do
      if walks[w].state = W_RUN then
        if kill_now[walks[w].slot] | walks[w].doomed then
          clear_walk(w);
        elsif walk_done then
          walks[w].tr := pt[walks[w].ctx][walks[w].page];
          walks[w].first := !filling(w);
          walks[w].state := W_FILL;
        end;
      elsif walks[w].state = W_FILL then
        if kill_now[walks[w].slot] then
          clear_walk(w);
        end;
      end;
    end;

    -- operation engine
    fill_taken := false;
    fop_written := false;
    sweep_written := false;
    if op.kind = OP_NONE & pick != OP_NONE then
      op.kind := pick;
      op.stage := ST_READ;
      switch pick
      case OP_FOP:
        op.page := fence.page;
        for s: Slot do
          op.mask[s] := (slots[s].state = LIVE | reserved(s)) & slots[s].key = fence.ctx;
        end;
      case OP_FILL:
        op.page := walks[fill_from].page;
        op.slot := walks[fill_from].slot;
        op.lag := walks[fill_from].lag;
        op.tr := walks[fill_from].tr;
        op.retired := walks[fill_from].retired;
        op.doomed := walks[fill_from].doomed;
        fill_taken := true;
      case OP_SWEEP:
        for s: Slot do
          op.mask[s] := sweep_mask[s];
        end;
      end;
    end;
    if op.kind != OP_NONE then
      switch op.stage
      case ST_READ:
        if op_go then
          op.stage := ST_CMP;
        end;
      case ST_CMP:
        op.stage := ST_WRITE;
      case ST_WRITE:
        if op_go then
          switch op.kind
          case OP_FILL:
            if !op.doomed then
              write_fill();
            end;
          case OP_SWEEP:
            write_sweep();
            sweep_written := true;
          case OP_FOP:
            write_fop();
            fop_written := true;
          end;
          check_unique();
          clear_op();
        end;
      end;
    end;
    if fill_taken then
      if cmp_walk[fill_from] then
        op.doomed := true;
      end;
      clear_walk(fill_from);
    end;

    -- The fill of a cancelled walk that is still presented can be accepted
    -- in the cancel cycle, and is then dropped at its write.
    for w: WalkIdx do
      if walks[w].state = W_FILL & walks[w].doomed then
        clear_walk(w);
      end;
      if cmp_walk[w] & walks[w].state != W_IDLE then
        walks[w].doomed := true;
      end;
    end;
    if cmp_op & op.kind = OP_FILL then
      op.doomed := true;
    end;

    -- the remaining finished walk is the oldest
    for w: WalkIdx do
      if walks[w].state = W_FILL & !filling(w) then
        walks[w].first := true;
      end;
    end;

    -- L0: arbitration, slot lookup, SRAM read
    clear_stage(l0);
    acc := false;
    if lkp_rdy then
      if ports[rr].valid then
        acc := true;
        acc_port := rr;
      elsif ports[1 - rr].valid then
        acc := true;
        acc_port := 1 - rr;
      end;
    end;
    if acc then
      l0.valid := true;
      l0.ctx := ports[acc_port].ctx;
      l0.page := ports[acc_port].page;
      ports[acc_port].valid := false;
      undefine ports[acc_port].ctx;
      undefine ports[acc_port].page;
      undefine ports[acc_port].wait;
      rr := 1 - acc_port;

      found := false;
      for s: Slot do
        if !found & slots[s].state = LIVE & slots[s].key = l0.ctx then
          found := true;
          l0.slot := s;
          l0.live := true;
        end;
      end;
      for s: Slot do
        if !found & reserved(s) & slots[s].key = l0.ctx then
          found := true;
          l0.slot := s;
          l0.live := false;
        end;
      end;
      for s: Slot do
        if !found & slots[s].state = FREE then
          found := true;
          check_clean(s);
          slots[s].state := LIVE;
          slots[s].key := l0.ctx;
          l0.slot := s;
          l0.live := false;
        end;
      end;
      for s: Slot do
        if !found & (slots[s].state = RETIRED | slots[s].state = SWEEPING) & !slots[s].rsv then
          found := true;
          slots[s].rsv := true;
          slots[s].key := l0.ctx;
          l0.slot := s;
          l0.live := false;
        end;
      end;
      l0.slotted := found;
      l0.hit := false;
      if found then
        l0.lag := 0;
        if l0.live then
          for i: Way do
            if arr[i].valid & arr[i].page = l0.page & arr[i].sh[l0.slot] then
              l0.hit := true;
              l0.tr := arr[i].tr;
              plru := 1 - i;
            end;
          end;
        end;
      else
        l0.live := false;
      end;
    end;

    -- fence engine
    retire_now := false;
    if fence.state != F_IDLE then
      switch fence.state
      case F_RETIRE:
        retire_now := true;
        fence.state := F_DRAIN;
      case F_OP:
        if fop_written then
          fence.state := F_DRAIN;
          l0.drain := l0.valid;
          l1.drain := l1.valid;
          l2.drain := l2.valid;
          l3.drain := l3.valid;
        end;
      case F_DRAIN:
        if !ACK_AFTER_DRAIN | !(l1.drain | l2.drain | l3.drain) then
          if fence.covers then
            chg := false;
            undefine chg_ctx;
            undefine chg_page;
          end;
          fence.state := F_IDLE;
          undefine fence.ctx;
          undefine fence.page;
          undefine fence.age;
          fence.covers := false;
          for s: Slot do
            fence.mask[s] := false;
          end;
        end;
      end;
    end;
    if retire_now then
      for s: Slot do
        if (slots[s].state = LIVE | reserved(s)) & slots[s].key = fence.ctx then
          retire(s, l0);
        end;
      end;
      l0.drain := l0.valid;
      l1.drain := l1.valid;
      l2.drain := l2.valid;
      l3.drain := l3.valid;
    end;
    -- fence accepted, retires in the next cycle
    if fence_new then
      fence.ctx := chg_ctx;
      fence.page := chg_page;
      fence.age := 0;
      fence.covers := true;
      if fence_addr then
        fence.state := F_OP;
        fence.cmp := true;
        for s: Slot do
          fence.mask[s] := (slots[s].state = LIVE | reserved(s)) & slots[s].key = chg_ctx;
        end;
      else
        fence.state := F_RETIRE;
      end;
    end;
    if fence.state != F_IDLE then
      assert fence.age < ACK_LIMIT "fence acknowledged too late";
      fence.age := fence.age + 1;
    end;

    -- sweeper
    switch sweep
    case SW_IDLE:
      if exists s: Slot do slots[s].state = RETIRED end then
        for s: Slot do
          sweep_mask[s] := slots[s].state = RETIRED;
          if slots[s].state = RETIRED then
            slots[s].state := SWEEPING;
          end;
        end;
        sweep := SW_OP;
      end;
    case SW_OP:
      if sweep_written then
        sweep := SW_END;
      end;
    case SW_END:
      for s: Slot do
        if sweep_mask[s] then
          if slots[s].rsv then
            check_clean(s);
            slots[s].state := LIVE;
            slots[s].rsv := false;
          else
            slots[s].state := FREE;
            undefine slots[s].key;
          end;
        end;
        sweep_mask[s] := false;
      end;
      sweep := SW_IDLE;
    end;

    -- pipeline shift
    l3 := l2;
    l2 := l1;
    l1 := l0;

    -- waiting requests age
    for p: Port do
      if ports[p].valid then
        assert ports[p].wait < HIT_LIMIT - 3 "hit answered too late";
        ports[p].wait := ports[p].wait + 1;
      end;
    end;

    hist[1] := hist[0];
    hist[0] := op_go;
  end;
end;

-- properties

invariant "at most one entry matches a page and slot"
  forall i: Way do forall j: Way do
    (i < j & arr[i].valid & arr[j].valid & arr[i].page = arr[j].page)
    -> !(exists t: Slot do arr[i].sh[t] & arr[j].sh[t] end)
  end end;

invariant "one LIVE or reserved slot per context"
  forall s: Slot do forall t: Slot do
    (s < t & (slots[s].state = LIVE | reserved(s)) & (slots[t].state = LIVE | reserved(t)))
    -> slots[s].key != slots[t].key
  end end;

invariant "the walker context runs at most one walk"
  forall v: WalkIdx do forall w: WalkIdx do
    (v != w & walks[v].state = W_RUN) -> walks[w].state != W_RUN
  end end;

invariant "at most one finished walk is the oldest"
  forall v: WalkIdx do forall w: WalkIdx do
    (v != w & walks[v].state = W_FILL & walks[w].state = W_FILL) -> walks[v].first != walks[w].first
  end end;
