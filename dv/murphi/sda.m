-- Shootdown agent: requests and answers between initiators and targets

const
  NODES: 3;
  OPS: 2;
  TQ: 2;
  GENS: 2;
  PAGES: 1;
  NET: 4;
  DEST_CAP: 1;

  -- commands (requests with COUNT_REQUESTS), lone resets and hangs per run
  CMDS: 3;
  COUNT_REQUESTS: true;
  INITIATORS: 1;
  RESETS: 0;
  HANGS: 0;

  -- environment: an initiator may time out at any time, or only while it
  -- waits on a hung target or on a request that a reset dropped
  ANY_TIMEOUT: true;
  -- a reset takes the agent alone and leaves its hart, TLB and L1 running
  AGENT_ONLY_RESET: false;

  -- design rules (model.mk also runs the model with each one cleared)
  GEN_MATCH: true;
  GEN_AFTER_TIMEOUT: true;
  GEN_AFTER_RESET: true;
  OP_KEEPS_GEN: true;
  MATCH_SOURCE: true;
  TARGET_TIMEOUT: true;
  TIMEOUT_WAITS_TLB: true;
  TIMEOUT_DROPS_L1: true;
  APPLY_AFTER_L1: true;
  DRAIN_RECORDS: true;
  DRAIN_CLAMP: true;

type
  Node: scalarset(NODES);
  Op: scalarset(OPS);
  Gen: scalarset(GENS);
  Slot: scalarset(NET);
  Pos: 0..TQ-1;
  Offset: 0..2*TQ-1;
  Pages: 1..PAGES;
  Page: 0..PAGES-1;
  Mask: array[Node] of boolean;

  Request: record
    valid: boolean;
    src: Node;
    dst: Node;
    gen: Gen;
    idx: Op;
    pages: Pages;
    stale: boolean;
  end;

  Response: record
    valid: boolean;
    src: Node;
    dst: Node;
    gen: Gen;
    idx: Op;
    err: boolean;
    stale: boolean;
    good: boolean;
  end;

  Command: record
    valid: boolean;
    mask: Mask;
    pages: Pages;
  end;

  -- good and lost are ghost state: good records that the counted answer is
  -- for this operation's own request and that the target applied and
  -- drained it, lost that a reset dropped the request or its entry
  Operation: record
    live: boolean;
    gen: Gen;
    mask: Mask;
    sent: Mask;
    answered: Mask;
    count: 0..NODES;
    err: boolean;
    pages: Pages;
    good: Mask;
    lost: Mask;
  end;

  Initiator: record
    gen: Gen;
    gen_set: boolean;
    gen_stale: boolean;
    cmd: Command;
    ops: array[Op] of Operation;
    out: Request;
  end;

  EntryState: enum { E_FREE, E_QUEUED, E_APPLIED, E_DRAINED };

  -- stale, done, bad, covered and drained are ghost state
  Entry: record
    state: EntryState;
    src: Node;
    gen: Gen;
    idx: Op;
    pages: Pages;
    taken: boolean;
    expired: boolean;
    stale: boolean;
    done: 0..PAGES;
    bad: boolean;
    covered: boolean;
    drained: boolean;
  end;

  SeqState: enum { S_IDLE, S_SEND, S_WAIT, S_DONE };
  FlushState: enum { L_IDLE, L_WAIT };

  -- seq_ok and l1_ok are ghost state: the fence or flush in flight belongs
  -- to the entry that the stage names
  Target: record
    q: array[Pos] of Entry;
    head: Pos;
    drain: boolean;
    batch: Offset;
    seq: SeqState;
    seq_pos: Pos;
    seq_page: Page;
    seq_ok: boolean;
    l1: FlushState;
    l1_pos: Pos;
    l1_page: Page;
    l1_orphan: boolean;
    l1_ok: boolean;
  end;

  -- the far ends of the fence, flush and drain handshakes
  Hart: record
    tlb_busy: boolean;
    l1_busy: boolean;
    draining: boolean;
    drain_hung: boolean;
    l1_hung: boolean;
  end;

var
  ini: array[Node] of Initiator;
  tgt: array[Node] of Target;
  hart: array[Node] of Hart;
  in_reset: array[Node] of boolean;
  reqnet: array[Slot] of Request;
  rspnet: array[Slot] of Response;
  budget: 0..CMDS;
  pusher: Node;
  resets: 0..RESETS;
  hangs: 0..HANGS;

