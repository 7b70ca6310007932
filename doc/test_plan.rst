Veldt-TLB top-level test plan
======================   * - ``walk_answer_queue_late``
     - Sixteen contexts take slots as in ``walk_wait_sweep_end``, among them
       a probe context whose leaf table is in the non-leaf cache and a V=1
       context whose VS root is beyond the guest range, and a new context K
       then waits for a reserved slot. K's load L (ID 0) of a 2 MiB page
       waits in the miss queue, starts in the cycle S in which the slot goes
       LIVE at the end of the sweep pass and reads two PTEs, so it finishes
       in F = S+9. The probe's load R (ID 1) reaches L3 in S and starts from
       the queue in S+1, a cycle that its figure does not count and that its
       walk has no spare to cover. A load J (ID 2) of the V=1 context, whose
       walk reads nothing, has its result planned from F-2 to F+3, and R's
       leaf read takes 5, 7 or 8 cycles (result in F-1, F+1 or F+2), from a
       fresh reset each time. L's second read takes 3 cycles and every other
       read 2, because the port holds off a request presented in S+3, and
       with F = S+8 J's result could not come in F. Every answer must be
       seen within c + 8 of its result. In a run of lane cycles with an
       answer to give where some order of one answer a cycle keeps c + 1 for
       every answer, each answer must keep c + 1, and its figure if its
       result is there in time. In any other run an answer with its result
       in time must come at most n cycles after its figure, n being the
       others outstanding at its acceptance. The figures count each read
       from its AR handshake, since ARREADY stays high, and L's wait for its
       slot as round trip. The test also holds R to n cycles after its
       figure, which the specification does not promise: with R's result in
       F+1 and J's in F, answering J first (count 0 against L's 1) puts L
       ahead of R and R two cycles after its figure with n = 1, so that
       round fails on an RTL that follows the specification. The sweep must
       reach R's result in F+1 with J's in F+1 and in F, and runs with and
       without an order that keeps c + 1. ``HYP=1`` builds.
   * - ``walk_answer_kill_finish``
     - A load W0 (ID 0) of a cold page on the instruction port starts a walk
       W of three reads, and a second load X (ID 1) merges onto it at age 10
       or 13. W's root beat is held while every other context is used again
       and four new contexts make the slot table retire two slots ahead of
       time and reserve them, as in ``walk_answer_retry``, and W's other two
       reads take 2 cycles each, so W finishes in a known cycle F. Six loads
       of a page whose walk faults at its root wait on a walk that finishes
       in F-1, and more loads of that page, or in the ``HYP=1`` builds of a
       V=1 context whose guest root is out of range, follow as IDs free up.
       A fifth new context accepted in E with no slot FREE evicts W's slot,
       with the kill in E+1 from F-2 to F+2. An answer of W0 or X given by
       the kill cycle is W's result, with c = 2 for W0 and the smaller of
       the age plus 2 and 15 for X, and from E+2 on it must be RETRY with
       c = 7, so X's RETRY must be seen by E+17. At age 13 X's count from
       the finish would be 15, so a finish that replaced the stale count
       would put X's RETRY past E+17 whatever the lane does. Every walk-lane
       answer of the port is held to c + 8 after its result and, in a run
       with an order that keeps c + 1, to c + 1, with the counts of the
       specification for loads that start a walk, join a running one or
       join a finished one. The scoreboard checks every answer against the
       reference model, and the final answers of W0 and X after their
       reissue must be OK with the model's frame.

Corner cases at the ports
-------------------------

The requirements name four properties and five corner cases, and ask for
each reset alone, in traffic and with an access right after it. The
testbench counts each of them from the port traffic, so that we can see a
test reach what it claims rather than assume it. The monitor
(``vt_corner_monitor`` in ``dv/tb/vt_corner_pkg.sv``) follows every accepted
request with the cold walk path that the reference model gives for it, and
watches AR and R beats by address, fences, acknowledges, answers and the
sweep event. It prints its counts in the ``corners:`` lines of the summary.
A test fails when a case that its cover-point row names was never reached.
In the ``HYP=0`` builds ``walk_overhead`` claims no 24-read walk, and
``fence_around_miss`` and ``mc_fill_hold`` claim no fence between the leaf
read and the answer. There the leaf they change is the walk's last read, and
the fence that follows the change comes 3 or more cycles after it, when the
walk has already answered.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - count
     - seen at the ports as
   * - ``alias``
     - An OK answer for a page whose last OK answer in another context gave
       another frame, since the reset and since a fence without an address
       or an hfence.gvma covered that context. Hit-lane answers are counted
       apart.
   * - ``size mix``
     - An OK answer whose ``ppn`` an OK answer of another size gave since
       the reset, hit-lane answers apart.
   * - ``retire with walk``
     - By fence: a fence without an address, or an hfence.gvma, is accepted
       while a covered request is unanswered and a read of its walk path was
       issued after its acceptance. By slot table: such a request is answered
       RETRY on the walk lane with no covering fence accepted since two
       cycles before its acceptance.
   * - ``fences between leaf read and answer``
     - A fence that covers the context is accepted in the cycle of the last
       R beat at one of the walk's leaf PTE addresses (first-stage leaf or
       final G-stage leaf), or later up to the walk-lane answer. Each fence
       counts once, and the offsets from the R beat are printed.
   * - ``same-set fills in adjacent cycles``
     - Two walk-lane OK answers of 4 KiB translations with equal VPN[7:0],
       the set index of the default 256 sets, for different pages or
       contexts, in the same or adjacent cycles. They are ``identical`` when
       page and frame are equal. ``superpage fills`` counts such pairs of
       2 MiB and 1 GiB answers.
   * - ``fill races``
     - A request of the same context and page accepted after a walk's leaf
       read and at most 3 cycles after its answer, when the fill may not be
       written yet.
   * - ``re-asks after a fence removed the translation``
     - At a fence acknowledge, an earlier OK answer of a covered context for
       a page that the fence orders no longer matches the tables. The next
       answer for that page is counted.
   * - ``no free slot``, ``answered after a sweep end``
     - A new context is accepted while the estimated slot table has no FREE
       slot and a retired one waits for its sweep, and such a request is
       answered on the walk lane after a sweep pass end (event 7) that came
       after its acceptance.
   * - ``walks of 24 reads``
     - A walk-lane answer whose walk read 24 PTEs of its path on one AXI ID.
   * - ``resets``
     - A reset is idle when no request, read or fence is outstanding, and in
       traffic otherwise, counted apart when reads or a fence were in
       progress, and when both were. ``first cycle`` counts requests and fences valid in the
       first whole cycle after ``rst_n`` rises, which is the cycle after the
       one in which it rises. ``first ready`` counts those accepted in the
       first cycle in which a ready is high after the init pass.

