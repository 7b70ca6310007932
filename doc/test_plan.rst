Veldt-TLB top-level test plan
=============================

The top-level testbench runs the whole block, ``vt_tlb``, against behavioral
models of everything around it. Every response is checked by the scoreboard
against the transaction-level reference model, which walks the same page
tables that the AXI memory model serves. The tests were written from the
interface specification and the RISC-V privileged specification, with no look
at the RTL, and where the two disagree the specification decides.

Testbench
---------

``tb_top`` holds the clock, the block, the AXI memory model, one L1 request
model per request port, the core model, the reference model and the
scoreboard. It takes the test name and seed as plusargs (``+TEST=``,
``+SEED=``) and a cycle limit (``+MAXCYCLES=``). ``+RANDOM_SCALE=n``
multiplies the request count of the tests that draw random traffic from the
common world (``random``, ``random_fastmem``, ``ar_backpressure`` and the
like), for long runs outside CI. The build variant comes from
the ``DEDUP`` and ``HYP`` parameters of ``tb_top``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - part
     - job
   * - L1 request model (``vt_l1_model``)
     - Presents directed requests in order and random requests drawn from the
       test's target set, with random free IDs unless the test names them
       (``id_plan``). It holds valid and the fields until ready, keeps one
       request per ID, takes both lanes every cycle, and presents a request
       again when it is answered RETRY, at once or after a delay that the
       test sets (``retry_delay``).
   * - core model (``vt_core_model``)
     - Drives ``rst_n`` and the fence port. Resets are asserted and released
       between clock edges. One fence is sent at a time, and its acknowledge
       is handed to the scoreboard after the answers of the same cycle.
   * - AXI memory model, reference model, scoreboard
     - From the model package (see the model README). The memory has 40 to
       120 cycles of latency, optional ARREADY stalls, R gaps and errors, and
       is reset with the block. A test can place the R beats of a PTE's
       reads on chosen cycles (``mem_place_beat``).
   * - test sequences
     - Methods of ``vt_test`` in ``dv/tb/vt_tests_*.svh``, one per named
       test. They build the page tables before the block leaves reset and
       then drive traffic, page-table changes, fences, context switches and
       resets.

The testbench samples the block on the falling clock edge and drives it on
the rising edge. A request that the L1 model decides on in cycle n is
presented in cycle n+1, which is the cycle its latency counts from. The L1
and core models keep their state in classes (``vt_l1_agent``, ``vt_core``)
that thin pin modules step every cycle, so the tests, which are methods of
``vt_test``, can call them directly.

Power-on reset falls at time 1 rather than at time 0. With
``--x-initial unique`` a flop can start at any value, and only a falling
``rst_n`` guarantees that every flop and checker sees the reset. The plusarg
``+RESET_AT_ZERO``, or a test named ``reset_zero_*``, holds ``rst_n`` low
from time zero instead, with no falling edge before its first release, so
the flops reset at the first rising clock edge. The testbench fails such a
run if ``rst_n`` falls before its first release.

Checks in every test
--------------------

These checks run all the time, whatever the test does. Each failure prints an
``ERROR`` line with the cycle, and the test fails at the end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - check
     - rule
   * - answer
     - The scoreboard accepts the answer: the model's translation or fault, on
       an allowed lane. Between a page-table change and the acknowledge of a
       fence that orders it, the old and the new translation are both
       accepted. RETRY is accepted only where the interface specification
       allows it for the fence form, or where the slot table may have
       retired the context's slot or had no slot to give (see the model
       README for the rule).
   * - RETRY after ``fence_ack``
     - The scoreboard takes a walk-lane RETRY from a fence only before that
       fence's ``fence_ack``. A RETRY in the acknowledge cycle or later to a
       request exposed to the fence is an error unless a later fence that the
       request is exposed to allows it, or the slot table may have retired
       the context's slot. Every such RETRY is printed with the acknowledge,
       the RETRY and the request's acceptance counted from the fence's
       acceptance P.
   * - IDs
     - Every answer matches an outstanding ID of its port, and no ID is
       answered on both lanes.
   * - progress
     - Every accepted request is answered within 30,000 cycles, no request
       is answered RETRY more than 500 times in a row, and a presented
       request is accepted within 2,000 cycles, init pass included.
   * - hit-lane timing
     - A hit-lane answer comes exactly 3 cycles after acceptance and at most 5
       cycles after presentation. A request presented while the other port
       is idle and nothing else runs (no fence in the last 8,000 cycles, no R
       beat or walk-lane answer in the last 16, no test with evictions)
       answers in exactly 3 cycles.
   * - acceptance
     - After the init pass, a presented request is accepted within 2 cycles.
       This follows from the 5-cycle figure, because acceptance is decided
       before hit or miss is known.
   * - walk lane
     - A walk-lane answer comes later than 3 cycles after acceptance.
   * - fences
     - Every fence is acknowledged at most 16 cycles after presentation, with
       one ``fence_ack`` pulse, and ``fence_ready`` stays low from acceptance
       to acknowledge.
   * - reset
     - While ``rst_n`` is low, no ready, response valid, ARVALID or
       ``fence_ack`` is high. No ready is high in the first ``SETS`` cycles
       after ``rst_n`` rises.
   * - AXI
     - The memory model checks ARLEN, ARSIZE, ARBURST, ARLOCK, ARCACHE, ARPROT,
       alignment, one read per ID and at most six reads. RREADY stays high.
   * - assertions
     - The bound checkers in ``rtl/sva`` are compiled in with ``--assert``.
   * - walks that read nothing
     - The walker checker (``vt_ptw_chk``) takes a start without a
       descriptor whose VS root lies beyond the guest-physical range of its G
       stage as a walk that reads nothing. ``ptw_self_vld`` is high exactly
       one cycle after every such start, with the start's entry on
       ``ptw_self_walk``, and in no other cycle (``p_self_finish``). The
       entry's result then holds an implicit guest-page fault at the root's
       guest-physical address, with the retry bit set exactly when the slot
       was killed in the start cycle (``p_self_result``). No read is
       requested for the walk in its start cycle (``p_self_no_read``). In
       the finish cycle its context is busy, with no read in flight, queued
       or requested (``p_self_context``), and one cycle later the context is
       free and ``ptw_filled`` pulses for the entry (``p_self_free``).
       ``ptw_fin_vld`` never names such an entry (``p_fin_not_self``), and
       the context bookkeeping of the other walker assertions counts the
       walk from its start to its finish. The cover point
       ``c_self_beside_fin`` is a finish on ``ptw_self_*`` in the cycle of a
       finish on ``ptw_fin_*``.
   * - dropped walks
     - ``ptw_drop`` names exactly the entries of the contexts that the
       walker checker expects to drop in the cycle (``p_drop_walks``), each a
       busy entry whose walk is running (``p_drop_running``), and never the
       entry of a finish on ``ptw_fin_*`` or ``ptw_self_*`` in the same cycle
       (``p_drop_not_fin``). In the next cycle ``ptw_filled`` pulses for the
       entry (``p_drop_filled``) and the context is free, with no queued read
       (``p_drop_free``). From then until the entry starts again, its result
       in ``ptw_res_all`` has the retry bit and no other bit set
       (``p_drop_result``). ``ptw_fin_vld`` is high exactly in a check cycle
       that finishes a walk (``p_fin_check``). The cover points are two
       entries dropped in one cycle (``c_drop_pair``) and a drop in a cycle
       with a finish on ``ptw_fin_*`` (``c_drop_beside_fin``).
   * - reads after the first
     - ``ptw_next_vld`` is high exactly in the cycle after a check cycle that
       does not finish its walk, with that walk's entry on ``ptw_next_walk``
       (``p_next_ask``), and only for a running walk that reads
       (``p_next_running``). For every running walk that reads, its pulses so
       far, with that of the present cycle, plus one equal the reads it has
       taken plus one held in its context register (``p_next_count``).
   * - walk-lane order
     - The front-end checker (``vt_fe_chk``) keeps its own walk ages and
       spares, counts and debts of waiters, queued requests and stale
       entries, and spent flags, from the starts, merges, ``ptw_next_*``
       pulses, finishes on ``ptw_fin_*``, ``ptw_self_*`` and ``ptw_drop``,
       stale entries and answers. The design's ages, spares, counts and
       debts must equal them (``a_walk_age``, ``a_pend_count``,
       ``a_stale_count``). Every walk-lane answer must be the one that the
       order of the microarchitecture specification (walk answers) gives:
       of the port's ready waiters and stale entries the one with the
       smallest count, the oldest first among equal counts, where the first
       waiter of the walk that finishes now takes part with its count for
       the finish (``a_lane_fin``, ``a_lane_pick``, ``a_lane_idle``). After
       a fence's marking window, while the port has a mark, only waiters
       with a clear spent flag are taken, and with none of them the port
       answers its lowest mark (``a_lane_stale``). A walk's waiters on a
       port are answered oldest first in every cycle in which the port has
       no mark (``a_walk_oldest``), and no entry is marked from P+14
       (``a_mark_drained``). A walk is dropped only while it runs and is
       killed or cancelled, never in its finish cycle (``p_drop_running``,
       ``p_drop_alone``), and ``ptw_next_*`` names only a running walk
       (``p_next_running``).
   * - hang
     - A test that runs past its cycle limit fails with the number of
       requests still outstanding.
   * - PTE-read event
     - At the end of the test the count of event 3 pulses equals the number
       of AR handshakes that the memory model counted.

