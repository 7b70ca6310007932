Design review
=============

The plan was reviewed twice before and during the RTL work. The changes to
address fences, to the walker contexts, to the fence RETRY order, cancelled
reads and the agent's reset, and to walk-lane counts and dropped walks were
each reviewed once more before their RTL, and the changes to walk answers
beside a fence's marks and to the walk-lane order twice. Each review read
the plan or specification against the requirements and worked concrete cases
through it. Each finding below is a case that failed, with its fix and the
test or run that checks it. Every top-level test of the TLB named below is
in the test list and runs in ``make test-top`` (default build) and ``make
test-top-variants`` (the other builds that the list gives it), and none of
them is on the known-failure list unless its row says so. The
shootdown agent's plan had a review of its own, in the last table.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - A fill and a sweep that had both waited took four SRAM cycles in a
       row, so a hit presented then was answered after 7 or 8 cycles. Two
       ports presenting together plus a sweep gave 6.
     - high
     - While a request is presented, at most one SRAM cycle in any three goes
       to an array operation. Round robin between the ports then bounds every
       hit at 5 cycles.
     - the latency check on every hit of every top-level test,
       ``hit_latency`` and ``hit_latency_busy`` (both ports every cycle
       during sweeps, fills and address fences)
   * - 2
     - Each finishing walk took a fill read, a fill write and one port skip
       per waiter, so hits fell to about 0.79 a cycle with six short walks.
     - high
     - Walk outcomes have their own walk lane on each response port.
     - ``hit_latency`` (200 accepted requests in 200 cycles with six walks
       in flight)
   * - 3
     - The 3-cycle budget per read counted only the gap between reads. A
       one-read walk took 7 cycles against 3.
     - high
     - The first read issues the cycle after L3, the walk caches are looked
       up in the lookup pipeline, and a walk answers two cycles after its
       last R beat.
     - ``walk_overhead`` (walks of 1, 3, 4, 15 and 24 reads),
       ``walk_overhead_six`` (six at once, with AR waits)
   * - 4
     - A store from one VM hit a shared entry whose page was read-only in the
       G stage and needed a guest-page fault with its own guest-physical
       address, which a shared entry does not hold.
     - high
     - A hit that fails only the G-stage check is handed on as a miss, and
       the walk reports the address.
     - ``gstore_shared``
   * - 5
     - A lookup in L1 when a fence retired its slot missed, walked, and
       filled after the slot had been swept and given to another context.
     - high
     - Lookups carry the epoch sampled in L0. A stale miss at L3 or at walk
       start answers RETRY, walks keep their epoch, and every retirement
       kills the slot's waiting requests and walks at once.
     - ``retire_walk_in_flight``, ``fence_around_miss``, ``rev_evict_walk``
       and ``mc_evict_reuse``
   * - 6
     - A global fill set the sharer bit of a context of the same VMID whose
       first stage was Bare, which then got a guest-virtual translation for a
       guest-physical address.
     - high
     - A global fill adds only LIVE slots of the same V and VMID whose first
       stage is not Bare. In the tag build a global entry matches only
       contexts with a first stage.
     - ``global_bare_context`` and ``rev_tag_bare``
   * - 7
     - A global splinter fill set the splinter flag of the walking slot only,
       so an address fence left another sharer's piece in place.
     - high
     - A splinter fill sets the flag of every slot in its sharer set.
     - ``afence_splinter`` and ``splinter_fence``
   * - 8
     - In the tag build, sfence.vma of all ASIDs retired every V=0 slot, but a
       global entry stayed until the sweep reached it and a new ASID hit it.
     - high
     - Tag-build entries keep the filling slot's index and match only while
       that slot is LIVE. The sweep clears them by that index.
     - ``fence_global_tag``, ``fence_forms`` and ``random`` on the
       ``DEDUP=0`` build
   * - 9
     - With no FREE slot, every request of a new context retired another
       slot, and the context ended up LIVE in three slots.
     - high
     - The first request reserves the retired slot for its key, later
       requests join the reservation, and the slot goes LIVE for that key.
     - ``slot_exhaust`` and ``slot_exhaustion`` (20 contexts, back-to-back
       requests)
   * - 10
     - A miss matched a walk in the cycle the walk finished and freed its
       entry, so it was never answered.
     - high
     - A finished walk stays matchable with its result until three cycles
       after its fill is written, and such a miss is answered from the
       result.
     - ``walk_finish_race`` and ``miss_around_finish``
   * - 11
     - The retire-ahead rule counted only FREE slots and retired seven slots
       in a row during one sweep. V=0 keys took one slot per VM.
     - medium
     - Retire ahead only while FREE, RETIRED and SWEEPING slots number fewer
       than two. V=0 keys zero VMID and the G-stage root.
     - ``slot_exhaustion``, ``retire_ahead`` and the slot-table checker
   * - 12
     - The full-size design would exceed the 40,000-cell layout budget with
       no way to shrink it.
     - medium
     - Every table size is a parameter, with the required sizes as defaults.
     - ``make synth`` at full size, ``make synth-units`` and the unit
       layouts of ``make pnr``. Not every unit layout has finished, and the
       README lists those that have.
   * - 13
     - Two superpage fills for different 4 KiB pages of one 2 MiB page used
       different main-array sets, so the set lock did not order them.
     - low
     - The superpage array compares and writes in one cycle.
     - ``super_fill_pair`` and ``superpage_back_to_back``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 14
     - A slot was evicted, with no fence, while its walk was in flight. The
       walk went on and wrote a non-leaf cache entry for the slot, which the
       slot's next owner then used.
     - high
     - Every retirement, whatever its cause, marks the slot's walks stale in
       the cycle it happens, and a stale walk fills neither array nor walk
       cache.
     - ``evict_walk_in_flight``, ``rev_evict_walk``, ``mc_evict_reuse``,
       the kill phase of ``make test-ptw``, and the ``make model`` runs
       ``protocol`` and ``case1_plan``
   * - 15
     - With every slot RETIRED or SWEEPING and none LIVE, a new context found
       nothing to retire, got no reservation, and was never restarted.
     - high
     - A new context first reserves an unreserved RETIRED or SWEEPING slot. If
       every such slot is reserved and none is LIVE, the request is answered
       RETRY.
     - ``rev_no_live``, ``mc_no_slot``, and the ``make model`` runs
       ``protocol_one_slot`` and ``case2_plan``
   * - 16
     - hfence.gvma did not reach a request that waited on a reserved slot
       with a G-stage result taken earlier, which then walked an old table.
     - high
     - Fences match reserved keys too, and the requests waiting on a matching
       reservation get RETRY.
     - ``rev_gvma_reserved``, ``mc_gvma_sweep_end``, and the ``make model``
       runs ``protocol`` and ``case3_plan``
   * - 17
     - A non-canonical address aliased a cached page, because entries hold
       only 38 page-number bits, and hit instead of faulting.
     - high
     - The full address is checked against the context's mode in L2. A
       failing address never hits and never joins a walk.
     - ``rev_noncanon`` and ``fault_range``
   * - 18
     - In the tag build, a Bare-first-stage context and a paged context of one
       VM, both with ASID 0, hit each other's entries.
     - high
     - Tag-build entries also store the first-stage-present flag, which must
       equal the context's for a lookup or a fill replacement to match.
     - ``rev_tag_bare`` on the ``DEDUP=0`` build
   * - 19
     - A 1 GiB fill over a slot's 2 MiB entry did not remove the 2 MiB entry,
       and a later lookup hit both and ORed their frames.
     - high
     - For superpage fills a tag match is an overlap: only the page bits
       above the larger size are compared, so the fill removes its sharers
       from every overlapping entry.
     - ``rev_super_replace``