The slot table is estimated from the interface rules: a new context takes a
FREE slot, the least recently used context is retired when fewer than two
slots are not LIVE, a fence retires the contexts it covers, and a retired
slot is FREE again once the running sweep pass and the next one have ended.
The ports do not show the slots, so ``no free slot`` can be off in either
direction and is a coverage figure, not a check. The walk read counts are an
upper bound when other walks read the same tables on the same AXI ID.

The counts below come from the default build on the seeds of the test
list. Every run of the tests in the cover-point rows passed there and in
the reduced builds that the list gives them.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - case
     - test
     - reached
   * - alias, hit-lane answers
     - ``ctx_alias``, ``alias_concurrent``, ``rev_tag_bare``,
       ``global_bare_context``
     - 20, 32, 32, 16
   * - size mix, hit-lane answers
     - ``super_mix``, ``super_4k_concurrent``, ``random``
     - 12, 12, 10 to 18
   * - retire with walk, by fence
     - ``retire_walk_in_flight``, ``fence_global_new_slot``, ``random``
     - 5, 72, 1265 to 1334
   * - retire with walk, by slot table
     - ``rev_evict_walk``, ``evict_walk_in_flight``, ``mc_evict_reuse``,
       ``mc_no_slot``
     - 14, 6, 6, 2
   * - fence between leaf read and answer
     - ``fence_around_miss``, ``afence_hit_walk``, ``mc_fill_hold``,
       ``afence_free_race``, ``fence_global_new_slot``,
       ``fence_leaf_window``, ``random``
     - 4, 9, 24, 4, 36, 44, 141 to 150
   * - same-set fills in adjacent cycles (identical)
     - ``fill_same_set``, ``same_set_burst``, ``rev_evict_walk``,
       ``random_fastmem``
     - 6 (2), 240 (80), 25 (25), 7 (2)
   * - superpage fills in adjacent cycles
     - ``super_fill_pair``, ``superpage_back_to_back``, ``alias_concurrent``
     - 2, 4, 4
   * - fill races
     - ``walk_finish_race``, ``miss_around_finish``, ``fence_leaf_window``
     - 5, 20, 88
   * - re-asks after a fence removed the translation
     - ``fence_forms``, ``afence_exact``, ``splinter_fence``, ``wcache_gvma``,
       ``wcache_nonleaf``, ``fence_global_new_slot``
     - 12, 4, 2, 5, 18, 114
   * - no free slot, answered after a sweep end
     - ``mc_no_slot``, ``slot_reserve_lru``, ``random``
     - 66 and 30, 5 and 5, 343 to 372 and 99 to 124
   * - walks of 24 reads
     - ``walk_overhead``, ``fence_leaf_window``
     - 1, 41
   * - resets in traffic, with reads, with a fence, with both
     - ``reset_traffic`` (seeds 5 and 6), ``reset_in_fence``, ``random``
     - 6, 6, 2, 2 each, 16, 16, 16, 16, and 153 to 167, 153 to 166, 77 to 81,
       77 to 81
   * - first cycle, first ready (requests, fences)
     - ``reset_traffic``, ``reset_in_fence``, ``reset_zero_traffic``
     - 6 and 6 requests each, 16 of each, 74 and 90 requests

Before the counters, ``reset_traffic`` never reset the block with a fence in
progress and ``reset_in_fence`` presented its fence and request in the second
cycle after the release, so both were changed. ``fence_around_miss`` and
``fill_same_set`` reach their cases only a few times, which is why
``fence_leaf_window`` and ``same_set_burst`` were added. A fence in the window
lands only 0 or 1 cycles after the leaf read in every directed test except
``mc_fill_hold`` (3 to 10), where the answer waits behind other walks'
answers. ``random`` used to reset the block only between fences and to map
every frame at one size, and now does both.

Cover points
------------

