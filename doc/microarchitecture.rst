Veldt-TLB microarchitecture
===========================

Veldt-TLB is built from eight units around one lookup pipeline. The request
front end (``vt_fe``) accepts one request a cycle and owns the pipeline
registers. The context slot table (``vt_ctx``) turns the request's context into
a slot in the same cycle. The main array (``vt_arr``) and the superpage array
(``vt_spa``) are looked up in parallel, the response unit (``vt_rsp``) checks
permissions, and a miss goes back to the front end, which merges it with other
misses and starts a walk in the nested walker (``vt_ptw``). The walker reads
page-table entries through the AXI4 read master (``vt_axi``) and fills the
arrays when it is done. The fence and sweep engine (``vt_fnc``) retires slots
and clears their columns in the background.

Every width, field offset and encoding that units share is in
``rtl/vt_defs.vh``, which each unit includes inside its body. Ports are
declared in the non-ANSI style so that their widths can use those
localparams. The top level, ``rtl/vt_tlb.v``, wires the units by name: an
output is named after its unit (``arr_hit_l2``) and an input carries the name
of the output that drives it.

Pipeline
--------

A request is presented in cycle n (L0) and its hit answer leaves in cycle n+3
(L3).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - stage
     - work
   * - L0
     - ``vt_fe`` picks a port by round robin and accepts the request if the
       main array grants the SRAM cycle (``arr_lkp_rdy``). The SRAM read
       is issued, ``vt_ctx`` compares the key against every slot and allocates
       or reserves a slot, and the slot's epoch is sampled.
   * - L1
     - SRAM data arrives. ``vt_arr`` compares tags and sharer bits in all ways,
       ``vt_spa`` compares its 32 entries, and the walker looks up its
       non-leaf cache.
   * - L2
     - ``vt_arr`` selects the hitting way and ``vt_spa`` its entry. ``vt_rsp``
       merges them (the main array wins), checks the address against the
       context's mode and checks permissions. The walker looks up the G-stage
       TLB for the first table address.
   * - L3
     - ``vt_rsp`` drives the hit lane from its L3 register, or raises
       ``rsp_miss_l3``. ``vt_fe`` then checks the epoch, merges the miss,
       and starts a walk or queues the miss.

Unit interfaces
---------------

Each signal is valid in the cycle given by its stage suffix. A signal without
a suffix is valid in the cycle it is driven. Pulses are one cycle wide.
"Registered" means the signal comes straight from a flop of the driving unit.

Front end to the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``fe_req_present``
     - Either request port has valid high. Combinational from the ports. The
       main array uses it for the operation rule below.
   * - ``arr_lkp_rdy``
     - The SRAM is free for a lookup this cycle. Low during the init pass and
       in a cycle given to an operation's read or write.
   * - ``fe_vld_l0``, ``fe_vpn_l0``, ``fe_key_l0``
     - A request is accepted this cycle, with its VPN and slot key
       (combinational from the ports). The key zeroes VMID and the G-stage
       fields when V=0, and in the ``HYP=0`` build V is taken as 0.
   * - ``ctx_lst_l0``, ``ctx_slot_l0``, ``ctx_epoch_l0``
     - Combinational answer of the slot table: ``LST_HIT`` (a LIVE slot holds
       the key), ``LST_NEW`` (the lowest FREE slot was allocated and is LIVE
       from the next cycle), ``LST_WAIT`` (the key has a reservation, or one
       was made now) or ``LST_NONE`` (no slot can be had). The slot and epoch
       are valid for the first three.
   * - ``fe_*_l1``
     - Registered copies for L1. ``fe_page_l1`` holds VPN[37:0],
       ``fe_live_l1`` is ``ctx_lst == LST_HIT``, and ``fe_tc_l1`` holds
       {V, VMID, ASID, first stage present} for the tag build.
   * - ``fe_*_l2``
     - Registered copies for L2, including the request attributes
       (``ATTR_*`` fields), the full VPN and the two modes.
   * - ``arr_hit_l2``, ``arr_tr_l2``
     - Registered in ``vt_arr`` at the end of L1: one way matched, and its
       translation in ``TR_*`` format. ``vt_arr`` updates the set's PLRU bits
       for a hit.
   * - ``spa_hit_l2``, ``spa_size_l2``, ``spa_tr_l2``
     - The same for the superpage array, with the PPN of the superpage base.
   * - ``rsp_miss_l3``
     - Registered. The lookup in L3 leaves as a miss: no hit, or a hit that
       failed only the G-stage check. The front end holds the rest of the
       request in its own L3 registers.

A lookup hits only when its slot was LIVE in L0 (``LST_HIT``). With
``LST_NEW`` and ``LST_WAIT`` it misses, and with ``LST_NONE`` the response unit
answers RETRY on the hit lane.

Slot table
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ctx_state_all``
     - Registered slot states, two bits a slot (``SLOT_*``).
   * - ``ctx_epoch_all``
     - Registered epochs, ``EPOCH_W`` bits a slot.
   * - ``ctx_key_all``
     - Registered keys. A reserved slot already holds its new key.
   * - ``ctx_rsv``
     - Registered: the slot is RETIRED or SWEEPING and reserved for its key.
   * - ``ctx_gmask_all``
     - Combinational from registered state. Row s (bits
       ``s*SLOTS +: SLOTS``) has a bit set for every LIVE slot with the same
       V and VMID as slot s and a first stage that is not Bare. A global fill
       from slot s adds exactly these slots.
   * - ``ctx_splinter``
     - Registered splinter flags.
   * - ``ctx_kill``
     - Registered pulse, one bit a slot, in the cycle after a slot was
       retired or a reserved slot was targeted by a fence. That is the first
       cycle in which the new epoch is visible. Every holder of a request,
       walk, walk result or fill for the slot (pending table, miss queue,
       walk entries and the contexts that run them, waiting walk answers,
       the fills the walker holds) marks it stale
       in this cycle, the superpage array clears the slot's column, and the
       non-leaf cache drops the slot's entries. An address fence raises it
       only for the splintered targets that it retires.
   * - ``fnc_fq_*``, ``ctx_fmatch``
     - Fence query. ``ctx_fmatch`` is combinational: every LIVE slot, and
       every reserved slot, whose key matches the fence (see the fence table
       in the interface specification).
   * - ``fnc_retire_vld``, ``fnc_retire_mask``
     - Retire these slots. LIVE slots become RETIRED, reserved slots keep
       their state and reservation, and both advance their epoch.
   * - ``fnc_sweep_start``, ``fnc_sweep_end``
     - Pulses. At the start every RETIRED slot becomes SWEEPING. At the end
       every SWEEPING slot becomes FREE, or LIVE if it is reserved.
   * - ``fill_splinter_set``
     - Set the splinter flag of these slots (a fill was written).

The slot table also retires slots on its own, by eviction when a new key finds
no FREE slot, and ahead of time while FREE, RETIRED and SWEEPING slots number
fewer than two. Those retirements raise ``ctx_kill`` like a fence. A new key
first reserves an unreserved RETIRED or SWEEPING slot, and retires and reserves
the least recently used LIVE slot only if there is none. If neither exists the
answer is ``LST_NONE``. A slot becomes the most recently used when a lookup
finds its key, LIVE or reserved, when it takes a key, and when it goes LIVE at
the end of a pass. Slots touched in the same cycle keep their order, so slots
that wake together are ordered by their last requests.