-- helpers

function hung(n: Node): boolean;
begin
  return hart[n].drain_hung | hart[n].l1_hung;
end;

function op_gen(n: Node; i: Op): Gen;
begin
  if OP_KEEPS_GEN then
    return ini[n].ops[i].gen;
  end;
  return ini[n].gen;
end;

function used(n: Node): 0..TQ;
var k: 0..TQ;
begin
  k := 0;
  for p: Pos do
    if tgt[n].q[p].state != E_FREE then
      k := k + 1;
    end;
  end;
  return k;
end;

function at(n: Node; k: Offset): Pos;
begin
  return (tgt[n].head + k) % TQ;
end;

function gen_in_flight(n: Node; g: Gen): boolean;
begin
  if exists i: Op do ini[n].ops[i].live & ini[n].ops[i].gen = g end then
    return true;
  end;
  if ini[n].out.valid & ini[n].out.gen = g then
    return true;
  end;
  if exists s: Slot do reqnet[s].valid & reqnet[s].src = n & reqnet[s].gen = g end then
    return true;
  end;
  if exists s: Slot do rspnet[s].valid & rspnet[s].dst = n & rspnet[s].gen = g end then
    return true;
  end;
  return exists t: Node do exists p: Pos do
    tgt[t].q[p].state != E_FREE & tgt[t].q[p].src = n & tgt[t].q[p].gen = g
  end end;
end;

function quiet(): boolean;
begin
  return forall n: Node do
      !ini[n].cmd.valid & !ini[n].out.valid
      & (forall i: Op do !ini[n].ops[i].live end)
      & (forall p: Pos do tgt[n].q[p].state = E_FREE end)
    end
    & (forall s: Slot do !reqnet[s].valid & !rspnet[s].valid end);
end;

procedure clear_request(var r: Request);
begin
  r.valid := false;
  undefine r.src;
  undefine r.dst;
  undefine r.gen;
  undefine r.idx;
  undefine r.pages;
  undefine r.stale;
end;

procedure clear_response(var r: Response);
begin
  r.valid := false;
  undefine r.src;
  undefine r.dst;
  undefine r.gen;
  undefine r.idx;
  undefine r.err;
  undefine r.stale;
  undefine r.good;
end;

procedure clear_command(var c: Command);
begin
  c.valid := false;
  undefine c.mask;
  undefine c.pages;
end;

procedure clear_op(var o: Operation);
begin
  o.live := false;
  undefine o.gen;
  undefine o.mask;
  undefine o.sent;
  undefine o.answered;
  undefine o.count;
  undefine o.err;
  undefine o.pages;
  undefine o.good;
  undefine o.lost;
end;

procedure clear_entry(var e: Entry);
begin
  e.state := E_FREE;
  undefine e.src;
  undefine e.gen;
  undefine e.idx;
  undefine e.pages;
  undefine e.taken;
  undefine e.expired;
  undefine e.stale;
  undefine e.done;
  undefine e.bad;
  undefine e.covered;
  undefine e.drained;
end;

procedure seq_idle(n: Node);
begin
  tgt[n].seq := S_IDLE;
  undefine tgt[n].seq_pos;
  undefine tgt[n].seq_page;
  undefine tgt[n].seq_ok;
end;

procedure l1_idle(n: Node);
begin
  tgt[n].l1 := L_IDLE;
  undefine tgt[n].l1_pos;
  undefine tgt[n].l1_page;
  undefine tgt[n].l1_orphan;
  undefine tgt[n].l1_ok;
end;

procedure drain_idle(n: Node);
begin
  tgt[n].drain := false;
  undefine tgt[n].batch;
end;

-- An ended operation leaves its requests, entries and answers behind.
-- They are marked, so that counting one of them later is caught.
procedure mark_stale(n: Node; i: Op);
begin
  if ini[n].out.valid & ini[n].out.idx = i then
    ini[n].out.stale := true;
  end;
  for s: Slot do
    if reqnet[s].valid & reqnet[s].src = n & reqnet[s].idx = i then
      reqnet[s].stale := true;
    end;
    if rspnet[s].valid & rspnet[s].dst = n & rspnet[s].idx = i then
      rspnet[s].stale := true;
    end;
  end;
  for t: Node do
    for p: Pos do
      if tgt[t].q[p].state != E_FREE & tgt[t].q[p].src = n & tgt[t].q[p].idx = i then
        tgt[t].q[p].stale := true;
      end;
    end;
  end;