``make coverage`` reads this table. Twenty-two of the cover points are
figures printed at the end of each run. The end-of-test summary prints the
performance-event counts, the hit-latency histogram, the largest fence
acknowledge latency, the most AXI reads outstanding, the reset count and the
scoreboard totals, and the front-end checker counts the cases of the
walk-lane order, merges onto walks with a spare, debts at a finish and
cycles with several dropped walks in its ``fe checker:`` line. Such a point
counts as seen when any run of any test has a figure above zero (six or more
for the outstanding reads), whatever its test column says. Such a figure
shows only that the event happened somewhere. For example, ``fence of every
type and form`` is seen once any fence was accepted, ``fence acknowledge at
its largest`` once any fence was acknowledged (the 14-cycle worst case is a
point of its own). Every other point is checked inside the tests of
its last column, and it counts as seen when every run of those tests has
passed. The middle column names the log lines that show the case, and the
report does not read them.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - cover point
     - seen as
     - test
   * - walk of each kind and leaf size
     - OK answers with each size and stage flags
     - ``walk_v0``, ``walk_nested``, ``walk_single``, ``walk_overhead``, ``walk_overhead_six``, ``walk_finish_race``
   * - each structural fault, per stage and level
     - hand-checked PF and GPF
     - ``fault_struct``
   * - implicit GPF
     - GPF with ``implicit`` set
     - ``fault_implicit``
   * - AF from SLVERR and from DECERR
     - AF answers, ``axi: errors sent``
     - ``fault_axi``, ``axi_errors``
   * - hit-lane PF, range PF and range GPF
     - hit-lane fault answers
     - ``fault_perm``, ``fault_range``
   * - merged miss
     - fewer walk starts than misses
     - ``merge_access``, ``fault_perm``
   * - miss on each cycle around a walk's end
     - second answer OK at every offset
     - ``walk_finish_race``
   * - superpage fills in adjacent cycles
     - both contexts hit afterwards
     - ``super_fill_pair``
   * - superpage array full, victim at the rotating pointer
     - ``evictions seen`` and ``closing pass`` lines
     - ``super_array_full``
   * - dedup merge
     - event 4
     - ``dedup_workload``, ``random``
   * - RETRY on each lane of each port
     - events 8 to 11
     - ``slot_exhaust``, ``rev_*``, ``random``
   * - sweep pass
     - event 7
     - ``slot_exhaust``, ``rev_evict_walk``, ``retire_ahead``
   * - fence of every type and form
     - event 6, core fence count
     - ``fence_forms``
   * - fence acknowledge at its largest
     - ``max ack latency``
     - ``hit_latency``, ``random``
   * - hit latency of 4 and 5 cycles
     - ``max hit latency``
     - ``hit_latency``
   * - six reads outstanding
     - memory model maximum
     - ``hit_latency``, ``random_fastmem``
   * - address fence behind two array operations (14 cycles)
     - ``fence_ack_worst: ack after N cycles`` line
     - ``fence_ack_worst``
   * - walk answered in its check cycle beside a fence's marks
     - ``fe checker:`` check-cycle answers beside marks
     - ``random``, ``random_fastmem``, ``mc_fence_storm``, ``ar_backpressure``, ``reset_zero_traffic``, ``super_slot_mix``
   * - mark answered after a walk answer from P+6
     - ``fe checker:`` marks after a walk answer
     - ``random``, ``random_fastmem``, ``mc_fence_storm``, ``ar_backpressure``, ``reset_zero_traffic``, ``super_slot_mix``
   * - entry with count zero answered ahead of the first waiter of a walk that finishes
     - ``fe checker:`` due answers ahead of a finishing walk
     - ``walk_answer_block``, ``walk_answer_mix``, ``fence_ack_busy_lane``, ``random``, ``random_fastmem``
   * - first waiter of a walk that finishes answered ahead of younger entries with count zero
     - ``fe checker:`` finishing walks ahead of due answers
     - ``walk_answer_run``, ``walk_answer_mix``, ``fence_ack_busy_lane``, ``random``, ``hit_latency``
   * - ready waiter with a count above zero passed by a walk that finishes
     - ``fe checker:`` ready waiters passed by a finishing walk
     - ``fence_ack_busy_lane``, ``fence_held_back``, ``walk_again_early_free``, ``walk_answer_mix``, ``random_fastmem``
   * - waiter with count zero and a clear spent flag answered while a mark is left
     - ``fe checker:`` due answers beside marks
     - ``fence_ack_busy_lane``, ``random``
   * - stale entry answered by its count ahead of a waiter
     - ``fe checker:`` stale entries ahead of waiters
     - ``walk_answer_retry``
   * - younger entry with a smaller count answered ahead of an older ready waiter
     - ``fe checker:`` smaller counts ahead of older ready waiters
     - ``walk_answer_mix``
   * - first waiter of a walk that finishes passed by a smaller count
     - ``fe checker:`` finishing walks passed by a smaller count
     - ``walk_answer_block``, ``walk_answer_mix``
   * - merge onto a walk with a spare
     - ``fe checker:`` merges with a spare
     - ``walk_answer_mix``
   * - queued request whose debt is converted at its walk's finish
     - ``fe checker:`` debts at a finish
     - ``walk_answer_mix``
   * - two walks or more dropped in one cycle
     - ``fe checker:`` cycles with two drops or more
     - ``ar_backpressure``, ``random``
   * - one hit a cycle while six walks stay in flight
     - ``window cycles`` and ``reads outstanding in the window`` lines
     - ``hit_latency``
   * - walker overhead with six walks and AR waits
     - ``walker overhead with six walks`` lines
     - ``walk_overhead_six``
   * - reset with walks and a fence in flight
     - ``corners: resets``, with both
     - ``reset_traffic``, ``random``
   * - walk caches filled past their size, reuse and eviction as predicted
     - ``walk caches`` lines
     - ``wcache_capacity``
   * - old translation accepted before a fence
     - scoreboard ``old translations accepted``
     - ``super_mix``, ``random``
   * - exact address fence, other pages kept
     - no walk for the unfenced pages
     - ``afence_exact``
   * - splintered piece of each kind after an address fence
     - new frame in every covered sharer
     - ``afence_splinter``
   * - fence with five or six walks in flight
     - ``fences with five or six reads outstanding``
     - ``fence_walks_random``
   * - acknowledge latency of every fence
     - ``ack after N cycles`` histogram
     - ``fence_walks_random``
   * - fence on each cycle around a lookup and around a last R beat
     - ``fence offsets from the last R beat``
     - ``retire_walk_in_flight``, ``fence_around_miss``
   * - slot reused while the old walk runs
     - ``slot taken by the second context``
     - ``retire_walk_in_flight``
   * - older contexts retired per new context
     - ``older contexts lost their slots``
     - ``slot_exhaustion``
   * - no slot at all
     - hit-lane RETRY events for the 33rd context
     - ``mc_no_slot``
   * - hfence.gvma around a sweep pass end
     - ``offsets from the sweep pass end``
     - ``mc_gvma_sweep_end``
   * - walk-cache hit after a switch and after an eviction
     - ``reads:`` lines
     - ``wcache_return``
   * - RETRY allowed by a fence and by slot pressure
     - scoreboard ``RETRY allowed`` line
     - ``random``, ``slot_exhaust``
   * - longest walk under address fences
     - ``longest walk`` line, and the per-port ``longest walk`` summary
     - ``fence_storm_sv39``, ``fence_storm_sv48``
   * - address fence on each cycle around a last R beat, with waiters
     - ``fence N cycles after the last R beat`` lines
     - ``afence_hit_walk``
   * - two contexts map one address to different frames
     - ``corners: alias`` hits
     - ``ctx_alias``, ``alias_concurrent``, ``rev_tag_bare``, ``global_bare_context``
   * - a 2 MiB and a 4 KiB mapping of one frame
     - ``corners: size mix`` hits
     - ``super_mix``, ``super_4k_concurrent``, ``random``
   * - slot retired while its walk is in flight
     - ``corners: retire with walk``
     - ``retire_walk_in_flight``, ``rev_evict_walk``, ``evict_walk_in_flight``, ``mc_evict_reuse``
   * - fence between a walk's leaf read and its answer
     - ``corners: fences between leaf read and answer``
     - ``fence_around_miss``, ``afence_hit_walk``, ``mc_fill_hold``, ``afence_free_race``, ``fence_global_new_slot``, ``fence_leaf_window``
   * - two walks fill one set in adjacent cycles
     - ``corners: same-set fills in adjacent cycles``, and ``identical``
     - ``fill_same_set``, ``same_set_burst``
   * - superpage fills answered in adjacent cycles
     - ``corners: superpage fills``
     - ``super_fill_pair``, ``superpage_back_to_back``
   * - miss of a page while its fill may be pending
     - ``corners: fill races``
     - ``walk_finish_race``, ``miss_around_finish``
   * - answer after a fence removed a changed translation
     - ``corners: re-asks after a fence removed the translation``
     - ``fence_forms``, ``afence_exact``, ``splinter_fence``, ``wcache_gvma``, ``wcache_nonleaf``
   * - new context waits for a sweep
     - ``corners: no free slot``, ``answered after a sweep end``
     - ``mc_no_slot``, ``slot_reserve_lru``
   * - walk of 24 reads
     - ``corners: walks of 24 reads``
     - ``walk_overhead``
   * - reset in traffic with reads and a fence in progress, and a request in
       the first cycle after it
     - ``corners: resets``
     - ``reset_traffic``, ``reset_in_fence``
   * - request in the first cycle after reset
     - ``corners: resets``, first cycle and first ready
     - ``reset_zero_traffic``