Misses and walks
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ptw_ws_l3``
     - Walk start descriptor for the lookup in L3 (``WS_*`` format), from the
       walk caches. With ``WS_HIT_BIT`` clear the walk starts at the root.
   * - ``ptw_start_rdy``
     - From flops: a walker context is free. A context freed by a finish or
       a drop in cycle c is free from c+1.
   * - ``fe_wst_*``
     - Start a walk in walk entry ``fe_wst_walk`` for (page, slot, epoch)
       from descriptor ``fe_wst_ws``. At most one start a cycle, and only
       while ``ptw_start_rdy`` is high and an entry is free. The walker puts
       the walk on its lowest free context. A walk started from L3 passes
       ``ptw_ws_l3``, and a walk started from the miss queue passes the
       descriptor that its leader kept from its own L3 (see the miss queue
       below).
   * - ``ptw_rd_vld``, ``ptw_rd_id``, ``ptw_rd_addr``, ``axi_rd_rdy``
     - Combinational read request in the cycle it is decided: in the start
       cycle for the first read, and in the check cycle for the others.
       ``ptw_rd_id`` is the walker context, which is also the AXI ID.
       ``vt_axi`` registers the request onto AR, so AR is valid the next
       cycle, unless AR is held or older reads wait, and then queues it.
       ``axi_rd_rdy`` is tied high, since the AR queue has an entry for every
       context. No read is requested for a walk that is stale in that cycle.
   * - ``ptw_rd_addr_all``, ``ptw_rd_slot_all``, ``ptw_rd_walk_all``,
       ``ptw_rd_stale``
     - Registered, per walker context: the next read address, the slot, the
       walk entry and the stale bit (the walk was killed or cancelled in an
       earlier cycle and still holds the context). The address is written in
       the cycle the read is requested and is held until its R beat.
   * - ``axi_rd_queued``
     - Registered, one bit a walker context: the context's read waits in the
       AR queue and has not been presented on AR.
   * - ``axi_rsp_*``
     - Combinational from the R channel: the beat's walker context
       (``axi_rsp_id``), the PTE lane picked by address bit 3 of its read,
       and an error flag for SLVERR or DECERR.
   * - ``ptw_self_vld``, ``ptw_self_walk``
     - Registered: the walk in entry ``ptw_self_walk``, which read nothing
       (see the walker below), has finished. Its result is in
       ``ptw_res_all`` in this cycle. Raised once, in the cycle after the
       walk's start, and never for an entry that ``ptw_fin_*`` finishes. It
       can come in the same cycle as a finish on ``ptw_fin_*``.
   * - ``ptw_fin_vld``, ``ptw_fin_walk``, ``ptw_fin_res``
     - Combinational: the walk in entry ``ptw_fin_walk`` has finished with
       result ``ptw_fin_res`` (``RS_*`` format). A walk finishes in its check
       cycle, the cycle after its last R beat, and its walker context is
       free from the next cycle. A walk that reads nothing finishes on
       ``ptw_self_*`` instead, and a dropped walk on ``ptw_drop``. A stale
       walk finishes at its next R beat with the retry bit set. At most one
       finish a cycle on ``ptw_fin_*``.
   * - ``ptw_drop``
     - Combinational, one bit a walk entry: the walk in the entry is dropped
       in this cycle (see walk entries below). It finishes now, with the
       retry bit set and every other field zero, which ``ptw_res_all``
       shows from the next cycle, and its context is free from the next
       cycle. Several walks can be dropped in one cycle, and a dropped walk
       never finishes on ``ptw_fin_*`` or ``ptw_self_*``.
   * - ``ptw_next_vld``, ``ptw_next_walk``
     - Registered: in the previous cycle the check stage asked for a read
       after the first of the walk in entry ``ptw_next_walk``, the next
       read of the walk or its first read from the root after a restart,
       also when that read then waits a cycle behind a start. At most one a
       cycle. It can come in the cycle in which the walk is dropped.
   * - ``ptw_res_all``
     - Registered results of all walk entries, each held until its entry
       next finishes a walk.
   * - ``ptw_filled``
     - Registered pulse per walk entry: the walk's fill was written, dropped
       or cancelled, or the walk had nothing to fill. Raised once per
       finished walk.
   * - ``fe_wfree_vld``, ``fe_wfree_walk``
     - The front end frees the walk entry. It does so after ``ptw_filled``,
       three cycles later (so that every lookup that read the set before the
       fill's write has passed L3), and after every waiter was answered, or
       earlier by the early free (see below). The walker drops a fill that it
       still holds for a freed entry.
   * - ``ptw_fill_busy``
     - One bit a walk entry, from flops: the entry's fill is presented in
       this cycle, or was accepted and not yet written or dropped.
   * - ``ptw_lvl_all``
     - Registered, ``LEVEL_W`` bits a walk entry: the first-stage level of
       the walk, which bounds the leaf it can still read or has read (see
       address fences below). After the finish it holds the level of the
       walk's own first-stage leaf until the entry starts another walk.
   * - ``ptw_s1_all``
     - Registered, one bit a walk entry: the walk has a first stage.
   * - ``fe_walk_cancel``
     - One bit a walk entry, an AND-OR of flops: the entry is busy and
       cancelled, because an address fence matched it (from P+2 of that
       fence) or its slot was killed (from the cycle after the kill), until
       the entry is freed. It is low in the cycle a walk starts. The walker
       treats it like ``ctx_kill`` for that walk alone, on the context that
       runs it and on its held fill, ``vt_axi`` holds back the walk's queued
       read, ``vt_arr`` drops the walk's fill at its write, and ``vt_spa``
       does not write it.

Walk answers
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``fe_ans_*``
     - Per response port (index 0 is the instruction port), combinational:
       answer request ``fe_ans_id`` on the walk lane this cycle. With
       ``fe_ans_retry`` the answer is RETRY. Otherwise it is the result of walk
       ``fe_ans_walk``, taken from ``ptw_fin_res`` when ``fe_ans_fin`` is set
       (the walk finishes this cycle) and from ``ptw_res_all`` otherwise. The
       response unit checks the request's attributes ``fe_ans_attr`` against
       the result and registers the lane, so the answer is seen the next cycle.
   * - ``fnc_stale_mark``
     - Registered in ``vt_fnc``: the marking window of a fence with targets,
       from P+2 (or P+3) to P+5. Every pending entry that turns stale in the
       cycle is marked (see `Fences`_).
   * - ``fe_fence_stale``
     - Registered in ``vt_fe_pend``: some pending entry is marked. ``vt_fnc``
       acknowledges only while it is low.

Each port gives one walk-lane answer a cycle. A request that waits on a
walk whose result is there is a ready waiter: its walk has finished, or it
merged onto the walk in the walk's finish cycle or later. Every ready waiter
and every stale entry has a count, the cycles it can still wait, and it is
due when the count is zero. A port answers the ready waiter or stale entry
with the smallest count, the oldest first among equal counts. The first
waiter of the walk that finishes now on ``ptw_fin_*``, the oldest request of
the port that waits on it, takes part with the count that it has in that
cycle.

Oldest means first accepted, from the age order of the port's IDs. The order
is earliest deadline first. Each answer takes one lane cycle, so it keeps
every count whenever some order of the same answers keeps them all: where
that order answers a larger count ahead of a smaller one, the two answers can
trade cycles and both still keep their counts. Where no order keeps them all,
a due entry is passed only by older due entries, each of them once.

Only the finishing walk's first waiter depends on the late ``ptw_fin_walk``.
For every walk and port, the front end works out from flops whether the
walk's first waiter, with the count that the finish would give it, goes
ahead of the pick from flops (a smaller count, or the same count and older).
The finish then only selects that bit and the waiter's ID and attributes, and
chooses between the finishing walk's waiter and the pick.

A waiter's count is its slack under the walker figure. A walk of n reads that
starts in cycle S finishes on ``ptw_fin_*`` in F = S + 2n plus its round
trips, and the figure allows 3n plus the round trips from the L3 cycle of
each request, one cycle of which is taken by the response unit. So a request
whose L3 cycle is Q is due on the lane in Q + (F - S) + (n - 1). We call
n - 1, the reads after the first, the walk's spare. A walk that reads nothing
counts as one read and as finished from S+2, so its requests are due in
Q + 2.

``vt_fe_pend`` keeps two counts for every busy walk entry, each up to 15.
Both are cleared when a walk starts in the entry. The age
(``fe_walk_age``) is the cycles from S to the present cycle, stopped at
F - S, and at 2 for a walk that reads nothing. The spare (``fe_walk_spare``)
counts the pulses of ``ptw_next_*``, which the walker gives for every read
after the first. Every pending entry has a four-bit
count (``fe_pend_slack``) and a debt flag (``fe_pend_debt``), set as follows:

- A request that starts a walk in its L3 cycle, or that joins in L3 the walk
  that its queued leader starts in that cycle, gets 0.
- A request that merges in L3 onto a running walk gets the walk's age.
- A request that merges in L3 in the walk's finish cycle or later gets the
  walk's age plus its spare, at most 15, less one.
- A queued request, leader or follower, holds a debt in its count instead,
  with the flag set. The debt counts the cycles from its L3 cycle to its
  start in which it could have started (its slot LIVE at its epoch and not
  killed, ``ptw_start_rdy`` high and an entry free) but another leader took
  the start. It keeps the debt through the start.
- In the cycle of the walk's finish on ``ptw_fin_*``, each request that
  waits on the walk and does not turn stale in that cycle has its count
  become its count plus the walk's spare, at most 15, or with a debt the
  spare less the debt, at least 0. The first waiter takes part in that
  cycle's answer with this count. A walk that reads nothing has no spare, so
  in the cycle of ``ptw_self_*`` its waiters with a debt get 0 and the
  others keep their count.
- An entry that turns stale gets 7, also in a cycle that would load it
  otherwise.

A count goes down by one in every cycle in which the entry's walk finishes
on ``ptw_fin_*`` or has finished, or the entry is stale, down to zero, and
a count loaded in a cycle starts to go down in the next one.

By the timing figure the count of a request under the figure's condition
is never more than its slack. It equals the slack except in two cases, where
it is smaller: at the cap of 15, and where the debt counts a cycle that the
figure counts as round trip, which happens only for a context that may wait
for a slot (see the interface specification, timing). The other waits before
a start, for a walker context or for the slot table, count as round trip or
leave the request outside the figure's condition, and a start never waits
for an entry while a context is free (see early free below). A merge onto a
walk started from the miss queue counts from that walk's own start.

A queued request can lose more start cycles than its walk has spare, when
several queued leaders can start in the same cycles, for example a leader
whose slot goes LIVE at the end of a sweep pass ahead of a miss that reaches
L3 in that cycle. The figure does not count those cycles, so such a request
is late already when its result is there, by the excess. Its count is 0, so
it is due from its result and is passed only by older due entries, but it
can come more than n cycles after its figure (see the known issues).

A walk's first waiter is therefore answered in the walk's finish cycle
unless a ready waiter or a stale entry of the port has a smaller count, or
the same count and is older, which puts the walk-lane response two cycles
after the last R beat of a walk that reads. A walk's waiters on a port
follow in the order of their acceptance, since a later request never has a
smaller count, except where spent flags hold some of them back (see
`Fences`_). A stale entry, which has no figure, waits at most 7 cycles
before it is due, so walk answers never hold its RETRY back for long, and
the RETRYs of a fence's window are not due before the window ends. When
the port has marked entries of a fence, the pick takes only IDs whose spent
flag is clear, and a waiter whose flag is set is answered once the marks
are done.

For example, a load of page P on the data port is accepted in cycle A, and
its walk reads two PTEs. A second load of P merges onto that walk in A+1
(L3 in A+4, count 1), and a load of page Y accepted in A+2 walks one PTE.
P's reads take 2 cycles each and Y's read 5, so P's walk finishes in A+11
and Y's in A+12. The first load of P is answered in A+11. With P's spare of
1 the second load of P counts 2 in A+11 and 1 in A+12, when Y's first
waiter has count 0, so Y goes first. All three are seen within their
figures, in A+12, A+13 and A+14.

For example, a load of page Z on the instruction port is accepted in cycle
A and walks one leaf PTE from the non-leaf cache, and a second load of Z
merges in A+1 (L3 in A+4, count 1). Loads of pages of a V=1 context whose
guest root is out of range are accepted on the same port from A+2, one a
cycle, and each walk reads nothing. Z's R beat comes in A+6, and Z's walk
finishes in A+7. The load of A+2 is due in A+7 too, and the first load of Z
is older, so it is answered in A+7 and seen in A+8, within its figure. In
A+8 the second load of Z, the load of A+2 and the load of A+3 are due, and
the second load of Z is oldest, so it is seen in A+9, within its figure as
well. From there on one load of the run is due in every cycle and the port
answers the oldest due load, so each load of the run is seen up to 2
cycles after its figure, and none is passed by a load accepted after it. No
order does better here, since from A+8 on two answers are due in every
cycle.

The front end is built from three modules, with ``vt_fe`` as its top.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - module
     - contents
   * - ``vt_fe``
     - The port arbitration, the slot key and the lookup pipeline registers
       from L0 to L3.
   * - ``vt_fe_pend``
     - The pending table, the miss queue with its age order, the choice in L3
       between a merge, a walk start and the queue, the walk start fields and
       the walk-lane answers with the age order of each port's IDs, the walk
       ages and spares, the counts and debts of waiters and stale entries,
       the fence marks and the spent flags.
   * - ``vt_fe_walk``
     - The walk entries (each walk's page, slot, epoch and state from its
       start to its free), the merge compare of the miss in L3, the pick of
       the free entry for a start and the check of ``ptw_start_rdy``, the
       walk free with the early free, and the address-fence compare with the
       per-entry cancel.

Miss queue
~~~~~~~~~~

Every miss has a pending entry, indexed by its port and ID, until it is
answered. In L3 a miss merges with a walk of the same (page, slot, epoch), or
starts a walk if a walk entry and a walker context are free. Otherwise it
queues. If a queued leader already has its (page, slot, epoch), the miss
becomes that leader's follower, and if not, it becomes a leader itself. An
age order over the leaders, kept as one bit per pair, gives the oldest leader
whose slot is LIVE with the entry's epoch and not killed in this cycle. That
leader takes the start of the cycle ahead of the miss in L3, and its followers
start with it. A miss in L3 with the leader's (page, slot, epoch) joins the
new walk, and any other miss in L3 queues behind it.

A leader keeps the walk start descriptor that it was given in L3
(``ptw_ws_l3``) in its pending entry and passes it on ``fe_wst_ws`` when it
starts from the queue, so a queued walk starts from the table that was
cached when its leader was looked up, as a walk started straight from L3
does. A table that is cached or replaced while the leader waits does not
change its start. Followers start with their leader's descriptor. For example, a miss whose level-0 table is in the non-leaf cache
reads only its leaf PTE, also when it waits in the queue for one cycle
behind a leader whose slot has just gone LIVE at the end of a sweep pass, or
for many cycles while all six walker contexts are busy.

The front end does not clear the hit bit of a kept descriptor. A descriptor
names a first-stage non-leaf table, or the host page of the first-stage root
taken from the G-stage TLB, and it can go stale only in two ways:

- The slot is retired. Every fence without an address, every hfence.gvma,
  an eviction, retire-ahead and the splinter retirement of an address fence
  retire their slots, and a retirement is the only event that invalidates
  walk-cache contents (a replacement in turn only makes room). An
  hfence.gvma flushes the G-stage TLB in its retirement cycle and covers
  every LIVE or reserved slot of the VMIDs it flushes. ``ctx_kill``
  follows one cycle after the retirement, and in that cycle every queued miss
  of the slot becomes stale, is never started and is answered RETRY, so its
  descriptor is dropped with it. A queued leader can still start in the
  retirement cycle itself, which is the same as a start from L3 in that
  cycle: the walk is killed one cycle later, before its first read returns,
  and it fills nothing.
- The page tables change under the cached table without a fence, or with
  only an address fence. Neither orders non-leaf PTEs, so the cached table
  may still be used, as it may from the non-leaf cache itself. A walk that
  starts from it and ends in a first-stage page fault walks again from the
  root.

A lookup that is in L1 to L3 when its slot is retired carries the epoch of
its L0. If that was before the retirement was visible, the miss is stale in
L3, or becomes stale with the kill if it reaches L3 in the retirement cycle.
If it was after, its non-leaf cache lookup in L1 and its G-stage root lookup
in L2 both come after the caches dropped the slot's entries. A reset clears
every leader and follower, so no descriptor survives it.

The rule for address fences and walks below therefore covers a queued start
as it stands. A queued walk started in P is compared in P+1 at the level of
its descriptor, and one started in P+1 or later reads after the fence.

The descriptor costs ``WS_W`` flops (47) per pending entry, 752 with
``ID_W`` = 3, written with the entry's other fields from the walker's own
L3 register. The queued start selects it by the same one-hot pick as the
page, slot and epoch, and ``fe_queue_start`` chooses it over ``ptw_ws_l3`` as
it does for them, so the pick path gets wider by ``WS_W`` bits but no deeper.
In the walker the descriptor's level now arrives with the page, which already
came through the pick, and the cached first-read address stays shorter than
the root address, which also needs the slot's key.

We considered clearing every kept hit bit in each cycle in which a fence is
accepted, the new entry and the lookups in L1 to L3 included. That is
correct too, but it adds nothing to the kill, and it would send every miss
queued at a fence back to the root. Address fences often come in runs, one
per page of a range, and then nearly every queued miss would lose the walk
caches.

Walk entries and walker contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk lives in two places. Its walker context holds what reading memory
needs (modes, levels, the guest-physical address, the next read address and
the read in flight), and its index is the walk's AXI ID. Its walk entry holds
what the rest of the block knows the walk by: page, slot and epoch in the
front end, and the result, the fill and the first-stage level in the walker.
Every walk index on the unit interfaces (``fe_wst_walk``, ``ptw_fin_walk``,
``fe_wfree_walk``, ``ptw_fill_walk``, the fill-done indices and
``fe_ans_walk``) and every per-walk bus (``ptw_res_all``, ``ptw_filled``,
``ptw_lvl_all``, ``ptw_s1_all``, ``fe_walk_cancel``) names an entry. Only
``ptw_rd_id``, ``axi_rsp_id`` and the AXI IDs name a context.

A walk takes a free entry and a free context at its start. It gives the
context back when it finishes, in its last check cycle (a last PTE, a fault,
or the first R beat after a cancel or kill) or on ``ptw_self_*`` for a walk
that reads nothing, and the context can start another walk from the next
cycle. The AXI ID is free then too, since a walk finishes
only with no read outstanding. The entry stays busy after the finish for
everything the finished walk still owes: its result for the waiters and for
misses that merge before it settles, its fill until the arrays have written
or dropped it, and its cancel by an address fence or a slot kill until then.
It is freed as before, three cycles after ``ptw_filled`` and after its last
waiter's answer.

A walk that is cancelled or killed before its next read is on AR is dropped.
In the cycle in which ``fe_walk_cancel`` or ``ctx_kill`` first names it, a
walk whose next read waits in its context register or in the AR queue
(``axi_rd_queued``) gives up its context, and the
context can start another walk from the next cycle. Several walks can be
dropped in one cycle. ``vt_axi`` works out the same stale bit from the same
inputs and the walker's context registers (``ptw_rd_slot_all``,
``ptw_rd_walk_all``, ``ptw_rd_stale``) and removes the queued read in that
cycle, so the read is never presented. A read already on AR stays there until
ARREADY, as AXI requires, and its walk keeps the context until the R beat.
The waiters of a dropped walk turn stale in the same cycle and are answered
RETRY by the front end from the next one, so the context is free before the
first RETRY reaches the port.