Tests
-----

Each test is named, runs on fixed seeds and builds its own page tables. The
test list (``dv/tests/top.list``) gives the seeds, the build variants and the
cycle limit of each. Directed tests also compare key answers with values
worked out by hand from the specification, so a fault shared by the model and
the block still shows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - stimulus and expected result
   * - ``smoke``
     - One Sv39 page: a walk, then a hit.
   * - ``walk_v0``
     - V=0 Sv39 and Sv48, 4 KiB, 2 MiB, 1 GiB and 512 GiB leaves, low and
       sign-extended high addresses. Each page walks once and then hits, with
       the hand-computed PPN and size (512 GiB reported as 1 GiB).
   * - ``walk_nested``
     - V=1, every pair of Sv39/Sv48 over Sv39x4/Sv48x4, with VS and G leaf
       sizes from 4 KiB to 512 GiB. The size is the smaller of the two.
   * - ``walk_single``
     - G-only contexts (vsatp Bare) up to the highest guest-physical page of
       the mode, and VS-only contexts (hgatp Bare).
   * - ``identity``
     - V=0 Bare and V=1 Bare/Bare: OK on the hit lane with PPN = VPN[43:0],
       an access fault above 56 bits, and no memory read.
   * - ``walk_overhead``
     - One walk at a time with ARREADY high, for walks of 3, 4, 15 and 24
       reads and their neighbour pages. The walk-lane answer, counted from 3
       cycles after acceptance and less the AXI round trips in the memory
       model's log, must be within 3 cycles per read.
   * - ``walk_overhead_six``
     - Six walks at once, in 6 waves with ARREADY high and 6 waves with 25%
       ARREADY stalls and 25% R gaps, all with 40 to 120 cycles of latency.
       A new wave is sent once every walk of the last one has answered.
       A wave mixes Sv48 over Sv48x4, Sv39 over Sv39x4, Sv48 and Sv39 (four
       V=0 contexts in the ``HYP=0`` build), and its last two pages neighbour
       pages of the wave before, so walks of 1 to 24 reads occur. Each walk's
       AXI ID is the one whose last read before the answer is the model's
       last PTE address. A read's round trip runs from the start of the AR
       channel's busy run before its handshake to its R beat, where a busy
       cycle has another ID's handshake or ARVALID high with ARREADY low, and
       the run starts no earlier than the walk's previous R beat (or 3 cycles
       after acceptance). The walk-lane answer, counted from 3 cycles after
       acceptance and less these round trips, must be within 3 cycles per
       read. The ports do not show when a read became ready, so this credits
       the longest wait that the ports allow. The two forced waits before a
       walk's first read are counted as in ``walk_wait_cancel``, where the
       fences are those of the stream and a context takes its slot with its
       first request after the reset. The log also gives each figure with
       the plain AR-to-R round trips.
   * - ``walk_overhead_stream``
     - As ``walk_overhead_six`` with ARREADY high, but 36 pages go out as a
       stream. A new request is sent as soon as fewer than six are
       unanswered, so each walk starts while the other five are between
       reads and just after another walk's answer. The same 3-cycle check
       applies. A walk over the bound is also printed with the cycles
       before its first read, and the test fails on any walk that stays over
       the bound once that wait is left out.
   * - ``walk_overhead_stream_fence``
     - As ``walk_overhead_stream``, with fences beside the stream. When the
       last R beat of a walk arrives and no fence is in progress, a fence is
       presented 2 to 4 cycles later, which is 1 to 3 cycles after the walk's
       finish and before it can be freed. Every second fence, where the
       bystander holds a slot, is an sfence.vma of a bystander V=0 context,
       which kills its slot, and the others are address fences of the walk's
       own context (with and without the ASID) in a 512 GiB region where no
       walk runs. The bystander then sends a request
       again, which counts as one of the six walks. At least 10 address
       fences and 3 kills must land, every measured walk must end OK, and
       the 3-cycle check applies to the measured walks.
   * - ``walk_overhead_stream_stall``
     - As ``walk_overhead_stream_fence`` with 25% ARREADY stalls and 25% R
       gaps, where the round trips are counted as in ``walk_overhead_six``.
   * - ``walk_wait_cancel``
     - Six V=0 Sv39 contexts miss on pages of one 1 GiB region with the
       memory latency fixed at 100 cycles, and 0 or 50 cycles after the
       sixth root read a fence cancels the six walks. After an address fence
       in that region the L1 models present the six again at once. After a
       fence without an address, which retires their slots, the reissues are
       held back and a new context presents one miss once the six RETRY
       answers are in. Every walk-lane answer after the fence to a request
       accepted while at most five others were outstanding must be within 3
       cycles per read beyond its round trips, counted as in
       ``walk_overhead_six`` with the two forced waits before the first read
       (interface specification, timing). The first is every cycle in which
       all six IDs are busy, from a read's first ARVALID to 2 cycles after
       its R beat, and one of them holds a read that was outstanding at the
       fence acknowledge or at a walk-lane RETRY. The second applies to a
       context that has not taken a slot since the reset or lost it to the
       fence, and counts every cycle up to the second sweep-pass end after
       acceptance. At least one walk must be cancelled. The log gives each
       figure also with AR waits alone and over plain AR-to-R trips. In all
       four builds (``make test-top``, ``make test-top-variants``, seeds 1
       to 3) the worst figure was 6 cycles for 3 reads
       in every case. With AR waits alone the reissues took up to 95 cycles
       when the fence met the root reads at once and 45 when it came 50
       cycles later, and the new context's miss took 92 and 42.
   * - ``walk_wait_cancel_stall``
     - Six V=0 Sv39 contexts (ASIDs 90 to 95) miss on cold pages of one
       1 GiB region while ARREADY is held low for 150 to 300 cycles, so
       the first root read waits on AR and the other five walks have
       presented nothing. 5 to 20 cycles after that read first shows, a
       fence cancels the six walks, and their reissues are held back. The
       fence is an sfence.vma with an address in the region, one without an
       address or ASID, or six without an address that each name one of the
       ASIDs, three rounds of each with a fresh reset, a memory latency
       fixed at 40 to 120 cycles and random stall lengths. Once the six RETRY
       answers are in, and 0 to 20 cycles later, a seventh context (ASID
       200) presents one miss of 3 reads in another region while ARREADY is
       still low. It took its slot on another page before the stall, and
       only the fence without an ASID takes it away again. Its figure must
       be within 3 cycles per read, counted as in ``walk_wait_cancel``.
       Up to its answer, every read on AR other than its own must have been
       first presented before the RETRY of the walk it belongs to, which
       leaves only the read that was stalled at the fence.
   * - ``walk_wait_sweep_end``
     - Thirteen filler contexts with a 1 GiB leaf and a probe context take 14
       slots, two more fillers make the slot table retire the two oldest
       ahead of time, and a late context then waits for a reserved slot
       until a sweep pass ends. The probe's next miss has its level-0 table
       in the non-leaf cache and is presented so that it reaches L3 from
       about 8 cycles before to 6 after the late walk's start, from a fresh
       reset each time, with the memory latency fixed at 40 cycles. The late
       walk reads its 1 GiB leaf, or in the ``HYP`` builds has a VS root
       beyond the guest-physical range and faults without a read, so that
       the AR channel is free beside the probe's first read. The late
       context must wait for at most two sweep passes, the probe must read
       only its leaf PTE and be within 3 cycles per read, and the probe must
       reach L3 in the late walk's start cycle at least once. The walk start
       is taken as one cycle before the late walk's first read, as measured
       without the probe. The probe reached L3 in that cycle in 2 of the 15
       runs of each late walk, and offsets -5, -1, 1 and 6 did not occur.
       Since a queued leader keeps its walk start descriptor, the probe
       reads its leaf alone at every offset. In the late walk's start cycle
       it starts one cycle late, which shows as 4 cycles of overhead for its
       one read beside the late walk with no read, so the test is a known
       failure in the base and ``DEDUP=0`` builds (design review row 40) and
       passes in the two ``HYP=0`` builds. Before that change the probe
       walked from the root there, in 3 reads. The late context
       waited for one pass, which ended 421 cycles after its acceptance, and
       its one-read walk answered 422 cycles beyond its round trip. Because
       the ordering rules let such a request wait for its slot, that figure
       is printed and not held to the walker bound.
   * - ``walk_again_early_free``
     - One V=0 Sv39 context walks 160 pages in four 2 MiB blocks, six at a
       time with 8 to 16 cycles of memory latency, and asks for each page
       again as soon as its walk answers. A second request can hit, be
       answered from the finished walk, or walk again when the finished walk
       gave up its entry early and dropped its fill. The test counts each
       outcome, the pages whose leaf PTE was read more than once, the walks
       started (event 2) and the fills written (events 4 and 5), once with
       no fence and once with address fences of a bystander context
       presented back to back beside the whole stream. The interface
       specification sets no bound on the pages walked again, so the counts
       are printed and only the answers are checked, and at least 20 fences
       must land. With seeds 1, 2 and 3, 8, 10 and 7 of the 160 second
       requests walked again with no fence, and 27, 32 and 30 behind 100, 113
       and 103 fences, the same in all four builds. The pages whose leaf PTE
       was read twice were exactly those whose second request walked.
   * - ``global_pointer``
     - Two V=0 ASIDs share an Sv39 table whose level-1 pointer has G set.
       Each loads the 4 KiB leaf under it twice, and every answer must carry
       G in ``s1_perm``, because G on a table makes the mapping global.
   * - ``walk_finish_race``
     - A second request for a page is presented on each cycle from 8 before to
       12 after the end of the first request's walk, from a fresh reset each
       time. Both must end OK.
   * - ``super_fill_pair``
     - Two ASIDs walk different 4 KiB pages of one 2 MiB page, 0 to 3 cycles
       apart, so their superpage fills meet. Both then hit every page.
   * - ``fault_struct``
     - Every structural check at every level, in the satp, vsatp and hgatp
       tables: V clear, W without R, bits 63:54, non-leaf A, D or U, A clear,
       a misaligned superpage, a pointer at level 0, a G leaf without U, and
       a guest-physical address beyond Sv39x4 for the final address and for a
       VS table. Expected PF, or GPF with the hand-computed ``gpa`` and
       ``implicit``, on the walk lane, twice (faults are not cached).
   * - ``fault_perm``
     - Nine first-stage flag sets against every access type, privilege, SUM,
       MXR, VS-level MXR and HLVX, in V=0 and V=1 contexts, all presented at
       once so they merge and hit. Expected results from an independent rule
       written in the test.
   * - ``fault_gperm``
     - G-stage flag sets against the same attributes in nested and G-only
       contexts. A failure is a GPF with the final guest-physical page.
   * - ``fault_implicit``
     - The G leaf of a VS table page made execute-only (also with MXR set),
       without U, without A, invalid, or W without R. Expected GPF with
       ``implicit`` and the exact PTE address.
   * - ``fault_axi``
     - SLVERR and DECERR on each level of an Sv48 walk, on VS and G reads of a
       nested walk and on the G read of a VS table page. Expected AF.
   * - ``fault_range``
     - Non-canonical Sv39 and Sv48 addresses, and G-only addresses at 2^41 and
       2^50, after the low page is cached. Expected PF or GPF on the hit lane.
   * - ``merge_access``
     - Fetch, load, store and S-mode loads with and without SUM on one
       read-only page, presented together. Each gets its own answer. The
       nested variant checks a store and a fetch against a G read-only page.
   * - ``ctx_alias``
     - One address mapped to different frames by two ASIDs, two VMs and two
       ASIDs of one VM, interleaved on both ports.
   * - ``super_mix``
     - A 2 MiB mapping of one context and a 4 KiB mapping of the same frame
       in another. Then the 2 MiB leaf is replaced by a 4 KiB table without a
       fence, and after the address fence only the new answer is accepted.
   * - ``slot_exhaust``
     - 20 V=0 contexts, then 20 V=1 contexts, in rotation over 16 slots, with
       four requests of each new context back to back. Every request ends OK.
   * - ``fence_forms``
     - Every fence type with and without address, ASID and VMID, each after a
       change it covers. After the acknowledge the new frame is expected. In
       ``HYP=0`` the hfence types are acknowledged with no effect.
   * - ``ctx_switch``
     - A new satp for the same ASID takes effect without a fence, then random
       traffic whose context set changes every 300 cycles.
   * - ``splinter_fence``
     - Two ASIDs of one VM cache pieces of a global 2 MiB VS page over 4 KiB G
       pages. The page is moved and one address fence is sent. Every piece
       must then give the new frame in both ASIDs.
   * - ``gstore_shared``
     - Two VMs map one host frame, read-only in the G stage, at different
       guest-physical addresses. Loads hit the shared entry, and each VM's
       store gets a GPF with its own ``gpa`` on the walk lane.
   * - ``ar_backpressure``
     - Random traffic with ARREADY low 70% of the time and R gaps.
   * - ``axi_errors``
     - Random traffic with 2% SLVERR or DECERR responses and page-table
       changes.
   * - ``reset_traffic``
     - Six resets in random traffic with fences running, the last two placed
       while a fence is in progress. After even resets a request is presented
       in the first cycle after ``rst_n`` rises and must be accepted between
       ``SETS`` and ``SETS`` + 16 cycles later. Through odd resets the L1
       models keep presenting, and nothing is accepted.
   * - ``hit_latency``
     - Both ports present every cycle, mostly to pages that hit, while fences,
       page-table changes, evictions and sweeps run (5-cycle check). Then,
       after a reset, six nested Sv48 walks are started and both ports
       present warm pages for a 200-cycle window. In every cycle of the
       window the six walk requests must still be unanswered, no walk-lane
       answer may come, and exactly one request must be accepted. Every
       request accepted in the window must be answered OK on the hit lane
       3 cycles later. Once the walks end, each of the six AXI IDs must have
       a read issued at or before the window's first cycle and one answered
       at or after its last, which with no walk answer in between means one
       walk per ID through the window. The reads outstanding in each cycle
       are printed but not checked, because a walk holds no read between an R
       beat and its next AR. Last, 40 isolated hits must answer in exactly
       3 cycles.
   * - ``dedup_workload``
     - 8 V=1 contexts with 400 pages each, 300 mapped to the same host frames
       with the same permissions, 16,000 touches in a seeded random order. It
       prints the walk count (walk-start events) and the leaf PTE reads seen
       on AXI.
   * - ``random``
     - Every context kind, 4 KiB, 2 MiB, global, splintered and shared pages,
       random attributes, with page-table changes and covering fences, other
       fences, context switches, AXI errors, ARREADY stalls and resets. The
       core acts every 1 to 400 cycles, so fences can follow each other one
       cycle after an acknowledge. Half the resets are asserted 0 to 4 cycles
       after a fence was accepted, and at least one must find the fence in
       progress. One frame range is mapped at two sizes in two address
       spaces: a 2 MiB leaf of the Sv39 table over frames that the Sv48
       table maps 4 KiB at a time, and a 1 GiB leaf of the Sv48 table over
       frames that the Sv39 table maps by 2 MiB leaves.
   * - ``reset_zero_traffic``
     - ``rst_n`` is low from time zero with no falling edge. One request is
       presented through that reset and one in the first cycle after it, and
       both must be accepted between ``SETS`` and ``SETS`` + 16 cycles after
       release and answered. Random traffic with fences and resets follows.
   * - ``rev_evict_walk``
     - A nested Sv48 walk is in flight when 14 new contexts make the slot
       table retire its slot with no fence. After the sweep, a context with
       other VS tables takes the slot and must get its own frames.
   * - ``rev_no_live``
     - 16 V=1 contexts, then hfence.gvma of all VMIDs, then new V=0 contexts
       at once. Each must be answered and end OK.
   * - ``rev_gvma_reserved``
     - 14 V=0 contexts, then six new VMID 7 contexts back to back, so that the
       later ones wait on reserved slots, then hfence.gvma of VMID 7. Every
       VMID 7 request must be answered RETRY first and then OK.
   * - ``rev_noncanon``
     - An Sv39 context caches VA 0x1000 and loads VA 0x0004_0000_0000_1000
       (PF). A G-only context loads a guest-physical address above 2^41 (GPF).
   * - ``rev_tag_bare``
     - In one VM, a vsatp Bare context and an Sv39 context, both ASID 0, map
       the same addresses to different frames, half of them global. Neither
       may hit the other's entries. It matters most in the ``DEDUP=0`` build.
   * - ``rev_super_replace``
     - A 1 GiB leaf replaces the 2 MiB leaf under it with no fence. Every
       answer for the old range is the old or the new frame with its size,
       also after an address fence (the replaced entry was a pointer, which
       an address fence does not order), and after a fence without an
       address only the new one.
   * - ``afence_exact``
     - A V=0 and a nested context cache eight pages each. One page is moved
       and sfence.vma or hfence.vvma with its address is sent, with and
       without the ASID. After the acknowledge the other seven pages hit with
       no walk (walk-start events unchanged), an ASID that the fence did not
       name still hits, and the fenced page walks and returns the new frame.
   * - ``afence_splinter``
     - Pieces of a 2 MiB VS page over 4 KiB G pages, cached by two ASIDs with
       identical tables and by two ASIDs that share a global page, and 1 GiB
       pieces of a 512 GiB leaf, private and global. An address fence names
       one piece. Every piece of every covered sharer then gives the new
       frame, and an ASID that was not covered keeps the old one.
   * - ``fence_global_tag``
     - Global pages of V=0 and V=1 contexts, cached by three ASIDs. After
       sfence.vma x0, x0 (or hfence.vvma with no ASID), with and without the
       address, an ASID first seen after the fence and the old ones get the
       new frame. Run in the ``DEDUP=0`` build too.
   * - ``fence_walks_random``
     - 60 fences of random type and form, each sent while six cold Sv48 (or
       Sv48 over Sv48x4) walks are in flight, half of them after a change
       they cover. Every acknowledge is timed, the histogram is printed, and
       at least half the fences must meet five or more reads outstanding.
   * - ``alias_concurrent``
     - Two ASIDs, and two VMs, map one address (4 KiB and 2 MiB) to
       different frames. Their misses are presented 0 to 3 cycles apart, and
       afterwards each hits its own frame.
   * - ``super_4k_concurrent``
     - A 2 MiB mapping, a 4 KiB mapping of a page in it, and a 4 KiB VS page
       over a 2 MiB G page of the same frame, walked together 0 to 3 cycles
       apart. Each then hits with its own size.
   * - ``retire_walk_in_flight``
     - A fence with no address (sfence.vma or hfence.vvma with and without
       the ASID, hfence.gvma) is presented from 2 cycles before to 6 cycles
       after a nested Sv48 miss, or 40 and 400 cycles into its walk. After
       the sweep a context with other VS tables takes the slot while the
       walk runs, and must get its own frames. A request that waited on the
       walk is answered RETRY.
   * - ``fence_around_miss``
     - The VS leaf of a nested walk is changed after the walk read it, and
       an address fence (or one with no address) is presented in each cycle
       from 6 before to 8 after the walk's last R beat, from a fresh reset
       each time. After the acknowledge only the new frame is accepted.
   * - ``fill_same_set``
     - Two contexts fill one set 0 to 3 cycles apart: the same page with
       identical translations, the same page with different frames, and two
       pages of the set. All of them then hit.
   * - ``global_bare_context``
     - A global VS page and a vsatp Bare context of the same VMID that maps
       the same addresses to other frames through the G stage, with the Bare
       context LIVE before, after and during the global fills. It never gets
       the paged context's frame.
   * - ``miss_around_finish``
     - A load and a store for a read-only page land on each cycle from 10
       before to 16 after the end of another request's walk, in a V=0 and a
       nested context. The load gets OK and the store a page fault.
   * - ``superpage_back_to_back``
     - Two slots fill different pages of one 2 MiB page (identical) and of
       one 1 GiB range (different frames) 0 to 4 cycles apart. Six pages of
       each then hit in both slots.
   * - ``super_array_full``
     - Eight contexts (four in the ``HYP=0`` builds) use 56 superpages, 40 of
       2 MiB and 16 of 1 GiB. Most contexts map them to the same frames, in
       Sv39, Sv48 and nested form, and one or two map them to frames of
       their own.
       In 600 random steps the test hits live pairs, adds sharers, refills
       evicted translations and fills new ones, so the 32 entries are replaced
       many times. It keeps its own picture of the array from the replacement
       rule in the microarchitecture document (section Superpage array): an
       empty entry is taken first, and a full array replaces the entry at a
       rotating pointer that moves only when it is used. Every access must
       then hit or miss as the picture says. A hit must issue no AXI read, and
       a miss must read its leaf PTE and give one merge or one allocation
       event, as predicted. Fills whose places are unknown (after reset, after
       a fence empties several entries, or ten first fills presented at once)
       form a group that is left alone once the pointer reaches it, until it
       has passed the whole group. Six fences, with and without an address
       (sfence.vma, and with ``HYP`` also hfence.vvma and hfence.gvma), must
       remove the pairs of their targets and keep the rest. Three bursts of 48 hits from both
       ports must issue no read, and a closing pass must hit in all 32
       entries.
   * - ``slot_exhaustion``
     - 14 contexts hold slots, then 1, 2 or 4 new contexts send four
       back-to-back requests each. Each new context walks each page once and
       then hits, and no more older contexts lose their slots (counted from
       repeated walks) than there are new contexts.
   * - ``hit_latency_busy``
     - Both ports present every cycle, mostly hits, while fills, address
       fences every 20 to 200 cycles and sweeps after fences with no address
       run. Every hit is within 5 cycles. Then 64 isolated hits, at least 32
       of them timed at exactly 3 cycles.
   * - ``wcache_return``
     - A nested walk, four walks of another VM, then a neighbour page of the
       first context must take fewer AXI reads than the cold walk. After 16
       other contexts have taken every slot, a third page must too.
   * - ``wcache_gvma``
     - With the G-stage TLB warm, a G leaf changes and hfence.gvma is sent in
       each form. The next walk reads the G leaf again and returns the new
       frame. Then the guest page that holds the VS leaf table is moved to a
       copy with another leaf, and hfence.gvma of that page makes the walk
       use the copy.
   * - ``wcache_nonleaf``
     - A pointer PTE above cached pages is changed to a new leaf table, and
       sfence.vma or hfence.vvma with no address is sent. An untouched page
       under the pointer and the cached pages return the new frames.
   * - ``evict_walk_in_flight``
     - 16 new contexts, back to back, take every slot while a nested Sv48
       walk of the first context runs. After the sweep, a context with other
       VS tables gets its own frames for four neighbour pages, and the first
       context is answered RETRY and then translated.
   * - ``mc_evict_reuse``
     - Protocol-model trace 1: as ``evict_walk_in_flight`` with 15 contexts
       one at a time, so that retire-ahead takes the slot.
   * - ``mc_no_slot``
     - Protocol-model trace 2: 16 contexts, then 16 new ones back to back,
       so that every slot is reserved during the sweep pass, then a 33rd.
       The 16 waiting requests hold every request ID, so a fence answers
       them RETRY (their reservations stay) and the L1 models hold their
       reissues for 150 cycles. The 33rd gets RETRY on a hit lane and is
       translated after the pass.
   * - ``mc_gvma_sweep_end``
     - Protocol-model trace 3: a V=1 context retired ahead presents while
       its reservation waits for the pass end, a G leaf changes and
       hfence.gvma is presented from 7 cycles before to 4 after the
       predicted pass end. After the acknowledge only the new frame is
       accepted.
   * - ``mc_gtlb_flush``
     - Protocol-model trace 4: with the G-stage TLB warm a G leaf changes,
       hfence.gvma is sent in six forms, and requests of the VMID follow in
       each of the next six cycles. Every answer after the acknowledge has
       the new frame.
   * - ``mc_fence_storm``
     - Protocol-model trace 5: random traffic over more contexts than slots,
       with a fence sent 0 to 3 cycles after each sweep pass ends. Every
       request is answered.
   * - ``mc_busy_fence``
     - Protocol-model trace 6: as ``hit_latency_busy`` with each fence
       following a change of a page in use, every 1 to 1,200 cycles.
   * - ``mc_fill_hold``
     - Protocol-model trace 7: the leaf of a page changes after its walk
       read it, while the other port presents hits every cycle and four
       neighbour walks finish together, and an address fence of the page
       follows. The page then returns the new frame.
   * - ``retire_ahead``
     - 15 V=0 contexts of one table walk one page one after another, then
       the block idles for 2,000 cycles with no fence. A sweep pass (event 7)
       must finish after the 15th context took its slot, because the oldest
       slot is retired ahead of time. A 16th context then walks with no
       RETRY, and the first context misses and walks again.
   * - ``hit_event_count``
     - One page is walked and filled, then 16 requests for it are sent one at
       a time on alternate ports. Each hits, event 0 rises by exactly 16 and
       event 1 does not move.
   * - ``fence_storm_sv39``, ``fence_storm_sv48``
     - One V=1 context (Sv39 over Sv39x4, or Sv48 over Sv48x4) walks in waves
       of six pages, each page in a first-stage region of its own, from cold
       walk caches (hfence.gvma between waves). Meanwhile hfence.vvma fences
       of that context, with addresses in regions 128 to 255 where no walk
       runs, are presented every 20 to 200 cycles for at least 20,000 cycles.
       Every walk must end without RETRY, and its page must then hit. It
       prints the longest walk from first AR to last R and from acceptance
       to answer.
   * - ``afence_hit_walk``
     - From cold walk caches, an address fence of the walk's own page after
       its first AR and after each R beat, of another 4 KiB page under its
       2 MiB leaf, and, with six waiters, from 1 cycle before to 6 cycles
       after the last R beat, each after the leaf changed. Waiters answered
       in P+3 or later must get RETRY, a walk must start again, and the page
       must end with the new frame, cached.
   * - ``afence_terapage``
     - A walk under an Sv48 512 GiB first-stage leaf, and an address fence
       200 GiB away in the same 512 GiB after the leaf changed. The walk
       must not fill, its waiter gets RETRY, and the page then gives the
       new frame.
   * - ``afence_gigapage``
     - A walk under an Sv39 1 GiB first-stage leaf, and an address fence in
       another 2 MiB block of the same 1 GiB after the leaf changed, while
       the walk is still at its level-2 PTE (after its first AR when single
       stage, after 0 to 5 R beats when nested). The walk must not fill,
       its waiter gets RETRY, and the page then gives the new frame.
   * - ``afence_spare_walk``
     - Address fences that must spare a walk: in another 1 GiB region at any
       point, in another 2 MiB region once the walk has read its level-2
       pointer, on another 4 KiB page once it has read its level-1 pointer,
       and in another 2 MiB region for a walk that started from the non-leaf
       cache. The waiter must be answered OK with no RETRY and the page must
       then hit.
   * - ``afence_gonly``
     - Two G-only contexts (vsatp Bare, Sv48x4 with a 512 GiB G leaf and
       Sv39x4 with a 1 GiB G leaf, and 4 KiB G pages elsewhere). In 24 rounds
       six misses are sent, and 1 to 150 cycles later hfence.vvma, with or
       without the ASID, names a page that one of them walks or that is
       already cached. No request may get RETRY, since such a context has no
       first stage.
   * - ``afence_free_race``
     - A V=1 Sv39 walk, and an address fence of its own page accepted at 20
       offsets from 2 cycles before to 17 after the walk's last R beat. A miss
       of another page is accepted in P+7, when the walk's index may already
       be free again. That miss is not exposed to the fence and must get no
       RETRY.
   * - ``afence_nlc_start``
     - A V=0 Sv39 context with its level-1 table in the non-leaf cache.
       Misses that start from the cache reach L3 in each cycle from P-2 to
       P+2 of an address fence. When the fence names a changed page of their
       own 2 MiB block, that page must then give the new frame. When it names
       another 2 MiB block of the same 1 GiB, a walk that started from the
       cache (fewer reads than a cold walk) must get no RETRY.
   * - ``afence_piece_written``
     - An Sv48 512 GiB leaf at VA 0 whose 1 GiB piece at VA 0x2000 is cached.
       A walk of another 1 GiB piece is in flight when the leaf changes and
       sfence.vma of VA 0x1000 is sent. The walk must not fill, and both
       pieces must then give the new frame. Four rounds.
   * - ``afence_global_new_slot``
     - Two V=0 ASIDs share a global leaf (512 GiB under Sv48, 2 MiB under
       Sv39). A's walk ends from 3 cycles before to 3 after the accept cycle
       P of an sfence.vma with an address and no ASID, sent after the leaf
       changed, and B's first request is presented from P-1 to P+1. After the
       acknowledge A and B must get the new frame on both ports. The test
       prints how often B was accepted in P itself but does not require it,
       and in the default build (seed 1) it never was.
   * - ``fence_global_new_slot``
     - Contexts A and B (ASIDs 1 and 2) of one V and VMID share a global
       first-stage leaf of 512 GiB (Sv48) or 1 GiB (Sv39). From a fresh
       reset and with the memory latency fixed at 40 cycles, A walks a page
       of the leaf, the leaf changes in P-1, and a fence without an address
       is accepted in P, from 2 cycles before to 6 after A's last R beat. The
       fence is sfence.vma at V=0, and at V=1 hfence.vvma of the VMID or,
       after a change of the G-stage leaf instead, hfence.gvma of the VMID.
       B's first request is presented in P-1, P or P+1 and takes a FREE
       slot. After the acknowledge B and then A must get the new frame on
       both ports. Each case prints B's accept cycle and A's first walk-lane
       answer relative to P. Each pass fails if no case had B accepted in P
       with A answered in P+1 or P+2, or none of those with A's old frame.
       The ``HYP=0`` build runs the V=0 passes only.
   * - ``afence_split_window``
     - A V=1 Sv39 context splits a page (a 1 GiB VS leaf over 2 MiB G pages,
       or a 2 MiB VS leaf over 4 KiB G pages) while a slow walk of another
       page waits. An address fence inside or outside the split leaf's region
       is accepted 0 to 3 cycles after the split walk's last R beat, and a
       second fence outside every region follows with a new miss. The
       scoreboard's split-page rule decides which RETRY answers are allowed.
       Last, a new ASID that never split must get no RETRY from address
       fences outside its region.
   * - ``afence_split_twice``
     - A V=1 Sv39 context C walks VA 0x4000_1000 under a 2 MiB VS leaf over
       4 KiB G pages, with three waiters a port, while four walks from VA
       0x1000 run. hfence.vvma of VA 0x8020_0000 is accepted in P, from 2
       cycles before to 10 after the split walk's last R beat. A sixth walk
       and a queued miss follow its acknowledge, then hfence.vvma of VA
       0xC000_0000. The RETRY answers of the second fence must be allowed,
       and the split page must walk again after it. The fill write is not
       visible at the ports, so each case prints the split answer and the
       first fill event (event 4 or 5) relative to P. The cases run once on
       an idle block, where the event comes in P+1 or earlier, or in P+5
       because the set operation holds the fill back, and once with hits of
       another context on the instruction port every cycle, which reaches
       P+2. A case whose event comes in P+2 or later must get no RETRY from
       the first fence, and the test fails if no case answered the split
       page by P+2, filled it from P+2 and got RETRY only from the second.
   * - ``afence_flag_reuse``
     - Context A splinters its slot (V=0 Sv48 512 GiB leaf, or V=1 2 MiB VS
       leaf over 4 KiB G pages) and is retired by sfence.vma, hfence.vvma or
       hfence.gvma without an address. After the sweep a new context K of
       the same VMID takes a slot, and K walks while address fences outside
       its region are presented. In a second run 14 contexts hold slots
       when A is retired and two more take the FREE ones, so K's first
       request reserves a slot, and an address fence covering K is accepted
       around the end of the pass that sweeps A's slot. K must never get
       RETRY. The slot index is not visible at the ports, so the test prints
       the pass end and K's walk start relative to P and fails if no case had
       the pass end in P+1 with K's walk starting after it.

   * - ``random_fastmem``
     - As ``random`` with 0 to 3 cycles of memory latency, R beats back to
       back and both ports presenting every cycle, so that every request ID
       is in use and both lanes of a port answer in one cycle. Every 2,000 to
       4,000 cycles the memory slows to 20 to 40 cycles for 150 cycles, so
       that the misses pile up, and six reads must have been outstanding at
       once.
   * - ``walk_drop_entry``
     - Random traffic of the common world on both ports with every request
       ID in use, and three more V=1 contexts (Sv39 over Sv39x4) whose VS
       root lies beyond the guest-physical range, so that their walks read
       nothing. Reads return 1 to 4 cycles after their AR handshake, with
       ARREADY low in 30 % of the cycles and gaps on R in 10 %. A fence
       comes every 20 to 120 cycles, after a leaf change in half the cases.
       Four fences in five name the context of a request open at that
       moment: sfence.vma or hfence.vvma of its page, with the address and
       the ASID each 7 times in 10, or for a V=1 context hfence.gvma
       without an address in one case in four. The fifth is a random fence
       of the world. ARREADY is held low from up to 5 cycles before each
       fence to 3 to 8 cycles after it, so the walks that the fence cancels
       or kills in P+2 often have their next read waiting in the block,
       while the reads already out return in back-to-back cycles and finish
       other walks. This is the state that the front-end checker's
       ``p_entry_for_context`` guards: a dropped walk beside five running
       walks and six finished walks that hold entries, with a walker
       context free (microarchitecture specification, walk entries and
       early free). The test relies on that assertion, and every answer is
       checked by the scoreboard. Six reads must have been outstanding at
       once, and there must be at least one walk-lane RETRY per fence.
       ``HYP=1`` builds, ten seeds of about 25,000 cycles.
   * - ``super_slot_mix``
     - 20 V=0 ASIDs of one Sv39 table and, with ``HYP``, 8 ASIDs of one VM
       touch a 2 MiB leaf, a 1 GiB leaf and 4 KiB pages with random
       attributes. The leaves change under address fences in and out of the
       superpages, fences without an address and hfence.gvma free slots,
       and the 28 contexts take turns in 16 slots. RETRY is checked by the
       slot-table rule of the model README.
   * - ``reset_in_fence``
     - Sixteen resets in random traffic, each asserted 1 to 4 cycles after a
       fence was accepted, after a leaf changed without a fence. The lost fence
       must never be acknowledged. A new fence and a request are queued
       while ``rst_n`` is low, so they are presented in the first cycle after
       each release. The fence must be accepted at
       most 16 cycles after the init pass and acknowledged in time, and
       every answer must come from the tables as they are after the reset.
   * - ``slot_reserve_lru``
     - Seven contexts X take slots, then seven contexts W. sfence.vma of each
       X retires its slot, and every X presents again at once, most of them
       while the pass still sweeps. After the passes a new context takes the
       15th LIVE slot, so the slot table retires one ahead of time. The least
       recently used context at the ports is W1, so every X and W2 to W7 must
       then hit and W1 must walk.
   * - ``fence_leaf_window``
     - A V=0 Sv39 context, Sv39 over Sv39x4 and Sv48 over Sv48x4 (V=0 Sv48
       in the ``HYP=0`` build) each walk one page from a fresh reset with the
       memory latency fixed at 40 cycles. A fence is presented 0 to 3 cycles
       after the walk's leaf read: an address fence with and without the
       ASID, a fence without an address and, when nested, hfence.gvma of the
       final guest page. Each is sent once with the leaf unchanged and once
       after the leaf changed, where the change can follow the read (for a
       leaf that is the walk's last read, only 2 and 3 cycles after it).
       After the acknowledge both ports must get the frame of the tables.
       A last phase switches the memory model to take each read's data at
       its AR handshake. The leaf is changed 2 cycles before an address fence
       with or without the ASID, or a fence without an address, is presented,
       and the fence is placed so that the leaf read, issued before the
       change, returns the old leaf 5 cycles before to 5 cycles after the
       acceptance. A walk answered after the acknowledge and both ports
       after it must get the new frame, and every offset from -4 to 4 must
       be reached in each space.
   * - ``same_set_burst``
     - Six contexts (V=0 Sv39, then six VMs with Sv39 over Sv39x4) miss on
       pages of set 0x35 in consecutive cycles with the memory latency fixed
       at 50 cycles, so their walks answer in adjacent cycles. Each round
       has one page with one frame in every context, one page with six
       frames, and six pages. Even rounds start from reset and every page
       must then hit. Odd rounds fill a set that is already full, and every
       page must then give its frame.
   * - ``wcache_capacity``
     - The non-leaf cache and the G-stage TLB are filled far past their 32
       and 64 entries, one walk at a time, and the AXI reads of every walk
       must be exactly those that the replacement rule of the interface
       specification (section Walk caches) predicts. Every walk is to a page
       no access has touched, so it misses both arrays. The test keeps each
       cache as the keys of its fills, oldest first, and a key whose walk's
       fills straddle the oldest entry is unknown, so a page whose walk
       depends on one is not chosen. The first phase has ten address spaces
       (V=0 Sv39 and Sv48, two of them on one table, VS-only Sv39 and Sv48,
       and two nested Sv39 over one Sv39x4 G stage), with 2 MiB blocks in
       several 1 GiB and 512 GiB regions. It walks each block's pages in
       turn twice, then backwards, then 200 at random, so walks start from
       every level. The second phase (``HYP`` builds) starts from reset with
       four VMs (Sv39x4 and Sv48x4) of two address spaces each, whose pages
       in one 2 MiB block map to 24 guest pages per VM. After the cold walks
       every walk reads its leaf PTE and, on a G-stage TLB miss, the G
       stage. The 96 guest pages go in order twice, so the second pass
       misses throughout, then backwards, where the last 64 hit, then 200 at
       random. Each phase must fill its cache at least three times over and
       reuse and walk again some translations.
   * - ``fence_ack_worst``
     - An address fence presented while two main-array operations are in
       flight, with the ports idle until the fence and presenting every
       cycle from then on, waits for both writes before its set operation
       and is acknowledged in 14 cycles, the longest case of the set
       operation (microarchitecture document, worst case of an address
       fence). A sweep pass retires one slot, a walk
       ends at each of four phases of the pass, and the fence of the walked
       page follows the walk's last R beat by -2 to 10 cycles, from a fresh
       reset each time. Every fence must be accepted when presented and
       acknowledged within 14 cycles, and at least one must take 14.
   * - ``gvma_gleaf_window``
     - Two address spaces of VMID 5 (Sv39 over one Sv39x4 G stage) map a
       page and its neighbour to guest page 0x5000. From a fresh reset, with
       the memory latency fixed at 40 cycles, the first space stores to the
       page, and hfence.gvma is placed so that the walk's G-stage leaf read
       returns 5 cycles before to 5 cycles after the fence is accepted. Two
       cycles before the fence is presented the leaf moves the guest page to
       a new frame or loses its write permission, so only reads that return
       3 or more cycles before acceptance carry the old leaf. The fence has
       an address or not and names the VMID or not. After the acknowledge
       both spaces store to both pages, and every answer must come from the
       new leaf, with RETRY judged by the scoreboard. The log prints the
       read's offset from the acceptance for every round, and the test
       fails if any offset from -4 to 4 was not reached in every fence form.
       The rounds are then repeated with the memory model taking each read's
       data at its AR handshake, so the leaf read, issued about 40 cycles
       before the change, carries the old leaf wherever it returns. The walk
       itself may answer from the old leaf before the acknowledge but not
       after it, and the same offsets must be reached.
   * - ``fence_retry_ack``
     - One context presents a load and a store of each of seven cold 4 KiB
       pages of one 1 GiB region on alternate ports, so that six walks start
       and one miss queues, with 20 to 80 cycles of memory latency. A fence
       is presented 0 to 40 cycles after the sixth root read: sfence.vma of
       one of the pages with the ASID in 40 rounds, and in 8 rounds each
       sfence.vma of the page with no ASID and without an address with and
       without the ASID. The ``HYP`` builds add a nested Sv39 context with
       the four hfence.vvma forms (8 rounds each) and hfence.gvma with and
       without an address and a VMID (6 rounds each). Every walk-lane RETRY
       that a fence gives to a request exposed to it must come before its
       ``fence_ack``, and the acknowledge must come at most 16 cycles after
       presentation (interface specification, RETRY after a fence). Only two
       contexts take slots, so the slot table retires none. Each late RETRY
       is printed with its cycle and acceptance relative to the fence's
       acceptance, and every form must give at least one RETRY.
   * - ``fence_mark_walk_answer``
     - One V=0 Sv39 context with ASID 33 loads page Y on the instruction port
       (ID 0) in cycle A, right after a walk of Y's neighbour in its 2 MiB
       block has left both of Y's tables in the non-leaf cache, so Y's walk
       reads its leaf PTE only. Seven loads of a cold page X in another
       1 GiB region follow in A+1 to A+7 (IDs 1 to 7) and share one walk,
       and a fence is accepted in P = A+11. The memory model places Y's leaf
       beat in P+3 to P+9 and X's root beat in P+2 to P+6, one round per
       pair, with a reset before each. The fences are sfence.vma of X with
       and without the ASID, hfence.vvma of X with the ASID for the same
       case in a V=1 Sv39 over Sv39x4 context (``HYP`` builds, Y's two
       guest pages under one 2 MiB G-stage leaf), and sfence.vma without an
       address that names a second V=0 context, whose seven loads of X then
       wait while its slot is retired. Rounds without a fence give the
       reference. Y's answer must be OK within 3 cycles beyond the round trip
       of its one read, counted as in ``walk_overhead_six`` (interface
       specification, timing), every RETRY of the fence must come before
       ``fence_ack``, and the acknowledge must come at most 16 cycles after
       presentation. Each round is printed with the cycles of Y's AR, beat
       and answer, the RETRY answers and the acknowledge relative to P, and
       each form with its rounds, late rounds and largest overhead.
   * - ``walk_first_request``
     - A load with ID 5 on the instruction port starts a walk that reads
       only its leaf PTE, whose beat the memory model places 16 cycles after
       the acceptance. A load of the same page with ID 2 follows 1 to 14
       cycles later, on the same port or on the data port, and three loads
       with IDs 6, 4 and 2 on one port make a third set of rounds, each round
       from a fresh reset. The walk's own request must be answered within
       3 cycles beyond its round trip, the later requests OK with the same
       translation and within the figure of a request that merges onto the
       walk, and the round must show exactly one read on AR (microarchitecture
       document, walk answers).
   * - ``fence_held_back``
     - Rounds built cycle by cycle around a fence accepted in P, each from a
       fresh reset, with the beats of one-read walks placed by the memory
       model and eight requests on the instruction port before the fence, so
       that a request after it takes the ID whose answer was just seen. A
       load r, accepted with nothing else outstanding, has its walk finish
       right after the port's last marked RETRY while a request with a spent
       ID waits behind that mark, with r's beat from P+11 to P+14. The marks come from
       a miss accepted in P+1 that meets the new epoch in L3 (sfence.vma
       without an address of a second ASID, and in the ``HYP`` builds
       hfence.vvma and hfence.gvma of a V=1 context), or from seven loads on
       a walk that an address fence cancels in P+2. In the rounds of the
       waiter with a spent ID (``held-back waiter`` in the log, a name from
       the order before slack counts) a load whose ID was answered in P+6
       merges onto a walk in its check cycle and is due while exactly one
       mark is left, with five others outstanding. The layouts with the late
       miss also run once without a fence. r, and the walks whose answers
       time the case, must be answered within 3 cycles beyond their round
       trip, that load at most 6 cycles after its acceptance
       (microarchitecture document, worst case of an address fence),
       the last marked RETRY must come where the specification's order puts
       it, every RETRY before ``fence_ack`` and the acknowledge at most 16
       cycles after presentation. Acceptances, IDs, beats, the fence and the
       RETRY answers of the marked loads are checked against the plan in
       every round, and each round prints the port's answers relative to P.
   * - ``fence_mark_stream``
     - One V=0 Sv39 context misses on the pages of sixteen neighbouring
       2 MiB blocks of one 1 GiB region in page order, on random ports, so
       its level-1 and current level-0 tables stay in the non-leaf cache
       and almost every walk reads only its leaf. Its 8192 pages are four
       times the main array, so a page is evicted before it comes round
       again. Four other contexts (two Sv39 and two Sv48) keep one to three
       requests waiting on walks, one or two of them for the same page,
       and at most six requests are open at once (seven in about a quarter
       of the time). The memory latency is 1 to 3 cycles with ARREADY low
       in a quarter of the cycles, and a fence is presented every 20 to 80
       cycles. In 60,000 misses it is an sfence.vma without an address
       naming the ASID of one of the other contexts that has a request
       open, which retires its slot and marks its waiting requests. In
       20,000 more, three fences in four are an sfence.vma of the page that
       such a context's newest open request waits for, with its ASID, and
       the fourth names a page of the main context outside its 1 GiB region,
       with or without its ASID. Every main miss accepted while at most five
       other requests were outstanding must be within 3 cycles per read,
       counted as in ``walk_overhead_six`` with the forced waits of
       ``walk_wait_cancel`` and, for a miss accepted with exactly five
       others outstanding, every cycle before its first read up to 2 cycles
       after the R beat of a read that was outstanding at a fence
       acknowledge or a walk-lane RETRY (interface specification, timing).
       A miss may come later only as the timing section allows for answers
       due together, which it checks as long as the port has had no marked
       RETRY left after its fence's window since its walk lane was last
       idle. Every walk-lane answer of the port then counts as a job with a
       cycle by which it can be answered and a cycle no later than the one
       in which its count reaches zero. An answer from a walk can be
       answered one cycle after the walk's finish F, or in the cycle after
       its L3 for a merge in or after F. Its count is at least 0, at least m
       for a merge m cycles after a start that came before the leaf read's
       AR handshake, and at least f - 1 for a merge in or after F. A RETRY
       of a fence accepted in P can be answered by P+6 and counts to zero no
       earlier than P+9, unless it was a waiter's answer turned into RETRY
       by the kill, which then gives the earlier cycles. A late miss must have cycles a to b, b between its
       finish and its figure, that must give more of these answers than
       they have cycles, since otherwise an order of one answer a cycle
       would have kept every count and the miss its figure. It must then
       come by at most n cycles after its figure for n others outstanding
       at its acceptance, with its port's walk lane answering a request
       accepted before it in every cycle from its figure to its answer.
       Misses after their figure beside a marked RETRY after its window are
       counted and held to the bound of n cycles alone. Every main miss must be
       seen at most c + 8 cycles after its finish, c + 15 while a marked
       RETRY of its port waits, with c the walk's reads after the first, at
       most 15. Every walk-lane RETRY must come between a fence's acceptance
       and its ``fence_ack``. A late miss is printed with its acceptance,
       the requests outstanding, its reads and overhead, the nearest fence
       and the answers on its port's walk lane after its last R beat, and a
       miss late while an order kept every count with the port's answers
       as jobs. Each phase prints the misses measured and under the
       condition, the late ones, how many come after their figure by how
       many cycles (behind older answers due together, beside marks, or
       while an order kept every count), the largest overhead for each read
       count, the fences and their largest acknowledge time.
   * - ``fence_ack_busy_lane``
     - Every fence form with targets meets a port whose eight IDs are all in
       use. One to four of them wait on walks of a covered context that the
       fence cancels, whose root reads return from P+1 to P+12, or, when the
       fence retires its targets, on misses queued behind a full walker. The
       others wait on at most five walks of an unaffected context (another
       ASID, another VMID, or a 1 GiB region outside the fenced one), with
       the memory model placing each leaf read so that the walks finish one
       a cycle from P+3 or from P+6, and in a sweep from every cycle of P+2
       to P+9. A walk that the other port starts in that context finishes 5
       to 7 cycles after the first of them, and requests queued on the port
       take the IDs as they free up, four of them joining that walk. Each form runs
       56 rounds on alternate ports, in which the fence must be accepted when
       presented and acknowledged within 16 cycles, every placed R beat must
       come in its cycle, and some request must get RETRY, each before
       ``fence_ack``. Every answer from an unaffected walk or the joined walk
       must be seen at most c + 8 cycles after its result, or c + 15 while
       the port's marked RETRYs last (interface specification, timing). c
       counts from the walk's start, the L3 cycle of its first request, and
       takes as the walk's spare the reads of the page's path between that
       start and the leaf beat, less one. The log gives the largest acknowledge of each form
       against the design's worst case of 15 cycles (microarchitecture
       document, worst case of an address fence), the last RETRY and the walk
       answers that waited behind it. The ``HYP=0`` builds run the sfence.vma
       forms only, and there sfence.vma without an address and ASID also
       covers the unaffected context, so every request of the round is marked.
   * - ``tag_ctx_isolation``
     - Contexts that share an ASID, or a VMID and an ASID, and differ only in
       root, first-stage mode or G stage: two Sv39 roots with ASID 7, an
       Sv48 and an Sv39 root with ASID 8, and one root read as Sv39 and as
       Sv48 with ASID 9. The ``HYP`` builds add two vsatp roots over one G
       stage of VMID 5, and one vsatp root over the G stages of VMIDs 6 and
       7. Each maps twelve addresses 1 GiB apart with 4 KiB, 2 MiB and 1 GiB
       leaves, none global, to frames of its own, and half the addresses
       have the same leaf size in every context. 400 loads of random pages
       by random contexts are sent one at a time with 2 to 20 cycles of
       memory latency. Every answer must carry the context's own frame and
       size, because a new satp takes effect with no fence and the block
       never answers one context with another's translation, in the
       ``DEDUP=0`` build as in the default one (interface specification,
       request ports, build parameters and ordering between requests). A
       wrong answer is printed with the context whose frame it carries, and
       at least 20 hit-lane answers must be for pages that another context
       had loaded before.
   * - ``walk_answer_run``
     - A V=0 Sv39 context with ASID 40 loads page Z on the instruction port
       with ID 0 in cycle A, after a walk of Z's neighbour has left both of
       Z's tables in the non-leaf cache, and loads Z again with ID 5 in A+1,
       which merges onto the walk. A V=1 context (VMID 5, ASID 7, Sv39 over
       Sv39x4) whose VS root is guest PPN 0x20000005, beyond the
       guest-physical range, then loads a new page on the same port whenever
       an ID is free, so each of its misses is a walk that reads nothing and
       ends in a guest-page fault. The first round is the example of the
       interface specification (timing): a 2-cycle round trip, Z's leaf read
       on AR in A+4 with its beat in A+6, and eight loads of the V=1 context
       accepted in A+2 to A+7, A+9 and A+10. 24 more rounds take round trips
       of 2 to 12 cycles and 8 to 80 loads, each from a fresh reset. Every
       answer of a request accepted with n others outstanding, n at most 5,
       must come within the walker figure plus n cycles, where a walk that
       reads nothing counts as one read with a round trip of zero. In the
       example both loads of Z must also keep their figure (A+8 and A+9),
       and no load of the V=1 context may be answered after one accepted
       later. Every answer must be seen at most c + 8 cycles after its
       result (interface specification, timing), with c worked out as in
       ``walk_answer_mix``, and each busy stretch of the walk lane goes
       through the order check of that test. Each round prints the answers
       and its largest lateness, and the test prints the totals.
   * - ``walk_answer_block``
     - The same V=0 context alone, in all four builds. Only the level-1
       table of Z's region is cached, so the walk of Z and the walks of five
       other pages of its 2 MiB block, loaded on the instruction port from
       A+1+g, read two PTEs each. The five walks finish in the five cycles
       right after Z's, on their own for round trips of 2 to 4 cycles with
       g = 1, and with the six leaf beats placed one a cycle by the memory
       model for round trips of 2 to 12 cycles with g = 1 and, from 3 cycles
       on, g = 2 (24 rounds in all). The second load of Z is due in the
       cycle after Z's first answer and must keep its figure. Every answer
       must keep the bounds of ``walk_answer_run``. Some order keeps every
       count in each round, so the order check applies to all seven
       answers.
   * - ``walk_answer_retry``
     - A load on the instruction port waits on a walk whose root read is
       held long, and five new contexts then make the slot table retire
       its context (two retirements ahead of time, two reservations, and an
       eviction by the fifth context accepted in cycle E), so the load is
       answered RETRY without a fence. Around the eviction the port's walk
       lane is kept busy by seven loads of a page whose walk faults at its
       root and the loads that merge onto it, and in the ``HYP=1`` builds
       also by loads of a V=1 context whose guest root is out of range. 23
       alignments of the eviction against the run. The RETRY must be seen
       from E+2 to E+17 (the kill in E+1 and a count of 7), and every
       walk-lane answer of the port must be one that the order of the
       microarchitecture specification (walk answers) can give: the ready
       waiter or stale entry with the smallest count, the oldest first among
       equal counts, with no idle lane cycle while an entry is ready. The
       walks here read one PTE or none, so their spare is 0. A load that
       starts a walk counts 0, a merge the walk's age (less one on a
       finished walk) and the RETRY 7. A count is known to within one cycle,
       so an answer is out of order only where an entry that must be ready
       must also have a smaller count, or one no larger and an older
       acceptance.
   * - ``fence_self_level``
     - Three walks of an Sv48 context end on a 512 GiB leaf in walk entries
       0 to 2, and three loads of a V=1 Sv39 context whose guest root is out
       of range then start walks in the same entries. An hfence.vvma with an
       address, with and without an ASID, is accepted in each cycle from the
       first start to the cycle after the last. An address in another 1 GiB
       block of the same 512 GiB region must give no RETRY, and one in the
       loads' own block may, by the table of RETRY after a fence. The
       scoreboard's RETRY rules stay on. ``HYP=1`` builds.
   * - ``walk_answer_mix``
     - Bursts of two to seven loads on both ports, three in four on one
       port, over 1 to 12 cycles of memory latency drawn per read. The loads
       are of a V=1 context whose VS root is beyond the guest range (its
       walks read nothing), of one-read walks in eight warm 2 MiB blocks of
       a V=0 Sv39 context, and of a few cold Sv39 and Sv48 walks of 2 to 4
       reads. Many loads have a second load of the same page on either port
       1 to 6 cycles later, which merges onto the first one's walk. In three
       bursts in ten a load of a warm page and its second load 1 to 3 cycles
       later are followed on the same port by two to six no-read loads, as
       in the example of the interface specification (answers due
       together). A burst starts once at most three loads are open, so most
       loads are accepted with at most five others outstanding. Every
       walk-lane answer of a load accepted under that condition must come by
       the walk answer figure plus n cycles, where n is the number of others
       outstanding at acceptance. The figure of a second load that merged counts the
       walk's reads whole from the first load's L3, and a walk that reads
       nothing counts as one read of round trip zero. Every walk-lane answer,
       under the condition or not, must come at most c + 8 cycles after its
       result: the cycle after the walk's last R beat, or 4 cycles after its
       acceptance if later, and two cycles after the start for a walk that
       reads nothing. c is the count of the interface specification (timing)
       with the walk's spare s, its reads after the first: s for the load
       that started the walk, the walk's age at the merge plus s for a later
       load, and one less than the age at the finish plus s for a load that
       merges on a finished walk, each at most 15. The test knows a walk's
       start when its first load was accepted with at most four others
       outstanding, so that the walk started in that load's L3, when the
       first read is on AR in the cycle after that L3, or when AR was idle
       in the cycle before the first read. Otherwise the first load's L3
       stands for the start, and c is an upper bound. A second load of a
       page whose walk reads nothing, accepted after that walk finished, is
       due 5 cycles after its acceptance both when it merges and when it
       walks again. The reads of a walk are the leaf read and the reads of
       the same AXI ID just before it on the page's path.

       The answers of each port are then split into busy stretches, runs of
       answers whose spans from the result to the later of the due cycle
       (result plus c) and the answer overlap. A stretch in which every
       answer has an exact due cycle is scheduled offline earliest due
       first, one answer a cycle, and where that order keeps every due
       cycle every actual answer must keep its own (interface
       specification, walk answers due together). Stretches with an answer
       whose c the ports do not show are skipped and counted, and at least
       one stretch of two or more answers must be checked. A late answer is
       printed with its result, count and due cycle, and the first ten with
       the whole stretch. The run prints, for each kind of load, the
       answers under the condition, those later than the figure, the
       largest lateness and those beyond the bound, the largest wait after
       the result, and the stretches checked, skipped and left open because
       no order keeps them. The ``HYP=0`` builds run the V=0 loads only.
   * - ``walk_answer_spare``
     - The loads of the microarchitecture specification's example of a
       merged request whose count holds the walk's spare (walk answers). A
       V=0 Sv39 context with ASID 44 loads page P on the instruction port
       with ID 0 in cycle A, loads P again with ID 1 in A+1 or A+2, which
       merges onto P's walk, and loads page Y with ID 5 one or two cycles
       after that. A walk of Y's neighbour leaves Y's level-0 table and the
       level-1 table of its 1 GiB region in the non-leaf cache, so Y's walk
       reads its leaf PTE alone, and P's walk reads two PTEs for a page in
       another 2 MiB block of that region and three for a page in a cold
       region. Every read takes 1 to 6 cycles from its AR handshake to its
       beat, with ARREADY high, except Y's, whose beat the memory model
       places one cycle after P's last. The 48 rounds (two walk lengths, six
       latencies, two offsets of the second load and two of Y), each from a
       fresh reset, must show the planned acceptances, IDs, reads and beats.
       In every round some order of one answer a cycle keeps all three
       walk answer figures: P in its check cycle, Y in its own and the
       second load of P after Y. Each load must therefore be seen within its
       figure, and a late answer is printed with its round, the load, its
       acceptance, its figure and the cycle in which it was seen. Without
       the spare in its count, the second load of P would be due together
       with Y in every round where it follows P by one cycle.
   * - ``walk_answer_queue_late``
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