Model cross-check with Spike
----------------------------

Because every expected value comes from the reference model, ``make
test-spike`` checks the model itself against Spike, the RISC-V ISA
simulator. The model's builder writes the page tables, the model predicts
each access, and a bare-metal program makes the same access on Spike through
the same tables. It then compares the fault cause, stval, htval and the value
loaded or stored with the model's answer. The cases run in S, VS, U and VU
mode and as HLV, HLVX and HSV with ``hstatus``.SPVP set and clear. They
include loads, stores, AMOs, fetches and HLVX loads under both SUM and MXR
bits, each walk check of the interface specification at each stage where it
applies, and access faults on PTE reads. Misaligned accesses are not run,
because the model does not define them. The last run had 272 cases in 390
runs, and Spike and the model agreed on all of them. The cases are listed in
``dv/spike/README.rst``.

Walker unit test
----------------

The walker has a unit testbench of its own (``dv/unit/ptw/tb_ptw.sv``,
``make test-ptw``). It runs ``vt_ptw`` with ``vt_axi`` and the walker and
AXI checkers against a model of the front end, a memory with random delays
and the reference walk in ``ptw_ref_pkg.sv``, in an ``HYP=1`` and an
``HYP=0`` build. Its random phases start walks on every slot, among them
slots 10 and 12, whose vsatp roots lie just beyond the guest-physical range,
so every walk they start reads nothing. The scoreboard expects such a walk to
ask for no read and to finish on ``ptw_self_*`` exactly one cycle after its
start, with the reference result in ``ptw_res_all``, and its context to be
free from the cycle after. In the ``HYP=1`` build the coverage case fails
unless the random phases had such a finish, one beside a finish on
``ptw_fin_*`` and one beside an R beat.

The scoreboard works out which running walks are dropped in each cycle: a
killed or cancelled walk whose read waits in the AR queue or has not been
requested. It expects exactly those entries on ``ptw_drop``, ``ptw_filled``
in the next cycle, and from then on a result in ``ptw_res_all`` with the
retry bit alone. Such a walk must never finish on ``ptw_fin_*``. After every
check cycle that does not finish its walk it expects one pulse on
``ptw_next_*`` for that walk, and no pulse otherwise. A walk that finishes
on ``ptw_fin_*`` must have had one pulse less than the reads it took on the
read port. A dropped walk must have had as many pulses as its reads after
the first, counting a read that it asked for and never took. The coverage
case fails unless some pulse came for a read that was held behind a start.

Two directed cases on drops run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - stimulus and expected result
   * - cancel of walks whose reads wait in the AR queue
     - With ARREADY low, the read of walk 0 waits on AR and those of walks 1
       to 3 in the AR queue. Walks 1 and 2 are cancelled in one cycle. Both
       are on ``ptw_drop`` in that cycle, their reads leave the queue, and in
       the next cycle ``ptw_filled`` pulses for both, their results hold the
       retry bit alone, and walk 5 starts on context 1. Neither finishes on
       ``ptw_fin_*``, and walks 0, 3 and 5 finish without the retry bit once
       ARREADY rises.
   * - drops beside a finish on ``ptw_fin``
     - Walk 0 reads one PTE with ARREADY high. Then ARREADY falls, the read
       of walk 1 waits on AR and those of walks 2 and 3 in the AR queue.
       Walks 2 and 3 are cancelled in the check cycle of walk 0's R beat,
       and both are on ``ptw_drop`` in the cycle in which walk 0 finishes on
       ``ptw_fin_*`` without the retry bit.

The directed cases below run in the ``HYP=1`` build only, because without a G
stage no walk reads nothing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - stimulus and expected result
   * - walks that read nothing, one a cycle among R beats
     - Four nested Sv48 walks of 15 reads or more take contexts 0 to 3, and
       the memory holds their first R beats and then answers every read
       after a fixed delay of one cycle, so an R beat arrives in every cycle. Six walks
       that read nothing start one a cycle from the first released beat on.
       Each finishes on ``ptw_self_*`` exactly one cycle after its start,
       with an implicit guest-page fault at its root's guest-physical
       address, on contexts 4 and 5 in turn. The test fails if any cycle
       from the first start to the last finish has no R beat.
   * - walk that reads nothing, killed in its start cycle and in the next
     - Two walks that read nothing start back to back. The slot of the first
       is killed in its start cycle, and it finishes with the retry bit. The
       slot of the second is killed in its finish cycle, and it keeps the
       fault that its start wrote.
   * - walks that read nothing use no AXI ID and free their context after
       two cycles
     - Five walks wait for their held R beats, so a walk that reads nothing
       takes context 5. ``ptw_start_rdy`` is low only in the cycle after
       its start, a second walk that reads nothing takes context 5 two cycles
       after the first, and a walk that reads takes it two cycles after
       that, with its first read in its start cycle. While the two walks run,
       no read is requested on context 5, ID 5 is not on AR and the AR queue
       holds nothing for it.

Running
-------

``make test-top`` builds the default build under ``$(BUILD)/top/base`` and
runs every test that the list gives for it, several at a time
(``TOP_JOBS``, by default the number of processors). ``make test-top-d0``,
``test-top-h0`` and ``test-top-d0h0`` do the same for the ``DEDUP=0``,
``HYP=0`` and both-off builds, which run the random test and their own
directed tests, and ``make test-top-variants`` runs all three. Each run
prints one line per test and a closing ``N passed, N failed`` line, and fails
if any test fails that ``dv/tests/known_failures.txt`` does not list.
``TOP_TESTS="name ..."`` selects tests. Logs are in
``$(BUILD)/top/logs/<build>/<test>_<seed>.log``.