A dropped walk finishes in its drop cycle, on ``ptw_drop``, with the retry
bit set and every other field zero, so that it gives up its entry's running
state together with its context. From there on it is handled as any
cancelled walk that has finished. It fills nothing, pulses ``ptw_filled`` in
the next cycle and is freed three cycles later, or earlier by the early free,
since no request waits on it any more. No miss can join it in between, since
a cancelled walk takes no merge and a killed slot has a new epoch.

For example, ARREADY is low, the read of context 0 is on AR and the reads of
contexts 1 to 5 wait in the AR queue. A fence without an address retires
their slots, and the kill comes in cycle c. Contexts 1 to 5 are dropped in c,
their reads leave the queue and their five entries finish on ``ptw_drop``.
A miss of another slot that reaches L3 in c+1 starts on context 1, and its
read waits in the queue behind the read of context 0. The walk of context 0
finishes at its R beat.

For example, a 3-read walk in entry 4 on context 2 finishes in cycle c and
answers its first waiter. In c+1 the miss queue starts a walk in entry 7,
which the walker puts on context 2, and its first read leaves with AXI ID 2
in c+2. Meanwhile entry 4 presents its fill. A miss for the first walk's page
that reaches L3 in c+3 merges onto entry 4 and is answered from
``ptw_res_all``, although context 2 now walks for entry 7. An address fence
that matches entry 4 in its compare cycle drops the fill of entry 4 and
leaves the walk of entry 7 alone, which is compared on its own level.

