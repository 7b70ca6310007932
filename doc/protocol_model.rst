Protocol models
===============

The ordering rules of Veldt-TLB (slot retirement, epochs and kills, fences,
fills and sweeps) are model-checked in two small Murphi models. The message model (``dv/murphi/protocol.m``) follows requests,
walks, fills, fences and sweeps as they pass between the units, one message at
a time. The pipeline model (``dv/murphi/pipeline.m``) follows the main array
cycle by cycle, with its lookup stages, its operation engine and the SRAM rule.
Both run under Rumur with ``make model``, outside CI, and each run finishes
in under five minutes.

Each model has a few boolean constants, one per design rule that a review case
or a counterexample depends on. The checked-in values are the design.
``make model`` also runs copies with one rule cleared and requires each copy to
give the result listed below (most of them fail), so a later edit that makes a
model blind to a failure is noticed.

Message model
-------------

The model holds the slot table, the front end's pending requests and miss
queue, the walker with its two walk caches, the main array, the fence engine,
the sweeper and a core that changes page tables. One rule is one message or
one unit step:

- A request is accepted, looked up in the slot table (hit, new slot, join or
  make a reservation, eviction, or no slot) and reads the array, the non-leaf
  cache and the G-stage TLB (L0 to L2 in one step).
- L3 answers a hit, or hands the miss on: RETRY on an old epoch, merge with a
  walk or a queued miss of the same (page, slot, epoch), start a walk, or queue.
- A queued miss starts a walk once its slot is LIVE.
- A walk takes its tables from its start descriptor, the non-leaf cache or the
  root, and its G-stage result from the descriptor, the G-stage TLB or a
  G-stage walk, fills whichever cache missed and ends with the leaf.
- The fill is written with the LIVE and epoch check and the three dedup rules.
- The walk lane answers each waiter from the walk result.
- A fence retires its targets (LIVE slots, and reserved slots whose new key
  matches), flushes the G-stage TLB for hfence.gvma and is acknowledged once
  every lookup accepted up to the retirement has left L3.
- An address fence (hfence.vvma with an address and an ASID) removes its page
  from the array for its LIVE targets, cancels the walks of those targets
  whose region holds the page, answering their waiters RETRY, and retires the
  targets that hold pieces of a larger leaf. It advances no epoch and leaves
  the non-leaf cache and reserved slots alone.
- The slot table retires a LIVE slot ahead of time.
- A sweep pass starts (RETIRED slots become SWEEPING) and ends (they become
  FREE, or LIVE for their reserved key).
- The core changes a first-stage leaf of one context, or the G-stage leaf,
  and later presents a fence that covers the change.

Retirement and kill are one step, because the RTL makes the new epoch and
``ctx_kill`` visible in the same cycle. Requests that the kill makes stale are
answered RETRY in that step. Each epoch is kept as its holder's distance from
the slot's epoch modulo ``EPOCHS``, which gives the same comparisons as
absolute epochs with far fewer states. A translation is a pair of bits (first
stage, G stage). Contexts 0 and 1 start with identical page tables, so they
share entries, until the core changes one of them.

The first-stage tables have two levels. Context 0 maps every page with one
level-1 leaf, which the array keeps in 4 KiB pieces, so its fills are
splinter fills. Context 1 has a level-1 table with one leaf per page. A walk
from the root reads the level-1 entry and, for context 1, then the leaf, and
a walk from the non-leaf cache reads the leaf only. The walk's level is
therefore 1 until it has read context 1's table and stays 1 for context 0,
and the region of level 1 holds every page. A change of context 0's leaf
changes every page, and an address fence for any page covers it.

The model has 2 slots, 2 contexts of one VMID, 1 page, 2 requests, 1 walk, 2
ways and 4 epoch values, and the core makes one page-table change per run. A
second configuration has 1 slot, so that a new context can find every slot
reserved by the other one. A third has 2 pages, 1 request and no G stage, so
that a walk can be spared by a fence of the other page.

Pipeline model
--------------