end;

procedure end_op(n: Node; i: Op);
begin
  mark_stale(n, i);
  clear_op(ini[n].ops[i]);
end;

procedure try_complete(n: Node; i: Op);
var
  finished: boolean;
  k: 0..NODES;
begin
  if !(forall t: Node do ini[n].ops[i].mask[t] -> ini[n].ops[i].sent[t] end) then
    return;
  end;
  if MATCH_SOURCE then
    finished := forall t: Node do ini[n].ops[i].sent[t] -> ini[n].ops[i].answered[t] end;
  else
    k := 0;
    for t: Node do
      if ini[n].ops[i].sent[t] then
        k := k + 1;
      end;
    end;
    finished := ini[n].ops[i].count = k;
  end;
  if !finished then
    return;
  end;
  if !ini[n].ops[i].err then
    assert forall t: Node do ini[n].ops[i].mask[t] -> ini[n].ops[i].good[t] end
      "operation completed without error before a target applied and drained its request";
  end;
  end_op(n, i);
end;

-- the originating operation learns (ghost) that its request is gone
procedure lose(src: Node; i: Op; dst: Node; stale: boolean);
begin
  if !stale & !ANY_TIMEOUT then
    ini[src].ops[i].lost[dst] := true;
  end;
end;

-- An empty and idle queue starts again at 0. Where the pointer stands
-- then matters to nothing, and this keeps the states down.
procedure normalize(n: Node);
begin
  if used(n) = 0 & tgt[n].seq = S_IDLE & tgt[n].l1 = L_IDLE & !tgt[n].drain then
    tgt[n].head := 0;
  end;
end;

procedure free_head(n: Node);
var h: Pos;
begin
  h := tgt[n].head;
  clear_entry(tgt[n].q[h]);
  if tgt[n].seq != S_IDLE then
    if tgt[n].seq_pos = h then
      tgt[n].seq_ok := false;
    end;
  end;
  if tgt[n].l1 != L_IDLE then
    if tgt[n].l1_pos = h then
      tgt[n].l1_ok := false;
    end;
  end;
  tgt[n].head := (h + 1) % TQ;

  normalize(n);
  if tgt[n].drain then
    if DRAIN_CLAMP then
      if tgt[n].batch > 0 then
        tgt[n].batch := tgt[n].batch - 1;
      end;
    else
      tgt[n].batch := (tgt[n].batch + 2*TQ - 1) % (2*TQ);
    end;
  end;
end;

procedure reset_target(n: Node);
begin
  for p: Pos do
    if tgt[n].q[p].state != E_FREE then
      lose(tgt[n].q[p].src, tgt[n].q[p].idx, n, tgt[n].q[p].stale);
    end;
    clear_entry(tgt[n].q[p]);
  end;
  tgt[n].head := 0;
  drain_idle(n);
  seq_idle(n);
  l1_idle(n);
end;

procedure reset_initiator(n: Node);
var g: Gen;
begin
  for i: Op do
    if ini[n].ops[i].live then
      end_op(n, i);
    end;
  end;
  clear_command(ini[n].cmd);
  clear_request(ini[n].out);
  for s: Slot do
    if rspnet[s].valid & rspnet[s].dst = n then
      rspnet[s].stale := true;
    end;
  end;

  -- Without the rule the register keeps its value, which is the worst
  -- reset value it can have.
  if GEN_AFTER_RESET then
    ini[n].gen_set := false;
    undefine ini[n].gen;
  end;
  ini[n].gen_stale := false;
end;

-- start state

startstate
begin
  for n: Node do
    undefine ini[n].gen;
    ini[n].gen_set := false;
    ini[n].gen_stale := false;
    clear_command(ini[n].cmd);
    for i: Op do
      clear_op(ini[n].ops[i]);
    end;
    clear_request(ini[n].out);
    for p: Pos do
      clear_entry(tgt[n].q[p]);
    end;
    tgt[n].head := 0;
    drain_idle(n);
    seq_idle(n);
    l1_idle(n);
    hart[n].tlb_busy := false;
    hart[n].l1_busy := false;
    hart[n].draining := false;
    hart[n].drain_hung := false;
    hart[n].l1_hung := false;
    in_reset[n] := false;
  end;
  for s: Slot do
    clear_request(reqnet[s]);
    clear_response(rspnet[s]);
  end;
  budget := CMDS;
  undefine pusher;
  resets := 0;
  hangs := 0;