There are ``WALKS`` contexts (six, one per AXI ID) and ``WALK_ENTRIES``,
twice as many entries (twelve). A finish never waits, because its entry was
taken at the start. A start needs a free context and a free entry, and the
early free below keeps the finished walks that hold entries few enough that
the entry is there whenever the context is.

Early free
~~~~~~~~~~

A finished walk normally keeps its entry until three cycles after its fill,
but the fill can wait long behind other array work. Behind the set
operations of address fences presented back to back, for example, the main
array takes about one fill in 40 cycles, and the backlog outlasts the fences.
So in every cycle in which ``WALKS`` or more finished walks hold entries
(counted from flops) and no entry is freed the normal way, the front end
frees one of them early: the lowest that no request waits on any more, whose
fill is neither presented in that cycle nor accepted and unwritten
(``ptw_fill_busy``), and that the miss in L3 does not match. The walker drops
the fill of that entry if it still holds it, with no ``ptw_filled`` pulse.

Both parts are safe. A dropped fill is only a lost cache write. A lookup that
read the set before the fill's write, or missed on the dropped fill, finds no
entry any more and starts a walk of its own, which answers it from memory.
The early-freed entry is gone by then, so no two matchable walks exist for
one (page, slot, epoch). A walk that reads nothing (a first-stage root out of
the guest-physical range) ends in a fault without a fill, and the early free
takes its entry as soon as it is needed, so a string of such walks cannot
hold entries either.

Say R walks hold walker contexts and H finished walks hold entries. A walk
gives up its context in the cycle in which it finishes, also when it is
dropped, so every busy entry holds one of them. A start can happen when R is
below 6, and it finds an entry when R + H is below 12, which holds whenever
H is at most 6. A finish or a drop moves a walk from R to H and leaves R + H
as it is, also when several walks finish in one cycle. Only a start raises R + H, by one, and only a free lowers
it. In a cycle in which H is below 6, a start finds R + H at 10 or less. In
a cycle in which H is 6 or more, an entry is freed as long as one held walk
can go, so R + H does not rise. A held walk cannot go only while a request
still waits on it, while its fill is presented or in the main array (three
walks at most, since the main array holds two operations), or while the
miss in L3 matches it (one at most). Every running walk that was not
cancelled also has a request waiting on it, and these are all different
requests. When at most five other requests are outstanding as a miss is
accepted, R plus the held walks with waiters is at most five, so if no held
walk can go, R + H is at most 9. R + H therefore stays below 12 when the
miss reaches L3. The interface specification gives the overhead figure for
such requests.

Two waits are left. A walk that a fence or a slot retirement cancels while its
read is on AR or outstanding has no waiter but keeps its context until that
read returns, so for up to one round trip after a walk-lane RETRY a miss can
find every context busy. The interface specification counts that wait as round
trip. A queued miss whose slot goes LIVE at the end of a sweep pass takes the
start of that cycle, and a miss that reaches L3 in the same cycle starts one
cycle later, which is a known issue.

Fills and array operations
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - meaning
   * - ``ptw_fill_*``, ``fill_rdy``
     - Valid-ready fill request. A 4 KiB fill goes to ``vt_arr`` and a larger
       one to ``vt_spa``. Each unit raises its ready only for its own size, and
       the top ORs them into ``fill_rdy``.
   * - ``arr_fill_done``, ``spa_fill_done``
     - Pulse in the cycle the fill's write happened or the fill was dropped,
       with its walk index.
   * - ``arr_splinter_set``, ``spa_splinter_set``
     - With a written splinter fill, its sharer set.
   * - ``fnc_fop_*``, ``arr_fop_rdy``, ``arr_fop_done``
     - Address-fence set operation: remove ``fnc_fop_mask`` from every entry
       of the page's set whose tag matches the page. ``arr_fop_done`` pulses
       in the cycle of the write.
   * - ``fnc_sop_*``, ``arr_sop_rdy``, ``arr_sop_done``
     - Sweep operation on one set: clear the columns in ``fnc_sop_mask`` (with
       ``DEDUP=0``, invalidate entries whose owner is in the mask).
       ``arr_sop_done`` pulses in the cycle of the write.
   * - ``fnc_spc_*``
     - Superpage-array address clear, applied in one cycle.
   * - ``fnc_afence_vld``, ``fnc_afence_page``, ``fnc_afence_mask``
     - From flops, valid in P+1 of an address fence (a pulse): the fenced
       page, VPN[37:0], and the target mask taken from ``ctx_fmatch`` in P.
       ``vt_fe`` compares its walks against them.
   * - ``fnc_gfl_*``
     - G-stage TLB flush of one VMID, or of all.