One rule is one clock cycle. The rule's parameters choose what the outside
does in that cycle: a new request on each idle port (context and page), the
end of the walk in flight, and a fence after a page-table change. The model
holds:

- Two request ports that hold a request until it is accepted, with
  round-robin arbitration.
- L0 (slot lookup with allocation and reservation, epoch sample, SRAM read),
  L1, L2 and L3 (hit answer, or a walk start when the epoch is current, the
  walker context is free and a walk entry is free).
- One walker context and two walk entries. A walk frees the context when it
  finishes and keeps its entry while its fill waits, so a second walk can
  run while the first one's fill waits, and two finished walks can wait to
  fill, oldest first. A kill cancels a running walk or drops a waiting fill.
- The operation engine with fence operation before fill before sweep, each
  taking an SRAM read, a compare cycle and an SRAM write.
- The SRAM rule, under which an operation gets an SRAM cycle while a request
  is presented only if neither of the two cycles before went to one.
- The slot table with ``ctx_kill`` one cycle after a retirement, the sweeper,
  and the fence engine (accept, retire in the next cycle, acknowledge once the
  lookups accepted up to the retirement cycle have left L3).

The fence after a page-table change is either a retiring fence or an address
fence. An address fence offers its set operation at once, compares the
walks, running or finished, and the fill operation that exist in the next
cycle, and from the cycle after that a matching walk is cancelled and its
fill is dropped at its write. A fill presented in that cycle can still be
accepted and is dropped at its write.

The model has 1 set with 2 ways and tree-PLRU, 1 page, 2 contexts, 2 slots, 1
walker context, 2 walk entries and 4 epoch values, and the core makes one
page-table change per run.
With one set the set lock orders every operation, so the engine holds one
operation at a time.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 55 15 15

   * - property
     - message
     - pipeline
   * - A hit or walk answer returns the current translation, or the old one
       only until the acknowledge of the fence that covers the change. This is
       checked for the first stage and the G stage separately.
     - yes
     - hits
   * - At most one valid entry matches any (page, slot), checked after every
       write.
     - yes
     - yes
   * - A slot that goes LIVE has no sharer bit left in the array and no
       non-leaf cache entry, and no walk of its old owner can still fill it.
     - yes
     - array only
   * - A walk whose slot was retired after it started never writes the array,
       the non-leaf cache or the G-stage TLB.
     - yes
     - array only
   * - One LIVE or reserved slot per context.
     - yes
     - yes
   * - Every request is answered: from every reachable state, a state with no
       request outstanding can be reached (Rumur liveness), and no state is
       stuck (deadlock check).
     - yes
     - no
   * - A hit is answered within 5 cycles of presentation.
     - no
     - yes
   * - A fence is acknowledged within 16 cycles of presentation.
     - no
     - yes

RETRY counts as an answer. The models do not show that a reissued request
eventually gets a translation.

Results
-------

These are the figures of one ``make model`` run on an 8-core host that was
running a large layout job on six threads at the same time (a load average of
about 14), on the models as they stand. The time is the checker's own, without
the C compile, and the whole target took 11 minutes of wall time. The pipeline
model was run again by hand with two threads and ``ACK_LIMIT`` at 15 and at
14, and each run explored the same 1,736,027 states in about 100 seconds.

The pipeline model then got its second walk entry. Its six runs in the table
are from that model, each run by hand with the ``make model`` configuration
under ``nice`` on the same kind of host with a load average of about 5. The
other runs were not repeated, since the message model did not change.