An entry of a known-failure list gives the build, test and seed, the expected
error message in double quotes (an extended regular expression) and the
reason. A failed run counts as known only if it exits through its own verdict
(``TEST <name> FAILED with N errors``, exit status 1) and its log holds N error
lines, all matching the message. Any other line with ``ERROR``, ``%Error``,
``%Fatal``, ``FAILED``, ``Assertion failed`` or ``watchdog`` fails the run, as
does a crash or a time-out. The agent's and the system test's lists and
``make coverage`` apply the same rule (``dv/tests/known_failures.py``).

On 8 cores, once the builds were done, ``make test-top`` took about 2.5
minutes and ``make test-top-variants`` about 3 minutes, most of it in the
``random`` and ``dedup_workload`` runs of the ``DEDUP=0`` build, and each
build took 30 seconds to a minute more. Those times were taken when the list
held 60 tests, before the 17 that followed (among them the fence storms and
the address-fence tests), and have not been taken again on the current list
of 91. To keep
the run short, ``mc_fence_storm`` runs 1,500 requests per port and one seed,
the directed ordering tests run one seed, and none of them runs in the
both-off build.

``make dedup-compare`` runs the dedup workload in the default and ``DEDUP=0``
builds on the same seed and passes when the default build walks at least
40% less often.

Every run uses ``+verilator+rand+reset+2`` with the test's seed, so the block
starts from random state, and the build uses ``--x-initial unique`` and
``--x-assign unique``.

Shootdown agent testbench
-------------------------

The shootdown agent, ``vt_sda``, has its own top-level testbench in
``dv/sda``. It runs eight agents (or nine, spread over the node numbers of
the ``NODES`` 64 build) on a fabric model, each with models of its hart, its
TLB fence port, its L1 TLBs, its drain and its firmware, and checks every
port of every agent against the transaction-level reference model of the
agent. The model and the tests were written from the shootdown agent part of
the interface specification, without reading the RTL of the units. How the
model and the device models work is described in ``dv/sda/README.rst``.

Checks in every agent test
~~~~~~~~~~~~~~~~~~~~~~~~~~

These run in every test, whatever it drives:

- every request an initiator presents: its target (lowest first), its
  converted fields, its generation, one a cycle, and no operation started
  during another's fan-out or after a time-out before ``GEN`` is written;
- every fence at each TLB port: the hart's own, or exactly the next page
  fence (or the one fence without address) of the oldest unfinished request,
  one fence at a time, held until accepted, never after its entry's limit,
  and a next request only after the previous one is applied;
- every L1 flush: the same fence, presented after its TLB acknowledge, one
  outstanding at a time;
- every drain: ``drain_req`` held to ``drain_ack`` and low in the cycle
  after, covering the entries applied before it rose;
- every answer: in queue order, done only after all fences and flushes of the
  request were acknowledged and a drain that rose after them was
  acknowledged before the entry's limit, error only for a malformed request
  or an entry at its limit;
- every response taken by an initiator: counted or stray exactly as the
  specification says, time-outs to the cycle, and ``DONE``, ``STATUS``,
  ``EVENT``, ``TIMEOUT_NODE``, ``ERROR_NODE`` and every other register read
  against the model, ``irq`` exactly one cycle after each ``EVENT`` read;
- ``core_fence_ack`` in the cycle of the TLB's acknowledge of a hart fence,
  never otherwise, and at most 34 cycles after the hart presented it;
- ``PSLVERR`` only on a refused ``PUSH``, ``PREADY`` high in every cycle out
  of reset, ``PRDATA`` zero whenever ``PSEL`` is low or ``PWRITE`` is high,
  the response input always ready, the request input ready whenever the
  target queue has room, also in the two cycles between a fall of ``rst_n``
  and the agent's own reset;
- from the second rising edge after ``rst_n`` falls until the first cycle
  out of reset, no ready, valid, acknowledge or ``irq`` output high, and no
  unknown control output ever;
- with the edge watch on, no change of the ``fab_*`` and ``apb_*`` outputs
  and ``irq`` between rising edges;
- an APB read and a hart fence in the first cycle after every reset.

A command completes without error only when every target answered done, so
these checks together are the guarantee of the specification: no command
completes without error before every target in its mask has fenced, flushed
and drained its request.

Agent tests
~~~~~~~~~~~