end;

-- fan-out and operation start

procedure send(n: Node; i: Op; t: Node);
begin
  ini[n].ops[i].sent[t] := true;
  ini[n].out.valid := true;
  ini[n].out.src := n;
  ini[n].out.dst := t;
  ini[n].out.gen := op_gen(n, i);
  ini[n].out.idx := i;
  ini[n].out.pages := ini[n].ops[i].pages;
  ini[n].out.stale := false;
end;

function fabric_room(t: Node): boolean;
begin
  return (exists s: Slot do !reqnet[s].valid end)
         & (DEST_CAP > 1 | forall s: Slot do reqnet[s].valid -> reqnet[s].dst != t end);
end;

-- A pushed command takes a free operation at once, unless a time-out or a
-- reset waits for a new GEN.
procedure try_start(n: Node);
var started: boolean;
begin
  started := false;
  if !ini[n].cmd.valid | !ini[n].gen_set | ini[n].gen_stale then
    return;
  end;
  for i: Op do
    if !started & !ini[n].ops[i].live then
      started := true;
      ini[n].ops[i].live := true;
      ini[n].ops[i].gen := ini[n].gen;
      ini[n].ops[i].mask := ini[n].cmd.mask;
      ini[n].ops[i].pages := ini[n].cmd.pages;
      ini[n].ops[i].err := false;
      if MATCH_SOURCE then
        undefine ini[n].ops[i].count;
      else
        ini[n].ops[i].count := 0;
      end;
      for t: Node do
        ini[n].ops[i].sent[t] := false;
        ini[n].ops[i].answered[t] := false;
        ini[n].ops[i].good[t] := false;
        ini[n].ops[i].lost[t] := false;
      end;
      clear_command(ini[n].cmd);
    end;
  end;
end;

-- firmware

-- A new generation differs from every generation that a live operation,
-- request, entry or answer of this node still carries.
ruleset n: Node; g: Gen do
  rule "firmware writes GEN"
    !in_reset[n] & (!ini[n].gen_set | ini[n].gen_stale) & !gen_in_flight(n, g)
    & (INITIATORS > 1 | isundefined(pusher) | pusher = n)
  ==>
  begin
    if INITIATORS = 1 then
      pusher := n;
    end;
    ini[n].gen := g;
    ini[n].gen_set := true;
    ini[n].gen_stale := false;
    try_start(n);
  end;
end;

ruleset n: Node; a: Node; b: Node; k: Pages do
  rule "firmware pushes a command"
    !in_reset[n] & ini[n].gen_set & !ini[n].cmd.valid & budget > 0
    & a != n & b != n
    & (INITIATORS > 1 | pusher = n)
    & (COUNT_REQUESTS & a != b -> budget > 1)
  ==>
  begin
    budget := budget - 1;
    if COUNT_REQUESTS & a != b then
      budget := budget - 1;
    end;
    ini[n].cmd.valid := true;
    for t: Node do
      ini[n].cmd.mask[t] := t = a | t = b;
    end;
    ini[n].cmd.pages := k;
    try_start(n);
  end;
end;

-- The run ends idle once its commands are done, and this rule keeps that
-- state from counting as a deadlock.
rule "idle point"
  budget = 0 & quiet()
==>
begin
end;

-- initiator

ruleset n: Node; i: Op do
  rule "operation times out"
    !in_reset[n] & ini[n].ops[i].live
    & (ANY_TIMEOUT | exists t: Node do
         ini[n].ops[i].mask[t] & !ini[n].ops[i].answered[t]
         & (hung(t) | ini[n].ops[i].lost[t]) end)
  ==>
  begin
    end_op(n, i);
    if GEN_AFTER_TIMEOUT then
      ini[n].gen_stale := true;
    end;
    try_start(n);
  end;
end;

ruleset n: Node; i: Op; t: Node do
  rule "fan-out sends a request"
    !in_reset[n] & ini[n].ops[i].live & ini[n].ops[i].mask[t]
    & !ini[n].ops[i].sent[t] & !ini[n].out.valid
  ==>
  begin
    send(n, i, t);
  end;
end;