Review of address fences that spare unrelated walks
---------------------------------------------------

An address fence no longer advances the epochs of its targets. It cancels
only the walks whose first-stage leaf can map the fenced address, judged at
the level each walk has reached. The specification of that change was
reviewed before its RTL. The Murphi runs named below belong to ``make
model``, which runs outside CI, and their last results are on the protocol
models page.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 20
     - Sv48, V=0, a global 512 GiB leaf shared by contexts A and B. A's walk
       read the old leaf before the fence. The fence (no ASID) is accepted in
       P, and B's first request takes a FREE slot in P. In P+1 ``vt_spa``
       writes A's global fill with B's new slot in its sharers. If the piece
       covers the fenced page and the clear removes only the mask bits of
       P, B keeps the old translation after the acknowledge.
     - high
     - In the clear cycle ``vt_spa`` does not write a fill that covers the
       cleared page. The splinter retirement in P+2 takes ``ctx_fmatch`` of
       P+2, so a piece elsewhere that set B's flag retires B's slot too.
     - ``afence_global_new_slot`` (Sv48 and Sv39, default and ``DEDUP=0``
       builds) checks the cycles on either side. B's first request was
       accepted in P-1 or P+1 and never in P (0 of 21 cases in each mode, in
       a run of the default build, seed 1), because the fence's set operation
       takes the SRAM cycle of P. The case itself is not reached at the
       ports.
   * - 21
     - A splinter fill written in P+2 of an address fence that spared its
       walk sets the flag too late for that fence. The interface said the
       context stopped holding a split page after that fence, so a RETRY
       from the next address fence looked forbidden.
     - medium
     - A context holds a split page until a fence without an address or an
       hfence.gvma retires it. An address fence no longer ends it.
     - ``afence_split_twice``
   * - 22
     - The interface did not say when a split answer counts. A walk
       answered in P+1 whose piece is written in P+1 retires the slot in
       P+2, and a model that judged the split state at P flagged the RETRY.
     - medium
     - Walk-lane answers up to P+2 count for a fence accepted in P.
     - ``afence_split_window``
   * - 23
     - The lifetime of the splinter flag was not specified. A flag kept
       across a reuse of the slot, or set by a G-stage piece of a context
       without a first stage, would retire a context that never held a
       split page.
     - medium
     - A splinter fill is one smaller than its walk's first-stage leaf. The
       flag is cleared when the slot is allocated and when it leaves
       SWEEPING, with the clear winning, and the retirement samples LIVE
       and the flags in P+2. The slot-table checker asserts both.
     - ``afence_flag_reuse``, ``afence_gonly`` and the slot-table checker
   * - 24
     - A finished walk matched in P+1 and was freed in P+2, when its dead bit
       was set. Without a rule for that cycle the bit could cancel the next
       walk on the same index.
     - medium
     - A start clears ``fe_walk_dead`` with priority over a set, and
       ``fe_walk_cancel`` is gated by the busy bit. The front-end checker
       asserts that a walk is never cancelled in its start cycle.
     - ``afence_free_race`` and the front-end checker
   * - 25
     - The interface said that requests outside the region are answered
       from their walks and that queued misses keep running, which is false
       for a context that holds a split page and is retired.
     - medium
     - Both statements now except a context that may hold a split page.
     - ``afence_split_twice``
   * - 26
     - The level of a non-leaf cache descriptor could be read as the level
       of the cached PTE. A walk started at level 0 under a cached level-1
       table would then miss a fence in its 2 MiB block and fill the old
       leaf after the clear.
     - medium
     - The descriptor level is the level of the first first-stage PTE the
       walk reads, with an example, and the level shown is never below the
       level of the next read.
     - ``afence_nlc_start`` and the ``make model`` run ``protocol_pages``
   * - 27
     - The split rule spoke of a global leaf, while a mapping is global when
       any PTE on its path has G set, as the design's global fill assumes.
     - low
     - The rule says global mapping, with G on the leaf or a table above it.
     - ``afence_global_new_slot``
   * - 28
     - A fence without an address (or hfence.gvma) is accepted in P, and B's
       first request takes a FREE slot in P. A global superpage fill of a
       target A, written in P+1 with the sharers of P+1, adds B's new slot.
       A is retired in P+1 and its column cleared, but B is no target, so B
       hits the old leaf after the acknowledge. The review read only the
       specification, which did not say in which cycle the targets are
       matched.
     - high
     - No change to the RTL. The retirement takes ``ctx_fmatch`` in P+1,
       when B's slot is LIVE, so B is retired with A and its column is
       cleared. The specification now says that the targets are matched in
       P+1.
     - ``fence_global_new_slot`` reaches the case in every pass (B accepted
       in P, A answered and its fill written in P+1) and checks that B and A
       get the new frame after the acknowledge.