Operations on the main array take an SRAM read, a compare, and an SRAM write,
and hold a lock on their set from the read to the write. The fence operation
goes first, then fills, then sweeps. While ``fe_req_present`` is high, at most
one SRAM cycle in any three goes to an operation, and the lookup takes the
others. A fill's write is dropped if its slot is not LIVE or its epoch is not
the slot's epoch in the write cycle.

Main array operations
~~~~~~~~~~~~~~~~~~~~~

An operation's read takes a cycle in which ``arr_lkp_rdy`` is low, its compare
takes the next cycle, and its write takes the next cycle that the operation
rule allows. A write that is ready goes before a new read. Two operations can
be in flight on different sets, and they complete in the order they were
accepted. The rule itself is simple: an operation may take a cycle if no
request is presented, or if the two cycles before it were lookup cycles. The
init pass counts as operation cycles.

A global fill takes the ``ctx_gmask_all`` row of its slot (with the slot
itself) when it is accepted. Rule 3 removes that whole set of slots from other
matching ways, but only the slots that are still LIVE at the write are added.
``arr_splinter_set`` is the set that was added. A dropped fill still uses its
write cycle. A fill is also dropped at its write when ``fe_walk_cancel`` is
high for its walk (``op_walk_q``) in the write cycle.

The victim in the sharer build is a way that is invalid or that the fill's own
removals leave empty (lowest index first), then the PLRU way, so a changed
translation replaces its old entry instead of evicting another one.

In the tag build a lookup hits a valid way whose tag, V, VMID (when V=1) and
first-stage flag equal the request's and whose owner slot is LIVE. A global way
hits for any ASID, and any other way only for the slot that filled it (with
its ASID). Two contexts that differ only in root or mode have the same V, VMID
and ASID, so the owner compare is what keeps them apart. A fill matches a way
by the same rule, with the fill's slot in place of the requester's, and a
global fill matches every ASID as well. The first match is rewritten and the
other matches are invalidated. The superpage array matches its entries in the
same way.

The PLRU tree is a heap of ``WAYS``-1 bits. A node bit of 0 points the victim
towards the lower half, and a touch points the path away from the way
touched. A hit updates the bits at the end of L2, and an allocating fill in its
write cycle (the fill wins when both touch one set).

Superpage array
~~~~~~~~~~~~~~~

The superpage array compares and writes a fill in one cycle, so
``spa_fill_done`` comes in the cycle ``spa_fill_rdy`` is high. A fill whose
walk has ``fe_walk_cancel`` high in that cycle is taken and not written, and
so is a fill that covers the page of a superpage clear in the same cycle. Its victim is an
entry that is empty or that the fill empties, else a rotating pointer that
advances only when it is used. If two entries hit (only possible in a state the
checker flags), the lower index wins.

Walker
~~~~~~

A walk takes one cycle from its start to its first AR, two cycles from each R
beat to the next AR, and one cycle from its last R beat to its finish, so the
walk lane answers 2n+1 cycles after L3 plus the AXI round trips for a walk of n
reads. The AXI master takes one read a cycle. When a start and a check-cycle
read meet, the start goes first and the other read waits in its context's
register for a cycle, in which the start's read takes AR, so the timing
figure counts that cycle as round trip. In the cycle after each check cycle
that asks for a read, the walker pulses ``ptw_next_*``, from which the front
end counts the walk's spare (see `Walk answers`_). A first-stage root whose guest-physical address is out
of range needs no read. Such a walk never enters the check stage. It takes
a walk entry and the lowest free walker context at its start, as every walk
does, and the entry's first-stage level and first-stage bit are written as
for every start. In the start cycle the walker writes its result into the
walk entry (an implicit guest-page fault at the root's guest-physical
address, or RETRY if its slot is killed in that cycle), reports the finish
on ``ptw_self_*`` in the next cycle and frees the context from the cycle
after that. ``ptw_filled`` follows the finish by a cycle, as for every walk
without a fill. The context issues no read, so the AXI ID is never used. So
walks that read nothing never wait for one another or for R beats, and no R
beat waits for them. The front end counts such a walk as finished from the
cycle after ``ptw_self_vld``, two cycles after its start.

The AR queue of ``vt_axi`` has one entry per walker context, a valid bit
(``axi_rd_queued``), and an age order over the entries kept like that of the
miss queue. When AR is free (ARVALID low, or ARREADY high), the oldest
queued read whose walk is not stale goes onto AR for the next cycle, and if
none waits, a read requested in that cycle goes straight there. Otherwise
the request is queued. The queue keeps no addresses. It takes the address
from ``ptw_rd_addr_all`` when it presents the read, and the PTE lane of the
R beat from address bit 3 there, since the walker holds a context's read
address from the request to the R beat. A queued read of a stale walk leaves
the queue in the cycle its walk is dropped.

Two walk caches sit under the walker. The VS-stage non-leaf cache
(``vt_nlc``, 32 entries in flops) is keyed by slot, table level and the page
bits above that level, and holds the host PPN of the next table. It is looked
up in L1 and the deepest level that hits gives the walk start descriptor in
L3. It never holds the root level, nor a table reached through a non-leaf PTE
with G set. The G-stage TLB (``vt_gtlb``, 64 entries in flops, absent when
``HYP=0``) is keyed by VMID and guest page at the leaf's size and holds the
host PPN, the G-stage permissions and the size. It has two compare ports: the
first-stage root's guest-physical address in L2, which gives a nested walk's
start descriptor, and the check cycle, where every VS-stage table address and
the final guest-physical address are looked up, so a hit costs no read. Both
caches replace by a rotating pointer, are filled only by walks that are not
stale, and lose a killed slot's entries (``vt_nlc``) or a flushed VMID's
entries (``vt_gtlb``) at the end of the kill or flush cycle, with lookups in
that cycle already missing.

A walk that started from a cached table and ends in a first-stage page fault
walks again from the root. The page tables may have changed under the cached
pointer without a fence, and the fault must come from the tables in memory.

The walker keeps the first-stage level of every context in ``wk_s1_lvl``
for the check cycle, and a copy for every walk entry in ``ent_s1_lvl``, which
it shows on ``ptw_lvl_all``, with ``ent_has_s1`` on ``ptw_s1_all``. Both are
written in the same cycles, the copy at the entry of the walk that the
context runs. The level is set at the start, to the top level of the first-stage mode (2 for Sv39, 3
for Sv48) for a start at the root or from the G-stage TLB's root entry, and
to the descriptor's level for a start from the non-leaf cache. The check
cycle of a first-stage non-leaf PTE at level l sets it to l-1, which is
visible from the next cycle. A first-stage leaf leaves it at the leaf's
level, and G-stage reads, for a table address or for the final address,
never change it, so a finished walk shows the level of its own first-stage
leaf until its entry starts another walk, also while its context already
walks for another entry. A restart from the root sets it back to the top
level. A walk without a first stage keeps ``ptw_s1_all`` low.

``fe_walk_cancel`` acts like ``ctx_kill`` of the walk's slot, for that walk
alone. A running walk becomes stale on its context and fills neither array
nor walk cache. It finishes at its next R beat with the retry bit set, or is
dropped if its next read is not on AR. A fill that a finished walk holds is
dropped with ``ptw_filled``. The context
reads the cancel bit of the entry it runs, so a cancel of a finished walk
never reaches the walk that its context has started since. In the cycle a
walk starts the cancel bit of its entry is low, and the start wins.