.. list-table::
   :header-rows: 1
   :widths: 26 44 10 11 9

   * - run
     - configuration
     - result
     - states
     - seconds
   * - ``protocol``
     - message model as designed
     - no error
     - 2,623,526
     - 115
   * - ``protocol_one_slot``
     - message model, 1 slot
     - no error
     - 79,519
     - 2
   * - ``protocol_pages``
     - message model, 2 pages, 1 request, no G stage
     - no error
     - 2,998,572
     - 83
   * - ``pipeline``
     - pipeline model as designed
     - no error
     - 3,633,547
     - 211
   * - ``case1_plan``
     - no kill on eviction, no G stage
     - fails
     - 319
     - 0
   * - ``case1_plan_answer``
     - as ``case1_plan``, 16 epoch values, no walk-cache checks, one thread
     - fails
     - 275,578
     - 7
   * - ``case2_plan``
     - 1 slot, no RETRY without a slot
     - deadlock
     - 16,667
     - 0
   * - ``case3_plan``
     - reserved slots are not fence targets, a queued miss keeps its descriptor
     - fails
     - 145,642
     - 1
   * - ``case3_queue_drop_only``
     - reserved slots are not fence targets
     - fails
     - 155,679
     - 1
   * - ``case3_queue_keeps_desc``
     - a queued miss keeps its descriptor, 1 request, with a cover
     - no error
     - 166,125
     - 3
   * - ``gflush_after_retire``
     - G-stage TLB flushed after the retirement
     - fails
     - 2,282
     - 0
   * - ``epoch_two_values``
     - 2 epoch values
     - deadlock
     - 636,690
     - 5
   * - ``no_one_in_three``
     - pipeline model without the SRAM rule
     - fails
     - 630
     - 0
   * - ``ack_before_drain``
     - pipeline model, acknowledge before the drain
     - fails
     - 209,716
     - 6
   * - ``fill_no_epoch_check``
     - pipeline model, no epoch check at the fill write
     - no error
     - 3,633,547
     - 188
   * - ``afence_no_cancel``
     - pipeline model, address fences cancel no walk
     - fails
     - 1,909,073
     - 105
   * - ``afence_running_only``
     - pipeline model, address fences compare only running walks
     - fails
     - 1,831,595
     - 36
   * - ``afence_own_page``
     - 2 pages, a walk is compared by its own page
     - fails
     - 721
     - 0
   * - ``afence_fill_size``
     - 2 pages, a finished walk is compared at its fill size
     - fails
     - 7,238
     - 0
   * - ``afence_no_splinter_retire``
     - 2 pages, no splinter retirement
     - fails
     - 43,219
     - 0

Every property holds in the runs that find no error. In the pipeline model no
hit is answered later than 5 cycles after presentation, and no fence is
acknowledged later than 16 cycles after presentation. Each failing run stops
at the error named for it below. On several threads the checker stops at the
first error that any thread finds, so the state counts of those runs change
from run to run. The longest run is ``protocol`` at 115 seconds.

``case3_queue_keeps_desc`` runs with one request. With two requests it
explored 2,676,621 states in 93 seconds in one ``make model`` run, and it had
taken 283 seconds in an earlier run on a more heavily loaded host, close to
the five-minute limit. To show that the smaller run still reaches the case, it
carries a cover that holds when a queued miss on a reserved slot keeps a
G-stage result from before a change of the G-stage leaf and the hfence.gvma
has not yet been presented. Rumur counts a cover that is never hit as an
error, so the run fails if the state is lost. It was hit 200 times in the run
above. We also ran ``case3_plan`` and ``case3_queue_drop_only`` by hand with
one request, and both still answer with the old G-stage leaf (13,541 and
73,692 states, traces of 17 and 25 steps).

Review cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - case
     - as first planned
     - with the fix
   * - 1. A walk whose slot was evicted, with no fence, fills a walk cache
       that the next owner uses.
     - Fails (``case1_plan``). Only a fence marks walks stale, so the walk
       writes the slot's non-leaf cache entry after the retirement cleared it,
       and the next owner's walk starts from it.
     - Passes. Every retirement raises ``ctx_kill``, and a killed walk fills
       no cache.
   * - 2. No FREE and no LIVE slot, every slot RETIRED or SWEEPING and
       reserved, and a new context.
     - Fails (``case2_plan``, deadlock). The miss has no slot, so nothing ever
       starts its walk.
     - Passes. The request gets RETRY on the hit lane and the L1 reissues it.
   * - 3. hfence.gvma while a request waits on a reserved slot with a G-stage
       result taken earlier.
     - Fails (``case3_plan``). The reserved slot is not a target, so the
       request keeps its epoch and answers with the old G-stage result after
       the acknowledge.
     - Passes. Reserved slots whose new key matches are targets, and the
       request gets RETRY.