The review found no fault in the bounds. The acknowledge keeps its worst case
of 14 cycles, the cancel acts from P+2, before the earliest acknowledge in
P+6, and the hit bound of 5 cycles is unchanged. The terapage, a fence between
a walk's last PTE read and its fill, a merge onto a walk in P+2, back-to-back
fences and the ``HYP=0`` and ``DEDUP=0`` builds showed no further fault.

Review of walks freed at their finish
-------------------------------------

A walk now gives back its walker context and AXI ID when it finishes, and
what it still owes stays in one of twelve walk entries (design review row
31). The specification of that change was reviewed before its RTL, with
every walk taken as a 1-read walk, whose budget has no cycle to spare.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 32
     - Round trips of 40 cycles, six walks finishing in cycles 42 to 47 and
       restarted at once, two address fences in cycles 43 and 50 whose set
       operations go ahead of fills. The fills of the first six walks are
       written as late as cycle 88, the second six finish in 85 to 90, and
       in cycle 91 seven finished walks hold entries while a context is
       free, so a miss starts two cycles late, 30 cycles after the last
       acknowledge. A sweep in place of the second fence does the same.
     - medium
     - Early free: while six or more finished walks hold entries, the front
       end frees one a cycle that no request waits on and whose fill is not
       in the arrays or presented, and the walker drops its fill. The
       timing figure no longer depends on the arrays' fill rate.
     - the front-end checker's ``p_early_free`` (an entry is freed in every
       cycle in which six or more finished walks hold entries and one can
       go) and ``p_entry_for_context`` (a free walker context finds an entry
       while at most six finished walks hold entries), in every top-level
       test, the front-end proof's ``a_early_free`` (``make formal``),
       ``walk_overhead_stream``,
       and ``walk_overhead_stream_fence`` and ``walk_overhead_stream_stall``,
       which present address fences and slot kills 1 to 3 cycles after a
       walk's finish
   * - 33
     - A walk that reads nothing (a root out of the guest-physical range)
       finishes two cycles after its start and holds its entry for five
       more. Held as a seventh next to six walks whose fills wait, it makes
       a start wait two cycles with no fence and no sweep, which the
       specification admitted and its timing figure did not. One context
       can chain such walks and hold three entries.
     - medium
     - The early free takes such an entry as soon as it is needed, since it
       has no fill and no waiter after its finish.
     - the same assertions, in every top-level test (fault tests
       included)
   * - 34
     - The figure's condition (fewer than six walks running) could not be
       seen at the ports and had two readings in the cycle after a finish,
       and its exemption of fences and sweeps was not in the requirement.
     - medium
     - The figure holds for a request accepted while at most five other
       requests are outstanding, with no exemption for fences or sweeps.
       The two waits that remain (a cancelled walk keeps its context until
       its read returns, and a queued miss whose slot wakes takes the start
       of that cycle) are known issues.
     - ``walk_overhead_stream``, which presents a miss only while at most
       five others are outstanding and checks every walk against the figure

The review worked an address fence in each cycle from one before a finish to
three after it, a whole-context fence and a slot kill between finish and
fill, a merge onto a finished walk whose context already runs another,
cancels one cycle before and in the finish cycle, two finishes in adjacent
cycles, a cancelled finished walk beside a new walk of the same page, slot
and epoch, and the reuse of an AXI ID three cycles after its R beat, and
found no fault in them. Reset in mid-operation was only read against the
text.

Found by tests
--------------