-- fabric

ruleset n: Node do
  rule "fabric takes a request"
    !in_reset[n] & ini[n].out.valid & fabric_room(ini[n].out.dst)
  ==>
  var placed: boolean;
  begin
    placed := false;
    for s: Slot do
      if !placed & !reqnet[s].valid then
        placed := true;
        reqnet[s] := ini[n].out;
      end;
    end;
    clear_request(ini[n].out);
  end;
end;

ruleset s: Slot do
  rule "fabric drops a request to a node in reset"
    reqnet[s].valid & in_reset[reqnet[s].dst]
  ==>
  begin
    lose(reqnet[s].src, reqnet[s].idx, reqnet[s].dst, reqnet[s].stale);
    clear_request(reqnet[s]);
  end;

  rule "fabric drops an answer to a node in reset"
    rspnet[s].valid & in_reset[rspnet[s].dst]
  ==>
  begin
    clear_response(rspnet[s]);
  end;

  rule "target accepts a request"
    reqnet[s].valid & !in_reset[reqnet[s].dst] & used(reqnet[s].dst) < TQ
  ==>
  var
    n: Node;
    p: Pos;
  begin
    n := reqnet[s].dst;
    p := at(n, used(n));
    tgt[n].q[p].state := E_QUEUED;
    tgt[n].q[p].src := reqnet[s].src;
    tgt[n].q[p].gen := reqnet[s].gen;
    tgt[n].q[p].idx := reqnet[s].idx;
    tgt[n].q[p].pages := reqnet[s].pages;
    tgt[n].q[p].taken := false;
    tgt[n].q[p].expired := false;
    tgt[n].q[p].stale := reqnet[s].stale;
    tgt[n].q[p].done := 0;
    tgt[n].q[p].bad := false;
    tgt[n].q[p].covered := false;
    tgt[n].q[p].drained := false;
    clear_request(reqnet[s]);
  end;

  rule "initiator takes an answer"
    rspnet[s].valid & !in_reset[rspnet[s].dst]
  ==>
  var
    n: Node;
    t: Node;
    i: Op;
    match: boolean;
  begin
    n := rspnet[s].dst;
    t := rspnet[s].src;
    i := rspnet[s].idx;
    match := ini[n].ops[i].live;
    if match & GEN_MATCH then
      match := op_gen(n, i) = rspnet[s].gen;
    end;
    if match & MATCH_SOURCE then
      match := ini[n].ops[i].sent[t] & !ini[n].ops[i].answered[t];
    end;

    -- anything else is stray and sets the error bit only
    if match then
      assert !rspnet[s].stale "stray answer counted";
      assert ini[n].ops[i].sent[t] & !ini[n].ops[i].answered[t] "answer counted twice";
      ini[n].ops[i].answered[t] := true;
      if !MATCH_SOURCE then
        ini[n].ops[i].count := ini[n].ops[i].count + 1;
      end;
      ini[n].ops[i].good[t] := rspnet[s].good & !rspnet[s].stale;
      if rspnet[s].err then
        ini[n].ops[i].err := true;
      end;
    end;
    clear_response(rspnet[s]);
    if match then
      try_complete(n, i);
      try_start(n);
    end;
  end;
end;

-- target

-- The head entry is answered once it is drained, or once it has timed out
-- and no TLB fence of it is in flight. The response network takes an
-- answer in the cycle it is offered, so the entry is freed in that step,
-- and answers that wait are modelled by the network's own delay.
procedure answer(n: Node);
var
  h: Pos;
  err: boolean;
  placed: boolean;
  more: boolean;
begin
  more := true;
  while more do
    h := tgt[n].head;
    more := false;
    if tgt[n].q[h].state = E_DRAINED then
      more := true;
      err := false;
    elsif tgt[n].q[h].state != E_FREE then
      if tgt[n].q[h].expired
         & !(TIMEOUT_WAITS_TLB & tgt[n].seq = S_WAIT & tgt[n].seq_pos = h) then
        more := true;
        err := true;
      end;
    end;

    if more then
      if err then
        -- the fence stages let go of the entry
        if tgt[n].seq != S_IDLE then
          if tgt[n].seq_pos = h & (tgt[n].seq != S_WAIT | TIMEOUT_WAITS_TLB) then
            seq_idle(n);
          end;
        end;
        if tgt[n].l1 = L_WAIT & TIMEOUT_DROPS_L1 then
          if tgt[n].l1_pos = h then
            tgt[n].l1_orphan := true;
          end;
        end;
      end;

      placed := false;
      for s: Slot do
        if !placed & !rspnet[s].valid then
          placed := true;
          rspnet[s].valid := true;
          rspnet[s].src := n;
          rspnet[s].dst := tgt[n].q[h].src;
          rspnet[s].gen := tgt[n].q[h].gen;
          rspnet[s].idx := tgt[n].q[h].idx;
          rspnet[s].err := err;
          rspnet[s].stale := tgt[n].q[h].stale;
          rspnet[s].good := !err & tgt[n].q[h].drained;
        end;
      end;
      assert placed "response network overflow";
      free_head(n);
    end;
  end;