The list is ``dv/sda/sda.list``. Tests marked ``n64`` also run in the
``NODES`` 64 build. The ``small`` build (four agents, two operations, command
and target queues of two, ``PAGES_W`` 4) runs 23 of the tests, among them the
queue, limit, review and random tests, so that every queue index wraps
many times.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - stimulus and expected outcome
   * - ``smoke`` (n8, n64)
     - One page from node 0 to node 1. ``DONE`` is 1 and the target saw its
       fence.
   * - ``regs`` (n8, n64)
     - Every register read before any write, then all ones, a pattern, each
       byte strobe alone and zero, read back after each. Writes to read-only
       and unmapped offsets and to mask words above ``NODES``. ``GEN_NEEDED``,
       ``PUSH`` before ``GEN``, ``irq`` with each enable, ``EVENT`` cleared by
       writing ones.
   * - ``fence_types``
     - Every type with every combination of ASID, VMID and address valid.
       The malformed ones (hfence.vvma without VMID) are refused.
   * - ``malformed``
     - Type 3 and hfence.vvma without VMID refused with ``PSLVERR`` and
       ``EVENT``.MALFORMED, also when the range is empty.
   * - ``range_empty``, ``range_limits``, ``range_max_clamp``, ``gvma_range``
     - Design review S3 and S5. An empty range and a mask with only the own
       node complete at push with no message. A count of 2^``PAGES_W``-1
       reaches the target as that many page fences, one more as one fence
       without address, and so do 32-bit counts above it. ``RANGE_MAX``
       written above its limit reads back as the limit, ``RANGE_MAX`` 0 sends
       every range without address, and a range wraps at 2^52. hfence.gvma
       over 40 pages reaches the TLB as one fence. ``s3_range`` and
       ``s5_gvma`` are the same tests under the review's names.
   * - ``push_no_gen``
     - ``PUSH`` before ``GEN``: refused, ``EVENT``.NO_GEN, then accepted.
   * - ``cq_full``, ``tq_full``
     - The command queue fills while every target drains slowly (some pushes
       refused with CQ_FULL), and seven initiators fill one slow target's
       queue. Everything completes.
   * - ``cross_initiators``
     - Nodes 0 and 1 name each other in the same cycles, twenty times, with
       hart fences on every node. Both commands complete every time.
   * - ``inject``
     - Requests no firmware could send, put straight into the fabric: an
       unknown operation, type 3, hfence.vvma without VMID, and a count of 0
       with an address. The target answers (error for the malformed ones,
       done for the empty range) and the initiator counts them as stray.
   * - ``timeout_ini``, ``timeout_tgt``, ``timeout_race``
     - An initiator times out on a target whose drain never ends
       (``TIMEOUT_NODE``, ``GEN_HOLD``, nothing starts until ``GEN``). A
       target answers at its limit with an L1 that never acknowledges (the
       next entry also ends at its limit) and with a drain that never ends
       (``ERR_ANSWER``, ``ERROR_NODE``, ``TGT_LIMIT``). Answers arrive at
       every offset around the initiator's time-out.
   * - ``s1_late_answer``, ``s1_wrap``
     - Design review S1: X times out on a slow Y, is reset alone, pushes C2 to
       Y. Y's late answer to C1 is stray and ``DONE`` does not move until Y
       answers C2. The same with ``OPS`` time-outs and no reset.
   * - ``s2_hart_sweep``
     - Design review S2: a six-page range at a target whose TLB takes the
       full 16 cycles, with the hart's fence presented in each cycle of the
       range in turn. Every acknowledge within 34 cycles, the worst printed.
   * - ``s4_hung_drain`` (``ce8_hung_drain``)
     - Design review S4: one hart never acknowledges its drain while all
       others keep issuing, a third of their commands naming it. Every command
       that names it ends with an error, the hung node answers at its limit,
       and every command that does not name it completes without error.
   * - ``ce1_gen_match`` to ``ce11_op_keeps_gen``
     - The counterexamples of the protocol model, one test each as the model
       describes them: C1's request held in X's output register past its
       time-out (CE1), a push held in ``GEN_HOLD`` (CE2), pushes after a lone
       reset (CE3), an entry's limit with its TLB fence in flight (CE4) or its
       L1 flush outstanding (CE5), an instant drain behind a slow L1 (CE6), a
       reset during a drain (CE7), two requests applied apart (CE9), a drain
       outliving one to eight limit answers (CE10), and a ``GEN`` write with
       an operation whose target was reset (CE11).
   * - ``reset_ini``, ``reset_tgt``, ``reset_system``, ``reset_first_cycle``
     - Lone resets of an initiator and of a target in mid-traffic, whole
       system resets in mid-traffic, and every node reset alone while
       messages are in flight toward it. Firmware reboots with a new
       generation. Every operation ends, and answers from before a reset are
       stray.
   * - ``reset_async_edge``
     - Node 1 (node 7 of NODES 64) is reset 16 times in mid-traffic, with
       ``rst_n`` falling 0.25 ns after a rising edge, 0.5 ns before and after
       the falling edge, and 0.25 ns before the next rising edge, in turn.
       Every other reset lasts the minimum of two cycles and the others 3 to
       8. Before each fall the fabric holds the node's request output or its
       response output, so that a message is presented when ``rst_n``
       falls, and in two rounds of three a read of ``TIMEOUT`` or ``DONE``
       or a refused ``PUSH`` of a malformed command has its access phase in
       the cycle of the fall. The ``fab_*`` and ``apb_*`` outputs and
       ``irq`` must not change between 0.1 ns after a rising edge, just
       after the fall and 0.1 ns before the next edge. The agent must work
       as usual until the second rising edge after the fall, with presented
       messages unchanged, ``PREADY`` and ``fab_rsp_rx_ready`` high, and then
       keep every output of the reset table low until its first cycle out
       of reset, in which an APB access must complete. After each reset the
       node reads ``STATUS`` and ``DONE`` before it boots, and the model
       checks that even a two-cycle reset cleared them. At least 12 falls
       must find a message presented and 8 an access phase.
   * - ``random``, ``random_errors``, ``random_resets``, ``random_timeouts``
     - Every node pushes random commands for 30,000 cycles, with hart fences,
       random fabric delays and backpressure, TLB ready gaps, random L1 and
       drain delays. ``random`` (n8, n64) must see no time-out and no limit
       answer. ``random_errors`` hangs a drain or an L1 for a while and then
       resets the node. ``random_resets`` resets single nodes and the whole
       system. ``random_timeouts`` sets ``TIMEOUT`` between 40 and 340
       cycles, changing it and ``GEN`` while operations are in flight.
   * - ``measure_fanout``, ``measure_latency``, ``measure_target``,
       ``measure_hart``
     - The measurements below, each checked against its bound.
   * - ``cover_hart_types``
     - The hart sends every type with every combination of ASID, VMID and
       address valid, alone and while the sequencer applies a 40-page range
       on the same TLB port. Each fence reaches the TLB unchanged and is
       acknowledged.
   * - ``cover_ranges``
     - With ``RANGE_MAX`` 8, counts of 1 and 8 arrive as that many page
       fences, and counts of 9 and 2^32-1 as one fence without address. Six
       pages from 2^52-3 wrap to page 0. With ``RANGE_MAX`` 0 a one-page
       command arrives without address.
   * - ``cover_queues``
     - One target holds its drain. Node 0 fills every operation and its
       command queue (``STATUS`` shows ``CQ_DEPTH`` + ``OPS`` pending and
       CQ_FULL, and one more push is refused), and the other nodes then fill
       the target queue with requests waiting at its input. After the drain
       is released every command completes without error.
   * - ``cover_resets`` (n8)
     - A lone reset of node 0 with every operation live and a command
       queued: the commands are lost, ``DONE`` stays 0, and the answers that
       come back are stray. A reset of node 3 with two entries and its drain
       running, of node 5 with a TLB fence beside an open L1 flush, and of
       node 7 while a request and an answer travel to it. The initiators of
       the lost entries time out with the reset node in ``TIMEOUT_NODE``.
       Afterwards every node serves every other.

Agent cover points
~~~~~~~~~~~~~~~~~~