Faults that the reviews missed and a top-level test found, with their fix.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 29
     - With 28 contexts on 16 slots, a fence without an address retired
       every V=0 slot and six V=0 contexts came back and reserved slots in
       the sweep. A request to a reserved slot did not count as a use, so
       when ten slots woke at the same pass end they kept the order of their
       previous owners. A context whose last request was newer than those of
       three LIVE contexts was then retired ahead as the least recently used
       one, and its waiting request got RETRY 674 cycles after acceptance.
     - medium
     - Every lookup that finds its key, LIVE or reserved, and every slot that
       takes a key becomes the most recently used. Waking slots are still
       touched, so that the retirement ahead that a wake can start does not
       take a slot before its waiters are walked. The interface
       specification now says what counts as a use.
     - ``super_slot_mix`` seed 32 (two such RETRY answers before the fix)
   * - 30
     - With memory answering in 0 to 3 cycles in the ``HYP=0`` build, an
       address fence cancelled the walk of a fill that was waiting for the
       main array, and the walker presented another walk's fill in the next
       cycle, as the specification allows. The fill-stability assertion of
       the main array's checker allowed a change only after a slot kill and
       fired.
     - low
     - The assertion also allows a change in the cycle after the fill's walk
       was cancelled. No RTL change.
     - ``random_fastmem`` seed 31, ``HYP=0`` build
   * - 31
     - Six walks are kept busy as a stream: each time a walk answers, the L1
       presents a miss to a new page. The new miss waits for a free walk,
       because a walk is freed only three cycles after its fill was written,
       and its first read goes out up to 6 cycles late. A 3-read walk was
       answered 13 cycles after its round trips, against a budget of 9.
     - low (performance)
     - A walk gives back its walker context and AXI ID when it finishes.
       What it still owes (its result, fill, cancel and settle cycles) stays
       in its walk entry, and there are twice as many entries as contexts,
       so a queued or new miss starts in the cycle after a finish. That
       change was reviewed before its RTL (next section).
     - ``walk_overhead_stream`` seeds 1 and 2, default and ``HYP=0``
       builds
   * - 40
     - A miss whose level-0 table is in the non-leaf cache reaches L3 in the
       cycle in which a queued miss, whose slot has just gone LIVE at the
       end of a sweep pass, takes the start. It queues for one cycle, and
       its walk then reads 3 PTEs from the root instead of its leaf alone,
       because a walk started from the miss queue was given a descriptor
       with the hit bit clear. With six walks busy, every queued miss lost
       the walk caches, which the interface specification does not allow.
     - low (performance)
     - A queued leader keeps the walk start descriptor that it was given in
       L3 and passes it at its queued start. Its hit bit is not cleared,
       because every event that invalidates walk-cache contents retires the
       slot, and the kill turns the queued miss stale before it can start,
       while an address fence does not order the non-leaf table that the
       descriptor names. The change was reviewed before its RTL.
     - ``walk_wait_sweep_end``, whose probe now reads its leaf alone in
       every build. It passes in the ``HYP=0`` builds and stays a known
       failure in the other two, where the probe beside the late walk with
       no read still starts one cycle late (the sweep-pass wait of row 34).
       Also the front-end checker's ``p_queue_ws`` and ``p_queue_ws_kill``
       in every top-level test, and the front-end proof's ``a_queue_ws``
       and ``a_queue_ws_kill`` (``make formal``)
   * - 53
     - Seven cold pages of one 1 GiB region, a load and a store each, start
       six walks and queue a miss. An sfence.vma with an address and an ASID
       cancels the walks while they wait for PTE reads and is acknowledged
       in P+6, while their waiters get RETRY from P+3 to P+7, one per port
       and cycle, so some RETRYs come with the acknowledge or after it. The
       same held for fences without an address and hfence.gvma.
     - high
     - Requests that turn stale from P+2 to P+5 are marked, the acknowledge
       waits for their RETRY, and from P+6 they go first on their walk
       lane. Reviewed before the RTL (rows 44 to 46).
     - ``fence_retry_ack`` on all four builds
   * - 54
     - ARREADY is low while six walks start. A fence cancels them, and when
       ARREADY rises the five reads that were still inside the block are
       presented for no live request, and their walker contexts stay busy
       until those reads return. A new context's miss got its first read
       235 cycles beyond its round trips.
     - medium (performance)
     - A cancelled walk whose read is not yet on AR drops it and frees its
       context at once. Reviewed before the RTL (rows 47 and 48).
     - ``walk_wait_cancel_stall`` on all four builds
   * - 55
     - With ``DEDUP=0``, two contexts of one ASID with different roots, or
       one root read as Sv39 and as Sv48, hit each other's entries, because
       the tag compare did not include the filling slot.
     - high
     - A non-global tag entry hits, and is replaced by a fill, only for the
       slot that filled it. Global entries keep their V and VMID match.
     - ``tag_ctx_isolation`` on all four builds, and the main-array and
       superpage-array unit tests, whose slot keys now differ in root and
       mode

Review of kept walk-start descriptors
-------------------------------------

The change of row 40 was reviewed against the requirements before its RTL
was merged. The reviewer worked address fences of the queued page, fences
without an address, hfence.gvma with and without an address and hfence.vvma
in every cycle from the miss entering the queue to its start, a global
mapping, an LRU eviction, two contexts sharing a page, a follower, reset and
a replaced cache entry, and found no case in which a queued walk reads a
page table that software changed and fenced.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 41
     - A queued leader keeps the descriptor of its own lookup, so it misses
       tables cached while it waits. Eight cold misses of one 2 MiB block
       that all queue behind six busy walks still read 3 PTEs each.
     - low (performance)
     - Not changed in this release. Comparing each non-leaf fill against
       the queued leaders of its slot would close it.
     - none
   * - 42
     - The interface specification's walk-cache section no longer held for
       queued walks, whose start comes from the tables cached at their
       lookup.
     - low
     - ``doc/interface.rst`` (walk caches) now says so.
     - ``walk_wait_sweep_end``
   * - 43
     - The specification gave the non-leaf cache's rule against a fill in
       the cycle of its clear, but none for the G-stage TLB across an
       hfence.gvma, whose flush comes in P+1 and the kill in P+2.
     - medium (specification only)
     - The RTL already drops a G-stage fill of a VMID in the cycle that
       flushes it and any fill from a check cycle whose slot is killed in
       that cycle. ``doc/microarchitecture.rst`` (retirement rules) now
       states both.
     - ``gvma_gleaf_window``, which returns the G-stage leaf from 5 cycles
       before to 5 after the fence's acceptance, with the new leaf and, in a
       second phase, with the old one taken at the read's AR handshake, for
       hfence.gvma with and without an address and a VMID