end;

-- The drain starts in the step that applies an entry while no drain runs.
-- The RTL starts it a cycle later, and an entry applied in that cycle is
-- left for the next drain, as the model does.
procedure start_drain(n: Node);
var last: Offset;
begin
  if tgt[n].drain | !(exists p: Pos do tgt[n].q[p].state = E_APPLIED end) then
    return;
  end;
  last := 0;
  for k: Offset do
    if k < TQ then
      if tgt[n].q[at(n, k)].state = E_APPLIED then
        last := k + 1;
      end;
    end;
  end;
  tgt[n].drain := true;
  tgt[n].batch := last;

  -- The hart drains the accesses translated before this point, so only
  -- entries applied by now are covered.
  if !hart[n].draining then
    hart[n].draining := true;
    for p: Pos do
      if tgt[n].q[p].state != E_FREE then
        tgt[n].q[p].covered := tgt[n].q[p].done = tgt[n].q[p].pages & !tgt[n].q[p].bad;
      end;
    end;
  end;
end;

-- After a TLB acknowledge the page goes to the L1 flush, which overlaps
-- the TLB fence of the next page.
procedure flush_l1(n: Node);
var
  p: Pos;
  last: boolean;
begin
  if tgt[n].seq != S_DONE | tgt[n].l1 != L_IDLE | hart[n].l1_busy then
    return;
  end;
  p := tgt[n].seq_pos;
  last := tgt[n].q[p].state = E_FREE;
  if !last then
    last := tgt[n].seq_page + 1 = tgt[n].q[p].pages;
  end;
  hart[n].l1_busy := true;
  tgt[n].l1 := L_WAIT;
  tgt[n].l1_pos := p;
  tgt[n].l1_page := tgt[n].seq_page;
  tgt[n].l1_orphan := false;
  tgt[n].l1_ok := tgt[n].seq_ok;
  if !APPLY_AFTER_L1 & last & tgt[n].q[p].state = E_QUEUED then
    tgt[n].q[p].state := E_APPLIED;
    start_drain(n);
  end;
  if !last then
    tgt[n].seq_page := tgt[n].seq_page + 1;
    tgt[n].seq := S_SEND;
  else
    seq_idle(n);
  end;
end;

ruleset n: Node; p: Pos do
  rule "entry times out"
    TARGET_TIMEOUT & !in_reset[n]
    & (tgt[n].q[p].state = E_QUEUED | tgt[n].q[p].state = E_APPLIED)
    & !tgt[n].q[p].expired
    & (forall k: Offset do
         (k < TQ & at(n, k) = p) ->
           forall j: Offset do
             j < k -> (tgt[n].q[at(n, j)].state = E_DRAINED
                       | tgt[n].q[at(n, j)].expired)
           end
       end)
  ==>
  begin
    tgt[n].q[p].expired := true;
    answer(n);
  end;

  rule "sequencer sends the first fence of the oldest queued entry"
    !in_reset[n] & tgt[n].seq = S_IDLE & !hart[n].tlb_busy
    & tgt[n].q[p].state = E_QUEUED & !tgt[n].q[p].taken & !tgt[n].q[p].expired
    & (forall k: Offset do
         (k < TQ & at(n, k) = p) ->
           forall j: Offset do
             j < k -> (tgt[n].q[at(n, j)].state != E_QUEUED
                       | tgt[n].q[at(n, j)].taken
                       | tgt[n].q[at(n, j)].expired)
           end
       end)
  ==>
  begin
    tgt[n].q[p].taken := true;
    hart[n].tlb_busy := true;
    tgt[n].seq := S_WAIT;
    tgt[n].seq_pos := p;
    tgt[n].seq_page := 0;
    tgt[n].seq_ok := true;
  end;