Every run prints a ``cover:`` line with a counter for each cover point it
reached. Most counters are kept by the testbench from the port traffic. The
``cover_*`` tests count their own points, each after the check that shows
the case. ``make coverage`` reads the table below. A point is seen when each
test of its last column has a passed run, in any agent build, whose
``cover:`` line shows every counter of the middle column above zero. A
missed point fails the target.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - cover point
     - counter
     - test
   * - sfence.vma page fence at a target
     - ``target_fence_type0_page``
     - ``fence_types``
   * - sfence.vma fence without address at a target
     - ``target_fence_type0_whole``
     - ``fence_types``
   * - hfence.vvma page fence at a target
     - ``target_fence_type1_page``
     - ``fence_types``
   * - hfence.vvma fence without address at a target
     - ``target_fence_type1_whole``
     - ``fence_types``
   * - hfence.gvma at a target, also when pushed with a range
     - ``target_fence_type2_whole``
     - ``fence_types``, ``gvma_range``
   * - hart fence of each type, with and without address, passed to the TLB
     - ``hart_fence_type0_page``, ``hart_fence_type0_whole``,
       ``hart_fence_type1_page``, ``hart_fence_type1_whole``,
       ``hart_fence_type2_page``, ``hart_fence_type2_whole``
     - ``cover_hart_types``
   * - hart fence waiting behind a sequencer fence
     - ``hart_fence_behind_sequencer_fence``
     - ``s2_hart_sweep``
   * - sequencer fence in the cycle after a hart fence's acknowledge
     - ``sequencer_fence_right_after_hart_fence``
     - ``s2_hart_sweep``
   * - fence on the TLB port during a drain
     - ``fence_during_drain``
     - ``cross_initiators``
   * - range of one page
     - ``range_one_page``
     - ``cover_ranges``
   * - count equal to ``RANGE_MAX``
     - ``range_at_range_max``
     - ``cover_ranges``
   * - count above ``RANGE_MAX``, sent without address
     - ``range_over_range_max``
     - ``cover_ranges``
   * - count of 2^``PAGES_W``-1 sent as a range
     - ``range_count_at_limit``
     - ``range_limits``
   * - range across page 2^52-1
     - ``range_wraps``
     - ``cover_ranges``
   * - ``RANGE_MAX`` 0
     - ``range_max_zero``
     - ``cover_ranges``
   * - empty command completed at push
     - ``push_completed_empty``
     - ``range_empty``
   * - request with address and COUNT 0 at a target
     - ``range_count_zero_at_target``
     - ``inject``
   * - ``PUSH`` refused with NO_GEN
     - ``push_refused_no_gen``
     - ``push_no_gen``
   * - ``PUSH`` refused with MALFORMED
     - ``push_refused_malformed``
     - ``malformed``
   * - ``PUSH`` refused with CQ_FULL
     - ``push_refused_queue_full``
     - ``cq_full``
   * - operation timed out (TIMEOUT)
     - ``initiator_time_out``
     - ``timeout_ini``
   * - time-out before the fan-out ended
     - ``time_out_during_fan_out``
     - ``ce1_gen_match``
   * - answer counted in the cycle of the time-out
     - ``answer_in_time_out_cycle``
     - ``timeout_race``
   * - error answer counted (ERR_ANSWER)
     - ``error_answer_counted``
     - ``timeout_tgt``
   * - target entry answered at its limit (TGT_LIMIT)
     - ``limit_answer``
     - ``timeout_tgt``
   * - limit in the middle of a range
     - ``limit_in_mid_range``
     - ``timeout_tgt``
   * - limit with the entry's L1 flush outstanding
     - ``limit_with_l1_flush_open``
     - ``ce5_limit_l1_inflight``
   * - malformed request answered with ERR
     - ``malformed_request_at_target``
     - ``inject``
   * - stray response (STRAY)
     - ``stray_response``
     - ``s1_late_answer``
   * - ``GEN`` written with operations in flight
     - ``gen_write_with_operations_live``
     - ``ce11_op_keeps_gen``
   * - lone reset of one node
     - ``reset_lone_node``
     - ``reset_ini``
   * - reset of every node at once
     - ``reset_with_others``
     - ``reset_system``
   * - APB access in the first cycle out of reset
     - ``apb_access_first_cycle_out_of_reset``
     - ``reset_first_cycle``
   * - reset with every operation live and commands queued
     - ``reset_with_own_commands_live``
     - ``cover_resets``
   * - answer to a command lost in a reset, stray
     - ``answer_to_lost_command_stray``
     - ``cover_resets``
   * - target reset with two entries and its drain running
     - ``reset_with_entries_and_drain``
     - ``cover_resets``
   * - target reset with a TLB fence beside an open L1 flush
     - ``reset_with_fence_and_flush_open``
     - ``cover_resets``
   * - request and answer dropped by the fabric at a reset
     - ``message_dropped_in_reset``
     - ``cover_resets``
   * - every command between every pair of nodes completed after those
       resets
     - ``served_after_reset``
     - ``cover_resets``
   * - every operation live and the command queue full
     - ``initiator_operations_and_queue_full``
     - ``cover_queues``
   * - target queue full with a request waiting
     - ``target_queue_full_request_waiting``
     - ``tq_full``, ``cover_queues``
   * - request held at the initiator's output by the fabric
     - ``request_held_by_fabric``
     - ``ce1_gen_match``
   * - drain covering two or more entries
     - ``drain_batch_of_two_or_more``
     - ``tq_full``
   * - drain whose entries all reached their limit
     - ``drain_with_every_entry_gone``
     - ``ce10_drain_clamp``

With the ``cover_*`` tests in the list, ``make coverage-report`` read the 98
runs of ``make test-sda`` in the three builds and found 93 of 93 line points
and 178 of 178 branch points of ``rtl/vt_sda*.v`` covered, with the port
arbiter's illegal state excluded, and every point of the table seen. The
older tests alone had already covered every line and branch point but that
one, because Verilator places few points in the agent's RTL. The table above
therefore says more about what the tests reach than the figures do.

Agent measurements
~~~~~~~~~~~~~~~~~~

Each figure is printed on a ``MEASURE`` line of the test that measured it,
by ``make test-sda``, and the test fails when it exceeds its bound. The
values below were measured on the unit RTL as it stood when this testbench
was brought up, before the units were merged into one branch, and are to be
taken again on the merged design.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 32

   * - figure
     - bound
     - measured
     - test
   * - hart fence acknowledge through the agent, worst case
     - 34 cycles
     - 33 cycles
     - ``measure_hart`` (random traffic, about 1,000 fences a node),
       ``s2_hart_sweep`` (32)
   * - requests per cycle in a fan-out, fabric always ready
     - 1
     - 1.00 (7 in 7 cycles, 8 in 8)
     - ``measure_fanout``
   * - cycles without a request between queued commands
     - 2
     - 0
     - ``measure_fanout``
   * - ``PUSH`` access to first request
     - 3 cycles
     - 2 cycles
     - ``measure_latency``
   * - last answer to ``irq``
     - 5 cycles
     - 4 cycles
     - ``measure_latency``
   * - ``PUSH`` to ``irq``, one page, 1, 4, 7 and 8 targets
     - none
     - 47, 50, 53, 54 cycles
     - ``measure_latency``, with a fabric delay of 10 cycles each way, TLB
       acknowledge 4, L1 acknowledge 2 and drain 8 cycles (8 targets in the
       ``n64`` build)
   * - request to first TLB fence, TLB acknowledge to L1 flush and to the
       next fence, L1 acknowledge to ``drain_req``, ``drain_ack`` to answer,
       answer to next answer, hart fence to TLB port
     - 3, 2, 2, 3, 2, 1, 1
     - 2, 1, 1, 1, 1, 1, 0
     - ``measure_target``