Review of fence RETRY order, dropped reads and the agent's reset
----------------------------------------------------------------

Three changes were reviewed against the requirements before their RTL: every
RETRY of a fence before its acknowledge, the drop of reads that cancelled
walks have not presented, and the agent's reset sampled on ``clk``. The
reviewer worked fences and misses in each cycle around a retirement, eight
stale requests on one port beside finishing walks, cancels of six walks
behind a low ARREADY, and resets that fall between two edges, and recomputed
the acknowledge limit and the walker figure. The hit bound was found
untouched.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 44
     - sfence.vma with an ASID is accepted in P, and a miss of that ASID is
       accepted in P+1. It reads the old epoch, turns stale in L3 in P+4, and
       its RETRY reaches the port in P+5 or later, while the first text
       acknowledged such a fence in P+5. A miss accepted in P+2 of a slot
       that a splinter retires in P+2 turns stale in P+5, outside the
       marked cycles.
     - high
     - Requests that turn stale from P+2 to P+5 are marked, and the
       acknowledge waits for the marking to end and for the last marked
       RETRY to reach its port.
     - ``fence_retry_ack`` (every fence form, with the fence 0 to 40
       cycles after the sixth root read), and in every top-level test the
       fence checker's assertion that no request is marked when
       ``fence_ack`` rises and the front-end checker's shadow of the marks
   * - 45
     - Marked RETRYs that go first from P+6 delay the check-cycle answer of
       a walk that finishes then, so a one-read walk answers a cycle over
       its 3-cycle budget.
     - medium
     - Walk answers go ahead of the marks once for each ID of the port,
       which keeps the acknowledge within 15 cycles (rows 56 to 69).
     - ``fence_mark_walk_answer`` and ``fence_mark_stream``
   * - 46
     - The worst case of an address fence still read 14 cycles with nothing
       longer possible.
     - low
     - The worst case is restated for the marked RETRYs.
     - the fence proof of ``make formal`` (run by hand, it passes at 15
       cycles and fails at 14) and ``fence_ack_worst`` (14 cycles, the set
       operation's case)
   * - 47
     - ARREADY is low. Five cancelled walks drop their queued reads in the
       same cycle, while the finish interface carries one walk a cycle and
       the early-free argument counts on it.
     - medium
     - Dropped contexts are freed by a path of their own, several in a
       cycle, and their walks finish in the same cycle on ``ptw_drop``, so
       the early-free argument needs no count of dropped walks.
     - ``walk_wait_cancel_stall`` (six walks cancelled behind a low
       ARREADY), the walker unit test's drop cases (``make test-ptw``) and
       the walker and AXI proofs of ``make formal``
   * - 48
     - ARREADY is low. A cancelled walk's read is on AR, and five running
       walks have their next reads queued behind it. A miss accepted with
       five others outstanding finds every context held, while the ports
       show only one busy ID, so its wait was counted nowhere.
     - medium
     - The interface specification counts the cycles up to 2 after the R
       beat of such a read as round trip for a request accepted with
       ``WALKS``-1 others outstanding.
     - ``walk_wait_cancel_stall``, whose late miss is accepted with no
       other request outstanding, and ``walk_wait_cancel``
   * - 49
     - The agent's unit document still took its reset from the TLB's
       synchronizer, whose assertion is asynchronous.
     - medium
     - The agent has a synchronizer of its own whose flops ``rst_n`` does
       not clear, and the document says so.
     - ``reset_async_edge`` and the synchronizer checker
       ``vt_sda_rst_sync_chk`` in every agent test
   * - 50
     - ``core_fence_ready`` and ``core_fence_ack`` follow the TLB's inputs,
       which drop between edges when the TLB's asynchronous reset asserts, so
       "every output changes only at edges" was false.
     - low
     - The rule is stated for the fabric ports, the APB slave and ``irq``,
       and the hart-side outputs are described as they are.
     - ``reset_async_edge``, which watches only the fabric, APB and
       ``irq`` outputs between edges
   * - 51
     - "Reset or isolated" for the TLB's AXI slave: an isolator outside the
       node's reset samples ARVALID as it drops between edges, and a read it
       does not count returns during the init pass.
     - medium
     - The slave is reset with the node's ``rst_n``.
     - specification only
   * - 52
     - A glitch on ``rst_n`` low at no rising edge resets the TLB and not the
       agent, which then waits forever for the acknowledge of a fence that
       the TLB dropped, and its target queue stalls.
     - low
     - The node's ``rst_n`` must be low at two rising edges at least, stated
       for the TLB and for the agent.
     - specification only


Review of walk answers beside a fence's marked RETRYs
-----------------------------------------------------

A fence's marked requests no longer take their port's walk lane from P+6
on. Walk answers go ahead of the marks once for each ID of the port, the
waiters that a mark passes over go right after the walk that finishes once
the marks are done, and a walk's waiters on a port answer oldest first. The
specification of the change was reviewed twice before its RTL, the second
time with the fixes of the first. The reviewers worked both ports, every
source of marks, IDs answered and reused after P+6, several waiters of one
walk, cancelled and killed walks, the cycle the last mark is answered, a
fence right after an acknowledge and the ``HYP=0`` and ``DEDUP=0`` builds,
and recomputed the acknowledge bound and the walker figure. The bound was
found to hold at P+15.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 56
     - A request whose ID was spent after P+6 is due in a+4 while the last
       mark is answered. Once the marks are done, the usual order lets a
       later walk that reads nothing, or another waiter of a finished walk,
       go first, so the request is seen in a+7 or later.
     - medium
     - A waiter passed over for a mark keeps counting its slack down and,
       once the marks are done, goes by the walk lane's order of due entries
       (rows 70 to 83 replaced the held-back flag of the first fix with it).
     - ``fence_held_back`` (held-back rounds), and the front-end checker's
       answer-order assertion
   * - 57
     - The walker figure did not say which reads count for a request that
       merges onto a walk, nor whether a request answered in the acceptance
       cycle is outstanding.
     - medium
     - The interface timing section defines both. A merged request counts
       its walk's reads with their whole round trips.
     - ``walk_first_request`` (merged requests against that figure)
   * - 58
     - A design that still answered the marks first passed the stated
       checker assertion.
     - medium
     - The checker asserts the order itself from a shadow of the flags, and
       three cover points count the cases.
     - ``fence_mark_walk_answer``, and the checker's ``a_mark_fin``,
       ``a_mark_done`` and ``a_mark_retry``
   * - 59
     - The argument assumed that a miss is never answered before the cycle
       after its L3, which nothing stated.
     - low
     - Stated in the fences section and asserted.
     - the checker's ``a_answer_after_write``
   * - 60
     - The worked example gave RETRY cycles that the window order does not
       give.
     - low
     - The example follows the order, with X's read still outstanding in
       P+2.
     - ``fence_mark_walk_answer`` builds the example
   * - 61
     - The last two items of the order list could never be taken while a
       mark is left.
     - low
     - The list has three items, and the text says who waits.
     - specification only
   * - 62
     - "None is left eight cycles after the window" was off by one cycle.
     - low
     - No entry is marked from P+14.
     - the checker's ``a_mark_drained``
   * - 63
     - With ``ID_W`` 4 a port has 16 IDs, and the acknowledge comes in P+23.
     - low
     - ``ID_W`` is at most 3.
     - specification only
   * - 64
     - A held-back waiter that went ahead of the walk that finishes now made
       that walk's own request late, seen in P+15 against P+14.
     - medium
     - Held-back waiters come after the waiter of the walk that finishes.
     - ``fence_held_back`` (rounds with the walk right after the last mark)
   * - 65
     - With no fence, a later request with a lower ID merges onto a one-read
       walk and takes its check-cycle answer, so the request that started
       the walk is a cycle late. Three waiters in falling ID order make the
       second a cycle late as well.
     - medium
     - A walk's waiters on a port answer oldest first, by an age order of
       the port's IDs.
     - ``walk_first_request``
   * - 66
     - A walk that reads nothing has no figure that any answer can meet, and
       the argument assumed a read.
     - low
     - The interface counts such a walk as one read with no round trip, and
       the argument names the case.
     - specification only
   * - 67
     - The figure of a merged request credits reads made before it was
       accepted, so a long wait after a finished walk can pass.
     - low
     - A merged request adds no read of its own, so its walk's round trips
       are its own. Its wait after a finished walk is bounded by its slack
       count and the due order (rows 70 to 83).
     - ``walk_answer_run``, ``walk_answer_mix``
   * - 68
     - The example mixed the cycle of an answer with the cycle the port
       sees it, and a markup slip.
     - low
     - Corrected.
     - specification only
   * - 69
     - No cover point or directed test named the new order.
     - low
     - Cover points in the front-end checker, and directed tests.
     - ``fence_mark_walk_answer``, ``fence_held_back``,
       ``fence_ack_busy_lane`` and ``fence_mark_stream``


Review of the walk-lane order by urgency and age
-----------------------------------------------

A waiter that missed its walk's check cycle used to be passed by every walk
that finished later on its port, and walks that read nothing took the check
stage lowest context first and only in cycles without an R beat. The lane
now answers its oldest due entry first, with slack counts taken from the
walk's age, and a walk that reads nothing finishes two cycles after its
start without the check stage. The specification was reviewed twice before
its RTL, the second time with the fixes of the first. The reviewers worked
the interface specification's example of answers due together, merges before, at and after a finish, queued walks,
both ports, fences with marks and spent flags, slot retirements, entries
reused after an early free, and recomputed the figures, the early-free
argument and the acknowledge bound, which holds at P+15.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 70
     - In the first plan a walk that reads nothing shared the check stage
       with R beats by arrival. Five Sv48 walks with 3-cycle round trips
       kept a beat on R in every cycle, and a walk that reads nothing,
       ready in the cycle of a beat, was never ahead of one and waited 18
       cycles beyond its figure.
     - high
     - A walk that reads nothing never enters the check stage. It finishes
       on ``ptw_self_*`` in the cycle after its start.
     - walker unit test (walks that read nothing under a beat in every
       cycle), ``walk_answer_run``
   * - 71
     - In the same plan such a walk finished in the cycle it took the check
       stage, in the cycle of another walk's check-cycle finish.
     - medium
     - The separate finish above. ``ptw_fin_*`` keeps one finish a cycle,
       and the early-free argument no longer needs it (row 78).
     - the walker checker's assertions on ``ptw_self_*`` and ``ptw_fin_*``
   * - 72
     - A request merged onto a walk that reads nothing, which then waited
       for the check stage, had a count one above its slack, and a later
       load went ahead of it after its figure.
     - medium
     - Such walks no longer wait, and their age stops at 2, which makes the
       count of every merge onto them exact.
     - the front-end checker's slack model, ``walk_answer_mix``
   * - 73
     - The checker rule that a walk's waiters on a port answer oldest first
       fails where a spent flag holds an older waiter behind a fence's
       marks and a younger one with a clear flag goes first.
     - medium
     - The rule is asserted only in cycles in which the port has no marked
       entry.
     - the front-end checker in every top-level test, ``fence_held_back``
   * - 74
     - The wait from a request's result to its answer was stated in terms
       that the ports do not show.
     - medium
     - The interface gives the result cycle and the count from port
       events: the last R beat, the acceptance, the merge in L3.
     - ``walk_answer_run``, ``walk_answer_block``, ``walk_answer_mix``
   * - 75
     - In the first plan RREADY was held low for walks that read nothing,
       and the held cycles counted as round trip although the block caused
       them.
     - medium
     - Dropped with the plan. RREADY stays high.
     - the AXI checker's RREADY assertion in every test
   * - 76
     - Wording: the interface credited a later request's beat, and the
       fence text put a due waiter first without older due waiters.
     - low
     - Corrected.
     - specification only
   * - 77
     - Working the interface specification's example through the fixed plan: with every due
       entry ahead of the finishing walk's first waiter, the load of A+2,
       due in A+7, took the first load of Z's check cycle, and the second
       load of Z missed its figure. The bound needed one more cycle for a
       younger due entry.
     - medium
     - The first waiter of the walk that finishes now is due and goes by
       age with the other due entries. The bound is n cycles.
     - ``walk_answer_run`` (both loads of Z within their figure)
   * - 78
     - With a walk that reads nothing finishing on ``ptw_self_*`` in the
       cycle of a ``ptw_fin_*`` finish, and holding an entry but no
       context, five cancelled walks, five held walks and two such walks
       filled all twelve entries, and a one-read miss started a cycle late.
     - high
     - A walk that reads nothing holds a context from its start to its
       finish. The early-free argument counts a finish as moving a walk from
       running to held, which leaves their sum alone.
     - the walker checker's context assertion for such walks,
       ``walk_answer_mix``
   * - 79
     - A stale entry that no fence marks went after every ready waiter, so a
       run of merges onto a finished walk held its RETRY back for as long
       as the run lasted.
     - high
     - A stale entry falls due 7 cycles after it turns stale and then goes
       by age. The interface bounds its RETRY.
     - ``walk_answer_retry``
   * - 80
     - The plan let a walk that reads nothing be finished in the cycle after
       its start in one place and the cycle after that in another.
     - medium
     - The front end counts it as finished from two cycles after its start.
     - the front-end checker, ``walk_answer_run``
   * - 81
     - The interface's count for a merge after the finish differed from the
       front end's.
     - medium
     - One definition in both documents, with the age stopped at the finish.
     - ``walk_answer_run``, ``walk_answer_mix``
   * - 82
     - A walk that reads nothing had no context copy of its first-stage
       level, so the address-fence compare could read the level of the
       entry's last walk, and an address fence in another 1 GiB block gave a
       RETRY that the interface forbids.
     - medium
     - Every start writes the entry's level and first-stage bit.
     - ``fence_self_level``
   * - 83
     - Wording: a merged first waiter is due only in its walk's finish cycle
       and again at count zero, and a merge onto a finished walk that read
       nothing can be due a cycle earlier than the fence text said.
     - low
     - Corrected.
     - specification only

Review of walk-lane counts with the walker's spare, and of dropped walks
-------------------------------------------------------------------------

A merged waiter's count left out the walker's spare cycles (one a read after
the first), so it fell due before its figure and, being older, took the
finish cycle of a younger walk that needed it. A dropped walk kept its walk
entry until a cycle whose check stage finished no walk, so a start could
wait for an entry with a walker context free. Counts now add the walk's
spare, which the walker reports on ``ptw_next_*``, queued requests carry the
start cycles they lost as a debt, the lane answers the smallest count first,
and a dropped walk finishes in its drop cycle on ``ptw_drop``. The
specification was reviewed once before its RTL. The review worked the case
of the late one-read walk, merges before, at and after a finish, queued
starts at the end of a sweep pass, walks that read nothing, kills in a
finish cycle, fences in and after the marking window, full tables, and
recomputed the counts against the figure, the n-cycle and c + 8 bounds, the
early-free argument with drops and the acknowledge bound, which holds at
P+15, and found no case where the cap of 15 costs a figure, with eight IDs a
port.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 84
     - A miss R reaches L3 in the cycle in which a queued leader's slot goes
       LIVE at the end of a sweep pass, so it starts a cycle late, and its
       one-read walk has no spare. Its count of 0 is larger than its slack
       of -1, it ties with the older leader in R's finish cycle and goes
       second, and with a walk that reads nothing answered in the cycle
       before, it comes 2 cycles after its figure with n = 1.
     - high
     - No design change. The lost start is the known issue of the walker
       overhead inside its condition, and a request that is late already
       when its result is there is due at once and passed only by older due
       entries. The specification states that such a request can pass the
       n-cycle bound, and the known issues list it.
     - ``walk_answer_queue_late`` (on the known-failure list for the rounds
       beyond the bound)
   * - 85
     - A kill in a walk's finish cycle gave a merged waiter two count loads
       in one cycle, 7 for turning stale and its count plus the spare for
       the finish, so its RETRY could carry a count of up to 15.
     - low
     - Turning stale loads 7 ahead of every other load, and the finish
       loads only requests that still wait on the walk.
     - ``walk_answer_kill_finish``, the front-end checker's counts
   * - 86
     - In a fence's marking window the fence text still put marked entries
       ahead of other stale ones, against the order by counts, and its
       numbered list did not say that it starts at P+6.
     - low
     - Marked entries go by their counts in the window, and the list
       applies from P+6 while the port has a mark.
     - ``fence_mark_walk_answer``, ``fence_held_back``, the front-end
       checker's order
   * - 87
     - The interface's c for a queued request subtracts start cycles lost in
       the miss queue, which the ports do not show, and its promise for
       answers due together had no time window.
     - low
     - The interface says that the lost cycles are not visible and that the
       bound also holds with them taken as 0, and states the promise over a
       run of cycles in which the lane always has an answer to give.
     - ``walk_answer_mix`` (the promise, checked for requests that did not
       queue)
   * - 88
     - Two wording faults: "at most one finish a cycle" against several
       drops and a ``ptw_self_*`` finish in one cycle, and a walk's spare
       not cleared at its start.
     - low
     - Corrected: at most one finish a cycle on ``ptw_fin_*``, and both walk
       counts are cleared at a start.
     - specification only, the front-end and walker checkers

Shootdown agent plan
--------------------

The plan of the shootdown agent was reviewed in the same way before its
specification and RTL were written, and the plan was fixed before the
specification took it over. The tests named here are directed tests of the
agent's testbench (``make test-sda``), where every one of them passes, and the
Murphi runs belong to ``make model-sda``, where every run gives its expected
result.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Node X sent a command to Y, and it timed out while Y was slow to
       drain. X was then reset alone, and its next command to Y got the same
       operation index and sequence number. Y's late answer to the first
       command completed the second one before Y had received it, so the
       hypervisor reused a page that Y could still translate. A sequence
       number that wraps fails the same way without a reset.
     - high
     - Requests and answers carry the generation from ``GEN``. After a
       time-out no operation starts until ``GEN`` is written, and after
       reset every push is refused until it is. An answer of another
       generation is stray.
     - ``make model-sda`` runs ``sda_reset`` and ``sda_two`` (lone
       reset, time-outs and late answers), and ``sda_no_gen_match``,
       ``sda_no_gen_after_timeout``, ``sda_no_gen_after_reset`` and
       ``sda_gen_from_register``, which fail with one generation rule
       cleared each. ``make test-sda`` tests
       ``s1_late_answer`` (time-out, lone reset of the initiator, late
       answer, next command to the same node), ``s1_wrap``,
       ``ce1_gen_match`` and ``ce2_gen_after_timeout`` (the same without a
       reset), ``ce3_gen_after_reset``, ``ce11_op_keeps_gen`` and
       ``reset_ini`` (lone resets of an initiator in random traffic)
   * - S2
     - A page fence of a remote range entered the TLB one cycle before the
       hart presented its own sfence.vma, which was acknowledged about 34
       cycles after presentation, against the 16 of the requirements.
     - high
     - The hart's fence goes first when both wait, unless the previous fence
       was the hart's. The 16-cycle figure holds at the TLB's port. Through
       the agent the bound is 34 cycles, stated in the interface
       specification, measured, and carried as a known issue.
     - ``make test-sda`` tests ``s2_hart_sweep`` (hart fence presented in
       each cycle of a remote range, every fence taking 16 cycles in the TLB)
       and ``measure_hart``, both checking every acknowledge against 34
       cycles, the hart models of ``make test-sys``, which check the same
       bound, and the sequencer proof of ``make formal`` (at most 33 cycles)
   * - S3
     - A range of size 0 at a nonzero address gave a count of 0, which the
       target never finished, so its in-order queue stopped. A ``RANGE_MAX``
       above 2^``PAGES_W``-1 cut a count of 70,000 pages to 4,464 in the
       message, and the rest stayed stale after a clean completion.
     - high
     - An empty range completes at push. ``RANGE_MAX`` is clamped to
       2^``PAGES_W``-1 when written, and a larger count is sent without an
       address. A target applies nothing for a count of 0 and answers it.
     - ``make test-sda`` tests ``range_empty``, ``range_limits`` (count
       2^``PAGES_W``-1 and one
       more, also named ``s3_range`` in the testbench), ``range_max_clamp`` and ``inject``
       (a count of 0 sent to a target)
   * - S4
     - Y's hart never finished a drain. Y's queue filled, then the request
       network toward Y, and X's fan-out stopped on a request to Y that it
       cannot withdraw. X's later commands to other nodes never started, and
       every hart that named Y hung in its SBI call.
     - high
     - A target entry still unanswered ``TIMEOUT`` cycles after its
       acceptance is answered with an error and freed, so every target queue
       keeps emptying.
     - ``make model-sda`` runs ``sda_two`` and ``sda_hung_only``
       (a hart whose drain or L1 flush never ends), and
       ``sda_no_target_timeout``, which deadlocks without the entry limit.
       ``make test-sda`` tests ``timeout_tgt``, ``ce8_hung_drain`` and
       ``s4_hung_drain`` (one hart never acknowledges its drain while the
       others keep sending commands)
   * - S5
     - A remote hfence.gvma over 40 pages became 40 page fences, and the TLB
       retired the VMID's slots on each of them, so the target's slots
       churned through sweeps.
     - medium
     - hfence.gvma is always sent without an address.
     - ``make test-sda`` test ``gvma_range``, also named ``s5_gvma`` in the testbench (the TLB sees one fence),
       and ``make test-sys`` tests ``hgvma_vmid`` and ``hgvma`` (pushed with
       an address and sent without one)