Counterexamples
---------------

Each trace below is one the checker finds. Context numbers and the order of
independent steps can change from run to run, because the checker runs on
several threads.

Case 1 (``case1_plan_answer``, with the checks on the walk caches removed so
that the wrong answer shows at the port). The walk of context A on slot s is in
flight when the slot table retires s ahead of time. The walk is not killed, so
it reads A's root, writes the non-leaf entry of s after the retirement cleared
it, and then drops its fill at the LIVE check. The sweep frees s, A's leaf
changes, and a fence retires the slot of the other context B, which then takes
s. B's walk starts from A's non-leaf entry and answers B with A's leaf. With
the walk-cache checks in place the model stops earlier, at the write into the
non-leaf cache. If the walk is not killed, its epoch alone protects the array
only until the epoch wraps (with 4 epoch values the model finds such a fill
after 4 reuses of the slot). The specification must say that every retirement
kills the slot's walks, and that a killed walk writes neither walk cache.
``case1_plan_answer`` therefore has 16 epoch values, and it runs on one thread,
so that the search is strictly breadth first and stops at the 15-step wrong
answer. With several threads, four runs on the loaded host all stopped first
at the epoch wrap, a 92-step trace that fails the check that a reused slot has
no walk of its old context.

Case 2 (``case2_plan``). With one slot, context A takes the slot and context B
evicts and reserves it. While the sweep runs, A presents again and finds no
LIVE, no FREE and no unreserved slot. As first planned, its miss waits in the
queue with no slot and is never answered. The specification must say that
such a request gets RETRY on the hit lane.

Case 3 (``case3_plan``). Slot s of context A is retired ahead of time and the
sweep starts. A presents again, reserves s, and its lookup takes the G-stage
TLB result in L2. The core changes the G-stage leaf and presents hfence.gvma,
which retires the LIVE slot of context B and flushes the G-stage TLB. The
sweep ends and s goes LIVE with its old epoch, so A's miss passes the L3
check, starts its walk from L3 with the old G-stage result, and answers with it
after the acknowledge. Dropping the descriptor of a queued miss does not help
(``case3_queue_drop_only``), because the walk starts straight from L3. Once
reserved slots are targets, a queued miss may keep its descriptor
(``case3_queue_keeps_desc`` passes with one request, as described under
Results).

G-stage TLB flush after the retirement (``gflush_after_retire``). The fence
retires the slot, a new lookup samples the new epoch and reads the G-stage TLB
before the flush, and its walk answers with the old G-stage leaf after the
acknowledge. A lookup reads the G-stage TLB in L2, two cycles after it sampled
the epoch, so the flush must take effect no later than two cycles after the
retirement cycle. We make it take effect with the retirement.

Two epoch values (``epoch_two_values``). Two misses of one context join the
reservation of a slot. Between their L0 and L3 a fence targets the reserved
slot, the sweep makes it LIVE and the slot table retires it ahead of time.
Their epoch is back to the sampled value, so they queue for a slot that is
no longer reserved for them, and they are never answered. A lookup can see
two retirements of its slot before L3, so ``EPOCH_W`` must be at least 2. It
is 4.

Without the SRAM rule (``no_one_in_three``), a fill's read and write and a
lookup of the other port delay a request to 6 cycles. With the acknowledge
sent before the lookups have drained (``ack_before_drain``), a lookup accepted
in the retirement cycle hits the old entry after the acknowledge.

An address fence that only clears its page (``afence_no_cancel``) is not
safe. A walk that read the old leaf holds its fill while the fence operation
clears the page, the fence is acknowledged, and the fill then writes the old
translation back, since the slot keeps its epoch. The address fence therefore
cancels the walks that match it, from the second cycle after its accept, and
drops their fills wherever they are. In this model the address fence offers
its set operation a cycle later than the RTL. Run by hand with ``ACK_LIMIT``
lowered from 16, the pipeline model still passes at 15 and 14 and fails at
13 (fence acknowledged too late). ``make model`` runs it at 16 only. Those
runs by hand were of the model with one walk entry.