end;

ruleset n: Node do
  rule "sequencer sends the next page fence"
    !in_reset[n] & tgt[n].seq = S_SEND & !hart[n].tlb_busy
    & !tgt[n].q[tgt[n].seq_pos].expired
  ==>
  begin
    hart[n].tlb_busy := true;
    tgt[n].seq := S_WAIT;
    tgt[n].seq_ok := true;
  end;

  -- Veldt-TLB answers every fence within its bound, hung hart or not
  rule "TLB acknowledges"
    hart[n].tlb_busy
  ==>
  begin
    hart[n].tlb_busy := false;
    if !in_reset[n] & tgt[n].seq = S_WAIT then
      if TIMEOUT_WAITS_TLB & tgt[n].q[tgt[n].seq_pos].state != E_FREE
         & tgt[n].q[tgt[n].seq_pos].expired then
        seq_idle(n);
        answer(n);
      else
        tgt[n].seq := S_DONE;
        flush_l1(n);
      end;
    end;
  end;

  rule "L1 acknowledges"
    hart[n].l1_busy & !hart[n].l1_hung
  ==>
  var p: Pos;
  begin
    hart[n].l1_busy := false;
    if !in_reset[n] & tgt[n].l1 = L_WAIT then
      p := tgt[n].l1_pos;
      if !tgt[n].l1_orphan & tgt[n].q[p].state != E_FREE then
        if tgt[n].l1_ok then
          if tgt[n].q[p].done < PAGES then
            tgt[n].q[p].done := tgt[n].q[p].done + 1;
          end;
        else
          tgt[n].q[p].bad := true;
        end;
        if APPLY_AFTER_L1 & tgt[n].l1_page + 1 = tgt[n].q[p].pages
           & tgt[n].q[p].state = E_QUEUED then
          tgt[n].q[p].state := E_APPLIED;
        end;
      end;
      l1_idle(n);
      start_drain(n);
      flush_l1(n);
      normalize(n);
    end;
  end;

  rule "drain acknowledged"
    hart[n].draining & !hart[n].drain_hung
  ==>
  var p: Pos;
  begin
    hart[n].draining := false;
    if !in_reset[n] & tgt[n].drain then
      for k: Offset do
        if k < TQ then
          p := at(n, k);
          if tgt[n].q[p].state = E_APPLIED & (k < tgt[n].batch | !DRAIN_RECORDS) then
            tgt[n].q[p].state := E_DRAINED;
            tgt[n].q[p].drained := tgt[n].q[p].covered;
          end;
        end;
      end;
      drain_idle(n);
    end;
    for q: Pos do
      if tgt[n].q[q].state != E_FREE then
        tgt[n].q[q].covered := false;
      end;
    end;
    if !in_reset[n] then
      answer(n);
      start_drain(n);
      normalize(n);
    end;
  end;
end;

-- faults: a lone reset and a hart that hangs

ruleset n: Node do
  rule "node enters reset"
    !in_reset[n] & resets < RESETS
  ==>
  begin
    resets := resets + 1;
    in_reset[n] := true;
    reset_initiator(n);
    reset_target(n);
    if !AGENT_ONLY_RESET then
      hart[n].tlb_busy := false;
      hart[n].l1_busy := false;
      hart[n].draining := false;
    end;
  end;

  rule "node leaves reset"
    in_reset[n]
  ==>
  begin
    in_reset[n] := false;
  end;

  rule "drain hangs"
    hangs < HANGS & !hung(n)
    & (INITIATORS > 1 | (!isundefined(pusher) & pusher != n))
  ==>
  begin
    hangs := hangs + 1;
    hart[n].drain_hung := true;
  end;

  rule "L1 flush hangs"
    hangs < HANGS & !hung(n)
    & (INITIATORS > 1 | (!isundefined(pusher) & pusher != n))
  ==>
  begin
    hangs := hangs + 1;
    hart[n].l1_hung := true;
  end;
end;

-- properties

liveness "every command ends and every accepted request is answered"
  forall n: Node do
    !ini[n].cmd.valid & (forall i: Op do !ini[n].ops[i].live end)
    & forall p: Pos do tgt[n].q[p].state = E_FREE end
  end;