The walker presents fills oldest first, in the order their walks finished.
An age order over the walk entries, kept like that of the miss queue, marks a
walk younger than every other entry when it finishes with a fill, so its fill
can be presented from the next cycle, and the oldest entry that holds a fill
is presented. A later finish is younger, so the presented fill stays the same
until it is accepted or dropped, and the next one is presented in the cycle
after that. A free of the entry, which can come early (see
early free above), drops a fill that the walker still holds, and a fill
that is presented or accepted is never dropped that way.

A walker fill that is waiting for ``fill_rdy`` can be replaced by the next one
in the cycle after its slot is killed or its walk is cancelled. Otherwise the
fill's fields are stable until it is accepted. If the kill comes in the cycle the fill is accepted, the
array drops the fill by its epoch, and if the cancel comes then, the array
drops it by ``fe_walk_cancel`` at its write (``vt_spa`` in the same cycle).

The walker is built from three modules, with ``vt_ptw`` as its top. The PTE
fields and the page-table arithmetic that they share are in
``vt_ptw_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - module
     - contents
   * - ``vt_ptw``
     - The walker contexts (each running walk's entry, page, slot, modes,
       levels, next read address and state), the walk entries (page, slot,
       epoch, first-stage level, result and fill), the walk start with the
       pick of a free context, the check-stage registers that take the R beat
       and its context's entry, the read issue, the drop of stale walks and
       the finish of their entries, and the fill queue and presentation.
   * - ``vt_ptw_step``
     - The check cycle, all combinational: the PTE checks, the next address in
       either stage, the use of the G-stage TLB lookup of the address that the
       PTE leads to, the choice between the next read, a finish and a walk from
       the root, the walk result and the walk-cache fills. Its path from the
       check-stage registers through the G-stage TLB compare to the next read
       address and to the walk-cache fills is the walker's deepest.
   * - ``vt_ptw_cache``
     - The non-leaf cache, the G-stage TLB and the lookup pipeline that turns
       their L1 and L2 lookups into the walk start descriptor in L3.

Retirement rules
~~~~~~~~~~~~~~~~

Every retirement, whether by a fence, an eviction or retire-ahead, raises
``ctx_kill`` for the slot. A killed walk fills neither the arrays nor a walk
cache, and when a kill and a non-leaf cache write for the same slot meet in
one cycle, the clear wins. The epoch is four bits wide. It must be at least
two, because a lookup can see two retirements of its slot before L3 and would
otherwise come back to its own epoch. The G-stage TLB flush of an hfence.gvma
must take effect no later than two cycles after the retirement, so
``fnc_gfl_vld`` is raised in the same cycle as ``fnc_retire_vld`` and the
G-stage TLB drops the VMID's entries at the end of that cycle.

The walk caches must not take an old entry back in the cycles between the
flush and the kill. The G-stage TLB drops a fill of a VMID in the cycle in
which it flushes that VMID, and the walker writes no walk-cache entry from a
check cycle in which the walk's slot is killed, the walk is cancelled or it
is already stale. For an hfence.gvma accepted in P, a G-stage fill written
up to P is removed by the flush in P+1, one from a check cycle in P+1 meets
the flush and is dropped, one in P+2 meets the kill, and from P+3 on the walk
is stale. So no walk that read a G-stage leaf before the fence leaves it in
the G-stage TLB, and a lookup of the VMID from P+2 on cannot find it.

Fences
~~~~~~

``vt_fnc`` takes one fence at a time. Say it is accepted in cycle P. A fence
without an address and every hfence.gvma retire their targets
(``ctx_fmatch``) in P+1, and ``ctx_kill`` follows in P+2, so every walk,
queued miss, waiting answer and held fill of a target is cancelled or answered
RETRY. A queued miss drops its kept walk start descriptor with it, and one
that starts in P+1 is killed in P+2 (see the miss queue). The targets are
matched in P+1, not in P. A slot that took its key in P
is LIVE in P+1 and is retired with the others, which matters because a global
superpage fill written in P+1 takes the sharers of P+1 and can include it. An address fence retires nothing in P+1 and advances no epoch. It
removes its page from both arrays and cancels only those walks of its targets
whose first-stage leaf can map the fenced address (see the next section).

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - fence
     - P
     - P+1
     - P+2
   * - sfence.vma or hfence.vvma without an address
     -
     - targets retired
     -
   * - sfence.vma or hfence.vvma with an address
     - set operation offered
     - superpage clear, walk compare in ``vt_fe`` (``fnc_afence_vld``)
     - ``fe_walk_cancel`` of the matching walks, splintered LIVE targets
       retired
   * - hfence.gvma, with or without an address
     -
     - targets retired, ``fnc_gfl_vld``
     -

The set operation removes the target bits from the entries of the page's set
whose tag matches (with ``DEDUP=0`` it invalidates those whose owner slot is a
target), and the superpage clear does the same for entries that cover the
page. The targets stay LIVE with their epochs and their other entries, and
the superpage array clears no whole column for them.

What keeps an old leaf from coming back is the walk cancel. A fill of a walk
that read the leaf before the fence is written in one of four ways, and each
is covered:

- In the fence's own set. Such a fill was accepted before P and holds the
  set lock, so the set operation reads the set after the fill's write,
  whenever that comes, and removes the entry.
- In the superpage array, up to P+1. An entry written up to P is removed by
  the superpage clear in P+1, and in P+1 the clear wins over the fill.
- As a piece of a larger first-stage leaf in another set or another
  superpage entry, up to P+1. Its splinter flag is visible in P+2, and the
  slot is retired in P+2 (see below).
- In P+2 or later, in either array. ``fe_walk_cancel`` is high from P+2 on,
  so the fill is not written.

The splintered targets are retired in P+2 and not in P+1, because a splinter
fill written in P+1 sets its flag only in P+2 and we must see that flag. The
retirement takes ``ctx_fmatch``, the LIVE states and the splinter flags of
P+2, not the mask of P, because a global superpage fill in P+1 can add a slot
that was allocated in P (LIVE from P+1) and set its flag too. That
retirement is a real one, with an epoch advance and ``ctx_kill`` in P+3, and
it drops every walk, queued miss and answer of the slot as for a fence
without an address.

The same slot is the reason why, in P+1, ``vt_spa`` does not write at all a
fill that covers the cleared page. Clearing only the mask bits of P from it
would leave the new slot's bit in an entry that holds the old leaf. Main-array
fills cannot meet this case, because a fill takes its ``ctx_gmask_all`` row
when it is accepted, before P, and no fill is accepted from P until the set
operation has written.

A splinter fill is a written fill whose size is smaller than its walk's
first-stage leaf, so a walk without a first stage never makes one. It sets the
flags of the slots it added (``arr_splinter_set``, ``spa_splinter_set``), which
are visible from the next cycle. A slot's flag is cleared when the slot is
allocated and when it leaves SWEEPING, and the clear wins over a set in the
same cycle, so a slot that goes LIVE for a new key, or for its reservation,
starts with a clear flag.

The set operation is offered in the accept cycle, with the page taken from
``fence_addr`` and the mask from ``ctx_fmatch``. Until the fence is taken,
``fnc_fq_*`` follow the fence port, so the slot table answers for the fence
being presented. This puts a combinational path from the fence port into the
main array's grant, which we accept because a set operation offered in P+1
could miss the acknowledge limit (see below). After P the page and mask come
from registers and stay stable until ``arr_fop_rdy``.

The acknowledge follows the last change. A slot change or a superpage clear in
cycle c is acknowledged no earlier than c+4, because a lookup accepted in c
still saw the old state in L0 and answers in c+3. The set write uses the SRAM
cycle c, so no lookup is accepted with it, and c+3 is enough there. A fence
that has no target is acknowledged in P+5 without an address and no earlier
than P+6 with one. With ``HYP=0`` the two hfence types have no targets, no set
operation and no flush, and are also acknowledged in P+5.