With a walker context that is free at the finish, a finished walk can wait to
fill while the next walk runs, and the compare must cover it as well. If it
covers only the running walk (``afence_running_only``), a finished walk that
read the old leaf keeps its fill, which is written after the set operation,
and a hit after the acknowledge returns the old translation.

The three address-fence rules each have a run that fails without them. They
use the two-page configuration, and each trace is five steps long.

- ``afence_own_page`` compares a walk only by its own page. Context 0's walk
  of page 0 reads the shared leaf, the core changes the leaf, an address
  fence of page 1 spares the walk, and after the acknowledge the walk answers
  with the old leaf. A walk must compare at the block its leaf can map.
- ``afence_fill_size`` compares a finished walk at the size of its fill, a
  4 KiB piece, and fails the same way with the walk finished before the
  fence. A finished walk must compare at its first-stage leaf.
- ``afence_no_splinter_retire`` keeps a target that holds a piece. The piece
  of page 0 is written before the change, the fence of page 1 clears only
  page 1, and a lookup of page 0 after the acknowledge hits the old piece.
  A target with a splinter flag must be retired.

Without the epoch check at the fill write (``fill_no_epoch_check``) the
pipeline model still passes, because a fill that holds the set lock keeps the
sweep of that set out, so a stale fill always finds its slot not LIVE. We keep
the epoch check anyway, since it costs one compare.

Decisions
---------

- Eviction and retire-ahead pick any LIVE slot, not the least recently used
  one. This allows more than the RTL does, so safety results carry over.
- Retire-ahead runs while every slot is LIVE (a threshold of one). With two
  slots, the design's threshold of two would retire every slot as soon as it
  goes LIVE.
- A sweep pass takes hundreds of cycles, so the message model ends a pass only
  after every lookup that was in the pipeline at its start has left L3.
- The core presents a fence only after a page-table change, and each fence
  covers it. One change per run is enough for every trace above.
- The message model applies an address fence in one step: the set
  operation, the walk compare and cancel, and the splinter retirement. The
  RTL spreads them over P to P+11, and its argument that no fill slips
  between them is in the microarchitecture specification. The pipeline model
  checks that order for one set.
- The address fence of the message model names one context (an ASID), and
  the model has no global mappings, so every walk it compares is of a target.
- Each fence in the pipeline model retires the context of the change. The
  message model also has hfence.vvma for all ASIDs and hfence.gvma.
- The hit latency counts from the first cycle the request is presented, and
  the fence acknowledge from the cycle the fence is presented and accepted.

What the models leave out
-------------------------

The models leave out permissions and faults, the superpage array and its
address clear, global fills, Sv48 and the 512 GiB region (the tables have two
levels), contexts without a first stage, address fences that name no ASID,
the ``DEDUP=0`` and ``HYP=0`` builds, reset and the init
pass, AXI, the number of reads of a walk, the three-cycle delay before a walk
is freed, and the order of walk-lane answers. The pipeline model has one set,
so it does not check two operations in flight on different sets, nor a
splinter fill of another set that writes in the window of an address fence.
That case rests on the argument in the microarchitecture specification. It has no
eviction and no retire-ahead, because two contexts always find a slot among
two, and it checks hits but not walk answers.

We cut five things to keep each run inside five minutes. The message model
with two pages, the G stage and two requests passed 15 million states at four
and a half minutes without finishing, so the two-page configuration has one
request and no G stage, and merges onto a cancelled walk are checked only
with one page. Two pages in the pipeline model ran for more than ten minutes without finishing. A second
walk in the message model had reached 39 million states when it was stopped at
five minutes. Two page-table changes per run gave 15.6 million states, and the
liveness proof over them had not finished at five minutes. The run in which a
queued miss keeps its descriptor (``case3_queue_keeps_desc``) has one request.
Its queued miss therefore never meets a second miss of the same page and slot,
which would merge onto the walk started from that descriptor or join the same
reservation, and a fence never drains two lookups. The two-request version
passed with the same rules in the runs described under Results, but
``make model`` no longer runs it.