Running the agent tests
~~~~~~~~~~~~~~~~~~~~~~~

``make test-sda`` builds ``n8``, ``n64`` and ``small`` under
``$(BUILD)/sda``, two build jobs each, and runs the list two runs at a time
(``SDA_JOBS``).
``SDA_TESTS="name ..."`` selects tests. The run prints one line per test and
seed and closes with ``N passed, N failed``. Runs listed in
``dv/sda/known_failures.txt`` (none at present) are reported but do not fail
the target. The three builds carry the coverage counters that ``make
coverage`` reads. The list holds 98 runs. With one run and one build job at a
time (``SDA_JOBS=1``), on this machine shared with other builds, the runs took
about two minutes once the builds were done, and each build took two to three
minutes.

System test with the shootdown agent
------------------------------------

The system testbench (``tb_sys`` in ``dv/sys/``) checks the guarantee of a
remote fence from end to end. Two nodes each hold a ``vt_sda`` in front of a
``vt_tlb``, and both TLBs read one page-table image through their own AXI
memory models, so a store by one node's firmware is seen by both. The TLBs
are built at reduced sizes (16 sets, 8 superpage entries, 8 slots, 16
G-stage TLB entries, 8 non-leaf cache entries), the agents with ``NODES`` = 2
and ``TQ_DEPTH`` = 4. The tests use at most five contexts per TLB, so the
slot table never retires a slot for lack of room, and the scoreboard's
slot rules, which assume 16 slots, still hold.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - part
     - job
   * - fabric model (``vt_sys_fabric``)
     - One instance per network. Takes each message with random backpressure,
       delivers it exactly once to its DST after 1 to 30 cycles, in random
       order, and checks that a presented message is held unchanged and
       carries its sender as SRC.
   * - hart model (``vt_sys_hart``)
     - Presents the hart's own fences on the core fence port and checks each
       acknowledge against the agent's bound of 34 cycles.
   * - L1 flush and drain models
     - Acknowledge each flush after 1 to 12 cycles and each drain after 1 to
       21, with random ready, and check one flush at a time and the
       ``drain_req`` handshake.
   * - firmware tasks
     - Write ``GEN``, ``RANGE_MAX`` (8) and ``IRQ_ENABLE`` over APB, stage and
       push commands, and wait on ``irq`` or by polling ``STATUS`` until
       PENDING reads zero. They then check ``DONE`` and that no error event
       is set.
   * - L1 request models and port scoreboard
     - The models of the top-level testbench. The scoreboard of each TLB sees
       every fence at its fence port, from the hart and from the agent, and
       checks every answer as in the top-level tests. Each TLB fence must be
       acknowledged within 16 cycles.
   * - command scoreboard (``vt_cmd_board``)
     - A second scoreboard per TLB that knows nothing of the port. When the
       firmware sees a command complete, the fences that the command makes
       its target apply (after the conversion of the specification, so a
       count above ``RANGE_MAX`` or an hfence.gvma loses its address) are
       entered with the image version of the push. From then on, an answer
       of the target that reflects a change made before the push and
       covered by the command is an error. Before that, the old
       translation is accepted. At completion the testbench also checks
       that the target's TLB and its L1 flush port acknowledged each of
       those fences after the push.

A failure seen only by the command scoreboard points at the agent, and one
seen by the port scoreboard at the TLB. In each directed case the target
first loads the pages until they hit, the initiator's firmware changes one
or more of them (a new frame or an invalid PTE), pushes the command naming
the target and waits for it, and the target then asks for every changed page
on both request ports. Each answer must equal the reference model's
translation of the current tables, and so must pages that the command leaves
alone. Every case runs from node 0 to node 1 and back.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - cases
   * - ``sfence_asid``, ``sfence``
     - sfence.vma with and without ASID, of one page (new frame, completion
       on ``irq``) and of the whole address space (invalid PTE, completion by
       polling)
   * - ``hvvma_asid``, ``hvvma``
     - hfence.vvma of VMID 3 with and without ASID, VS-stage leaf changed,
       the same two rounds
   * - ``hgvma_vmid``, ``hgvma``
     - hfence.gvma with VMID 3 and without a VMID, G-stage leaf of the
       page's guest page changed, pushed with an address (sent without one)
       and without
   * - ``range_pages``
     - five pages by sfence.vma with ASID and by hfence.vvma, the first,
       middle and last page changed, the pages on either side kept
   * - ``range_over_max``
     - twelve pages, above ``RANGE_MAX``, so the request goes without an
       address. A page beyond the range is changed too and must be new after
       completion.
   * - ``random``
     - Both nodes' firmware change random pages of five contexts in either
       stage and fence them on the other node with one or two commands in
       flight, of every form. The harts issue their own fences, and both
       TLBs take random requests on both ports throughout. Each changed page
       is asked for on the target before the change and after completion.
       Seeds 1, 2 and 3.

The test does not reset a node, time out, or send malformed or empty
commands. The agent's own testbench covers those. Node counts above two are
not run here.

``make test-sys`` builds one binary under ``$(BUILD)/sys`` (Verilator at
``-O1``, two build jobs, every checker of both blocks bound) and runs the list
``dv/sys/sys.list`` two runs at a time, closing with ``N passed, N failed``.
``SYS_TESTS="name ..."`` selects tests, and ``+ITERATIONS=n`` sets the number
of rounds of each firmware in ``random`` (30 by default) for longer runs
outside CI. On the first merge of the agent all
11 runs passed. The build took about 3 minutes and the runs about 20
seconds. To see that the command scoreboard can fail, we once ran a copy of
the testbench that shifted every address fence by one page between the
agent and the TLB (and its port monitor). Every directed address case and
all three random seeds failed on the command scoreboard alone. Outside the
list, ``random`` also passed on seeds 4 to 31 and, with ``+ITERATIONS=200``
(about 300 commands from each node), on seeds 1 to 4.