A fence with targets also waits for the RETRY answers that it causes,
because each of them must reach its port before the acknowledge. Its
requests turn stale from P+2 to P+5: by the kill in P+2, by the cancel of an
address fence's walks in P+2, by the kill of splintered targets in P+3, and
in L3, where a miss accepted before the new epoch was visible meets it (up
to P+4 after the retirement in P+1, up to P+5 after the splinter retirement
in P+2). So ``vt_fnc`` raises ``fnc_stale_mark`` from P+2 to P+5 when the
retirement in P+1 or the walk compare has a target, and from P+3 to P+5 when
only the splinter retirement in P+2 has one. ``vt_fe_pend`` marks every
entry that turns stale while it is high, and clears the mark with the
entry's answer. A request that turns stale in the window for another reason,
such as a retirement by the slot table, is marked as well. The acknowledge
then also waits for its RETRY, and in exchange the marking needs no slot
masks. ``fe_fence_stale`` is a flop that is high exactly while some entry is
marked. ``vt_fnc`` decides the acknowledge only after the window and only
with ``fe_fence_stale`` low, so the last RETRY reaches its port at least one
cycle before ``fence_ack``, and a fence with targets is acknowledged in P+7
at the earliest.

In the window the walk lanes keep their usual order (see `Walk answers`_),
and marked entries go by their counts like other stale ones. A miss gets its
pending entry at the end of L3, so its first walk-lane answer comes in the
next cycle at the earliest, four cycles after its acceptance, also when it
joins a walk in that walk's check cycle.

From P+6 on, a walk answer can still go ahead of the marks, but each ID of a
port only once. ``vt_fe_pend`` keeps a spent flag for every port and ID. The
flag is set when the ID is answered on the walk lane from P+6 on while its
port has a marked entry. It stays set through the answer, so a new request
with that ID inherits it, and every flag of a port is cleared once the port
has no marked entry. From P+6, while a port has a marked entry, it
answers in this order:

1. of its ready waiters with a clear flag, the one with the smallest count,
   the oldest first among equal counts, where the first waiter of the walk
   that finishes now is the oldest of the walk's waiters on the port whose
   flag is clear,
2. a marked entry, lowest ID first.

Waiters with a spent flag and stale entries that are not marked wait until
the port has no marked entry. A waiter passed over in the meantime keeps
counting down, and once the marks are done it goes in the usual order.

Every answer from P+6 on of a port with a marked entry sets one clear flag,
and the port has eight IDs, so its marked entries are answered within eight
cycles, by P+13, and no entry is marked from P+14. The last RETRY reaches
the port in P+14, and the acknowledge comes in P+15 at the latest.

For example, take a load of page Y on the instruction port whose walk reads
one PTE, and seven loads of page X on the same port that share one walk,
which an address fence cancels in P+2 while X's root read is still
outstanding. The seven waiters of X turn stale and are marked in P+2, and
the port answers three of them in P+3 to P+5. If Y's R beat comes in P+5,
Y's walk finishes in P+6 and Y's ID has a clear flag, so Y is answered in P+6
and seen in P+7, two cycles after its R beat as without the fence, and the
last four RETRYs follow in P+7 to P+10. The acknowledge reaches P+15
when eight answers are due on one port from P+6, for example requests of one port that
a retirement by the slot table turns stale in P+5 while walks of the port's
other IDs finish one a cycle from P+6.

A request whose walk answer waits behind a mark has a spent ID, so it was
accepted after an answer to its ID in P+6 or later, in some cycle a. In
every cycle from P+6 until the request could first be answered, its port
answered a mark or a request with a clear flag, and no walk-lane answer
comes earlier than four cycles after acceptance. If the request could first
be answered in a+5 or later, the answers of a to a+4 are of requests
accepted before a, since the block accepts one request a cycle, and with a
mark still left at least six other requests were outstanding at a, so the
walker figure does not apply. If it could be answered in a+4, the four
answers of a to a+3 and the marks left in a+4 were all outstanding at a, so
under the figure's condition exactly one mark is left, and it is answered in
a+4. Such a request merged onto a finished walk in L3 in a+3, so its figure
counts the walk's reads with their whole round trips (a walk that reads
nothing as one read of round trip zero): it is due in a+5 on the lane at
the earliest, seen in a+6. Its count is never more than its slack, and may
make it due in a+4 already, so from a+5 it goes in the usual order and
keeps the bound of the timing section, as any waiter does.

Address fences and walks
^^^^^^^^^^^^^^^^^^^^^^^^

An address fence orders only the first-stage leaf PTEs that map its address
(a non-leaf change needs a fence without an address, as the privileged
specification says). A walk must therefore be cancelled if it read such a
leaf before the fence, or may still return one that it read before the
fence. The leaf that a walk reads is at its current first-stage level or
below, and a leaf at level l maps the naturally aligned block of 4 KiB times
512^l around the walk's page. We call that block the walk's region. It is
512 GiB at level 3, 1 GiB at level 2, 2 MiB at level 1 and the page itself at
level 0, and the fenced address is in it when the page-number bits from
``LEVEL_INDEX_W`` times l up to bit 37 are equal. ``LEVEL_INDEX_W`` (9, the
page-number bits a table level indexes) and ``LEVEL_W`` (2, the width of a
level field) are in ``rtl/vt_defs.vh``.

So the region starts at the largest leaf the walk's first-stage tables can
hold (1 GiB for Sv39, 512 GiB for Sv48, although the arrays keep a 512 GiB
leaf in 1 GiB pieces), or at the level of the non-leaf cache descriptor that
the walk started from, and it narrows by one level with every first-stage
non-leaf PTE read. A finished walk compares at its own first-stage leaf,
never at the combined or splintered size it fills. For example, a 2 MiB
first-stage leaf over 4 KiB G-stage pages fills 4 KiB entries but compares
2 MiB, and an Sv48 terapage fills a 1 GiB piece but compares 512 GiB. Narrowing
on a non-leaf PTE read before the fence is allowed because the fence does not
order non-leaf PTEs, and for the same reason the non-leaf cache keeps its
entries across an address fence.

The compare sits in ``vt_fe_walk`` in P+1. For every walk entry w that is
busy in P+1 and not freed in that cycle, running or finished, it computes

    hit[w] = ``fnc_afence_vld`` and ``fnc_afence_mask``\[slot(w)] and
    ``ptw_s1_all``\[w] and (page(w) XOR ``fnc_afence_page``) is zero in bits
    37 down to ``LEVEL_INDEX_W`` times ``ptw_lvl_all``\[w],

where page(w) and slot(w) are the front end's own walk fields, and registers
it (``fe_afence_hit``). Every input comes from a flop, and the logic is a level decode, a 38-bit
XOR and mask, a 38-input zero detect, a 16-to-1 slot select and an AND, about
ten gates, far inside the cycle. In P+2 the registered bit raises
``fe_walk_cancel`` and sets ``fe_walk_dead``, which holds the cancel until the
walk is freed. ``fe_walk_dead`` is set by that bit or by a kill even in the
cycle the walk is freed, and only a start clears it, with priority over a
set. A dead bit left on a free walk does nothing, because ``fe_walk_cancel``
is gated by the busy bit, which is low in the start cycle.

The level of a start from the non-leaf cache is the level of the first
first-stage PTE that the walk reads, which is the level of the cached table.
For example, under Sv39 a cached level-1 table for VA 0x4000_0000 lets a walk
for VA 0x4000_1000 start by reading the level-1 PTE, so its level is 1 and
its region is the 2 MiB block at 0x4000_0000. That PTE can be a 2 MiB leaf
that maps a fence at 0x4010_0000, which the compare then catches. The level
shown on ``ptw_lvl_all`` is never below the level of the next first-stage PTE
that the walk will read.

Walks that start in P+1 or later are not compared, and need not be. Their
first read is on AR in P+2 at the earliest, after the fence was presented,
so it returns the new leaf. That also holds for a start in P+1 or later from
a non-leaf cache descriptor looked up before the fence, straight from L3 or
kept in the miss queue for any number of cycles, because the descriptor
holds a non-leaf PTE. A walk started in P is in the registers in P+1 and is
compared, which can cancel more than needed but never less.

A walk without a first stage (``vsatp`` Bare under V=1) never matches.
hfence.vvma orders only first-stage PTEs, so such a walk goes on, fills and
answers OK. The set operation and the superpage clear still remove its
slot's entries for the page, which is allowed, since a fence may remove
more than it covers.

Only walks of target slots are compared. A walk of a slot s that reads a
global leaf fills the ``ctx_gmask_all`` row of s, which can hold a target
slot t that is not s. When the fence names no ASID every slot of that row is
a target, so s is compared too. When the fence names an ASID, the privileged
specification leaves global mappings unordered, so the walk of s may fill
its old global leaf for t as well, and we let it.

The table follows a walk m whose region holds the fenced address and a walk
n whose region does not, both of target slots.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - cycle
     - walk m
     - walk n
   * - P
     - The fence is accepted. m runs on, and a check cycle in P can narrow
       its level (seen by the compare in P+1), finish it and answer its
       first waiter on each port.
     - The same.
   * - P+1
     - The compare reads m's level as registered at the end of P and finds
       a match. A check cycle of m in P+1 still runs normally: it can finish
       m with an OK result and answer its first waiters (the answer comes
       before the acknowledge, so it may be old). A fill of m accepted by
       ``vt_spa`` in P+1 is written, and the superpage clear in the same
       cycle wins if the entry covers the page.
     - The compare finds no match.
   * - P+2
     - ``fe_walk_cancel[m]`` is high. ``vt_fe`` does not let a miss in L3 join
       m, turns every request waiting on m stale, and answers RETRY for m in
       this cycle. The walker finishes a check cycle of m with the retry bit,
       drops a held fill with ``ptw_filled`` and presents another fill from
       P+3. ``vt_arr`` drops a write of m's fill, and ``vt_spa`` does not write
       it.
     - Nothing changes.
   * - P+3 on
     - ``fe_walk_dead[m]`` holds the cancel. m finishes at its next R beat
       with the retry bit and fills nothing, or in P+2 if its next read is
       not yet on AR, which is then never presented. A fill of m in either of
       ``vt_arr``'s two operation slots is dropped at its write. The stale
       waiters are marked and answered RETRY, one per port and cycle, before
       the acknowledge.
     - n runs on, fills and answers its waiters OK, also after the
       acknowledge, because its leaf does not map the fenced address.

The other holders of work fare as follows.

- A finished walk whose fill is not yet written compares at its leaf level,
  and if it matches, its fill is dropped wherever it is: held in the
  walker, waiting for ``fill_rdy``, or in a ``vt_arr`` operation slot, read
  or compared but not written. Its remaining waiters get RETRY. A fence
  that arrives between a walk's last PTE read and its fill therefore
  leaves the leaf unfilled. The walker context that ran it may already run
  another walk by then, in another entry, which the cancel does not touch
  unless that entry matches too.
- A splinter fill of m in the other operation slot, for another set of the
  same leaf, used to be dropped by the epoch advance. It is now written up
  to P+1, and then its splinter flag retires the slot in P+2, or it writes
  from P+2 on and is dropped by ``fe_walk_cancel``. No piece of the leaf can
  be written after the retirement check.
- Queued misses are not touched. They have read nothing, and the descriptor
  that a queued leader keeps names a non-leaf table, which the fence does not
  order. A leader that starts from the queue in P is compared in P+1 at its
  descriptor's level, like a start from L3 in P.
- A miss in L1 to L3 keeps its epoch, since an address fence advances none.
  In L3 in P or P+1 it can join m and becomes stale with m's other waiters
  in P+2. From P+2 on it cannot join m and starts a new walk or queues, and
  the new walk reads after the fence. A miss in L3 in P that starts a walk
  from a non-leaf cache descriptor is compared in P+1 at the descriptor's
  level, and one that starts in P+1 is not compared.
- Walk answers not yet delivered become RETRY for waiters of m and stay as
  they are for waiters of n.

An Sv48 walk under a terapage shows the extreme case. Its leaf is at level 3,
so it compares 11 page-number bits (the 512 GiB block) even though it fills
the 1 GiB piece that holds its page. An address fence anywhere in the same
512 GiB cancels it, and a piece that it already wrote is splintered, so the
slot retires in P+2.

The acknowledge is decided by the set operation, the superpage clear, the
retirement in P+2 and the marked stale requests (see `Fences`_). The cancel
is in place from P+2, before the earliest acknowledge in P+6. Fills of
cancelled walks still take their SRAM read and write, which the operation
rule already counts, so the hit bound of 5 cycles is unchanged.

Worst case of an address fence
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An address fence waits for its set operation and for the RETRY answers of
its marked requests, and the later of the two sets the acknowledge. The
marked requests give the longer case, 15 cycles, one inside the limit.

The set operation goes before fills and sweeps in ``vt_arr``, and from the
cycle it is offered until it has written, no fill or sweep starts a read. It
can still wait for the two operations already in flight, one of which may hold
its set. The longest case is 11 cycles from presentation to ``arr_fop_done``
and 14 cycles to ``fence_ack``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - event
   * - P-2
     - A fill reads the fence's set. The request ports are idle.
   * - P-1
     - A sweep operation reads another set.
   * - P
     - The fence is presented and accepted. Its set is locked and both
       operation slots are busy. The ports are busy from P on.
   * - P+2
     - The fill writes (one operation cycle in three).
   * - P+5
     - The sweep operation writes.
   * - P+8
     - The set operation reads.
   * - P+11
     - The set operation writes (``arr_fop_done``).
   * - P+14
     - ``fence_ack``.

Nothing longer is possible. At P the set operation finds at most two
operations ahead of it and none can join them, so the array needs four SRAM
cycles: two writes, then the set read and the set write. While requests are
presented these are three cycles apart, and the first comes no later than P+2
because the read in P-1 blocks only P and P+1.

Marks are set only up to P+5, and a port has eight IDs. From P+6 a port
with a marked entry answers, in each cycle, a marked entry or a request
whose spent flag is clear, and sets that ID's flag. After eight such cycles
no flag of the port is clear, so the last mark is answered in P+13 at the
latest and seen at the port in P+14, the front end's flop
``fe_fence_stale`` is low in P+14, and ``fence_ack`` comes in P+15. The
case needs eight answers due on one port from P+6, for example eight
requests that a retirement by the slot table turns stale in P+5, or marked
requests and walks of the port's other IDs finishing one a cycle from P+6.

The array checker asserts the 11 cycles to ``arr_fop_done`` in the
main-array unit test and every top-level test. In every top-level test the
fence checker asserts the 16-cycle limit and that no entry is marked when
``fence_ack`` rises, and the front-end checker asserts that exactly the
entries that turned stale in the window are marked, that every walk-lane
answer is the one that the order of `Walk answers`_ gives, with the spent
flags after the window, that a walk's waiters on a port are answered oldest
first while the port has no marked entry, and that no entry is marked from
P+14. With marks on the port the oldest-first rule does not hold, since a
spent flag can keep an older waiter of a walk behind the marks while a
younger one with a clear flag is answered. The checker keeps the walk ages
and spares, the counts and debts of queued requests, waiters and stale
entries, and the spent flags itself, from the starts, merges,
``ptw_next_*`` pulses, finishes on ``ptw_fin_*``, ``ptw_self_*`` and
``ptw_drop``, stale entries and answers it sees, and asserts that the
design's ages, spares, counts and debts equal them. ``make formal`` proves
the 16-cycle limit at 4 sets, 4 ways and 4 slots, assuming the front end's
side: ``fe_fence_stale`` is low once ``fnc_stale_mark`` has been low for
eight cycles (one answer a cycle for each ID of a port). The front-end
proof shows that side at its size of two IDs a port, where it is two
cycles, together with the answer order, against walk ages and spares,
counts, debts and spent flags that its top keeps itself, and that the
design's equal them. Its walker can finish a walk on ``ptw_self_*`` in the
cycle after the start, drop any number of running walks that are
cancelled or whose slot is killed, and report a read after the first for
any running walk. At two IDs a port the lane is never busy long enough for
a stale entry's count to run out, so a stale entry with a count of zero is
checked in simulation only. Of the oldest-first order of a walk's waiters
the proof shows the part that the check-cycle answer gives. That a later
waiter of a walk never has a smaller count needs that a miss merges with at
most one walk, which the proof does not show in time, so the rest is
asserted by the checker alone. Run by hand with
the limit lowered, the fence proof passes at 15 cycles and fails at 14. With ``fe_fence_stale`` held low it
passes at 14 and fails at 13, the set operation's case above.
