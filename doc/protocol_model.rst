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

Shootdown agent model
---------------------

The shootdown agent's protocol between initiators and targets is checked in
its own message model, ``dv/murphi/sda.m``. Each node has the initiator
(GEN register, a command queue of one, the operation table with sent and
answered masks, and the request output register), the target (request queue
with its head pointer, fence sequencer, L1 flush stage and drain), and the
far ends of the hart's handshakes: the TLB fence port, the L1 flush port and
the drain. Requests and answers travel on two networks, each an array indexed
by a scalarset, which the checker's symmetry reduction turns into a multiset,
so that any delivery order is explored. One rule is one message or one step
of a unit:

- Firmware writes GEN, or pushes a command with one or two target nodes. A
  pushed command takes a free operation at once unless a time-out or a reset
  is still waiting for a new GEN.
- The fan-out puts one request into the output register, and the fabric
  takes it when it holds no other request for that target. The output
  register therefore blocks the fan-out behind a target whose queue is full.
- A target accepts a request into a free entry. The sequencer sends the TLB
  fence of the oldest queued entry, a page at a time. After each
  ``fence_ack`` it sends the L1 flush of that page, which overlaps the next
  TLB fence. The entry is applied at the L1 acknowledge of its last page.
- The drain starts in the cycle after an entry is applied while no drain
  runs and records its batch. At ``drain_ack`` the batch's entries become
  drained, and the head entry is answered once it is drained. The response
  network takes every answer at once, so the model frees the entry in the
  step in which it is answered.
- The initiator counts an answer whose generation, operation index and
  source node match a request of a live operation that has no answer from
  that node yet, and drops any other answer as stray. An operation
  completes when its fan-out is done and every node it sent to has answered.
- An operation can time out at any step while it is live. It then completes
  with the time-out error, and the node starts nothing until GEN is written.
- A target entry can time out while it is queued or applied, oldest first,
  because every entry has the same limit. It is answered with an error once
  it is the head and no TLB fence of it is in flight.
- The TLB acknowledges a fence at any later step, also on a hung hart. The
  L1 flush and the drain acknowledge at any later step, or never once the
  hart has hung.
- A node is reset alone: its operations, command, output register, queue,
  sequencer, L1 stage and drain are cleared, and so are the far ends of its
  handshakes. While it is in reset the fabric may drop any message
  addressed to it, and messages still in the fabric may reach it after the
  reset ends. After the reset no push is accepted until GEN is written.

Firmware writes a GEN value that no live operation, request, target entry or
answer of its node still carries. This is the rule that the model needs, and
it is what a firmware that keeps its last value across the reset and adds one
on every write gives, provided that the value cannot wrap within the life of
a message.

Configurations
~~~~~~~~~~~~~~

Every configuration has 2 operations per node, a target queue of 2, 2
generation values and at most one request per target in the fabric. The
checked-in ``sda.m`` has 3 nodes, of which one pushes commands: 3 requests in
all (one command to both other nodes and one to a single node, or three
commands to single nodes), with time-outs at any step and no reset or hang.
The other runs change these constants.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - configuration
   * - ``sda``
     - 3 nodes, one initiator, 3 requests, time-outs
   * - ``sda_reset``
     - as ``sda``, with one lone reset
   * - ``sda_two``
     - 2 nodes, both initiators naming each other, 2 commands, time-outs, one
       lone reset and one hang (drain or L1 flush)
   * - ``sda_hung_only``
     - as ``sda_two``, with an operation timing out only while it waits on a
       hung target or on a request that a reset dropped
   * - ``sda_reuse``
     - 2 nodes, one initiator, 3 commands, so that a target reuses a queue
       slot, time-outs, one lone reset and one hang
   * - ``sda_pages``
     - 2 nodes, one initiator, 2 commands of one or two pages, time-outs,
       one lone reset and one hang

Ghost state
~~~~~~~~~~~

Every message and entry carries a stale bit, set when its operation ends (by
completion, time-out or reset). Every entry counts the pages whose TLB fence
was acknowledged for that entry and whose L1 flush was sent after that
acknowledge and acknowledged in turn, and notes whether an acknowledge that
belonged to another entry was taken for it. The entry is covered by a drain
if the hart's drain began after all its pages were done, and its answer is
good if it leaves drained after such a drain. The initiator records, for each
node it counted, whether the answer was good and not stale.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - property
     - how it is checked
   * - No operation completes without error before every target in its mask
       applied and drained its own request.
     - assertion at completion on the recorded good bits
   * - A stray answer (an answer of an operation that has ended) is never
       counted.
     - assertion when an answer is counted
   * - An answer is counted at most once, and only from a node the operation
       sent to.
     - assertion when an answer is counted
   * - Every command ends (with or without error) and every accepted request
       is answered, also when a hart hangs: from every reachable state, a
       state with no command, operation or target entry left can be
       reached.
     - Rumur liveness
   * - No state is stuck.
     - deadlock check (a state with no enabled rule)

The model ends idle once its commands are done. A rule that is enabled only
in that state and changes nothing keeps it from counting as a deadlock, and
the checker runs with ``--deadlock-detection stuck``, because the default
mode would count that rule as one.

Design rules
~~~~~~~~~~~~

Each rule below is a boolean constant of the model, and ``make model`` also
runs a copy with the rule cleared, which must give the result in the run
table. All but one of them fail.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - constant
     - rule
   * - ``GEN_MATCH``
     - An answer is counted only if its generation equals the operation's.
   * - ``GEN_AFTER_TIMEOUT``
     - After a time-out the initiator starts no operation until GEN is
       written.
   * - ``GEN_AFTER_RESET``
     - After reset no push is accepted until GEN is written.
   * - ``OP_KEEPS_GEN``
     - An operation keeps the generation it started with, for its requests
       and for matching its answers. A GEN write leaves live operations
       alone.
   * - ``MATCH_SOURCE``
     - Answers are recorded in the answered mask by source node, rather than
       counted.
   * - ``TARGET_TIMEOUT``
     - A target entry that reaches its limit is answered with an error.
   * - ``TIMEOUT_WAITS_TLB``
     - That answer waits for the ``fence_ack`` of a TLB fence of the entry
       in flight, and the sequencer then drops the entry.
   * - ``TIMEOUT_DROPS_L1``
     - That answer does not wait for an L1 flush of the entry in flight. The
       L1 stage keeps the flush outstanding, credits its acknowledge to no
       entry, and sends no other flush before it.
   * - ``APPLY_AFTER_L1``
     - An entry is applied at the L1 acknowledge of its last page, not at
       its last ``fence_ack``.
   * - ``DRAIN_RECORDS``
     - ``drain_ack`` drains only the batch recorded when ``drain_req`` rose.
   * - ``DRAIN_CLAMP``
     - An entry answered at its limit leaves the batch. Once the answer
       pointer reaches the recorded pointer, the batch is empty.

Two constants describe the surroundings rather than the design.
``ANY_TIMEOUT`` cleared lets an operation time out only while it waits on a
hung target or on a request that a reset dropped, which is how the agent
behaves with a limit long enough for healthy targets. ``AGENT_ONLY_RESET``
set resets the agent without its hart, so the far ends of the fence, flush
and drain handshakes keep running through the reset.

Results
~~~~~~~

These are the figures of one ``make model-sda`` run on the 8-core host while
other jobs kept its load average between 15 and 24. The time is the
checker's own, with the liveness proof and without the C compile. The whole
target took 19 minutes of wall time, most of it compiling the 19 generated
verifiers. The longest run is ``sda_reset`` at 54 seconds. The same
configuration had taken 61 and 168 seconds in earlier runs on the same host
under a heavier load. A failing run stops at the first error that one of
its two threads finds, so its state count changes from run to run.
"Completed early" is the assertion that an operation completed without error
before a target applied and drained its request.

.. list-table::
   :header-rows: 1
   :widths: 27 43 12 9 9

   * - run
     - configuration
     - result
     - states
     - seconds
   * - ``sda``
     - 3 nodes, one initiator, 3 requests, time-outs
     - no error
     - 88,266
     - 19
   * - ``sda_reset``
     - as ``sda``, one lone reset
     - no error
     - 256,756
     - 54
   * - ``sda_two``
     - 2 nodes, two initiators, reset and hang
     - no error
     - 98,640
     - 16
   * - ``sda_reuse``
     - 2 nodes, 3 commands, reset and hang
     - no error
     - 94,062
     - 16
   * - ``sda_pages``
     - 2 nodes, 1 or 2 pages, reset and hang
     - no error
     - 31,557
     - 5
   * - ``sda_hung_only``
     - as ``sda_two``, time-outs only on hung or reset targets
     - no error
     - 51,017
     - 6
   * - ``sda_no_gen_match``
     - as ``sda_two``, answers matched without the generation
     - stray answer counted
     - 12,946
     - 1
   * - ``sda_no_gen_match_done``
     - as ``sda_no_gen_match``, without the stray check
     - completed early
     - 21,909
     - 1
   * - ``sda_no_gen_after_timeout``
     - as ``sda_two``, no GEN write needed after a time-out
     - stray answer counted
     - 5,912
     - 0
   * - ``sda_no_gen_after_reset``
     - as ``sda_two``, no GEN write needed after reset
     - stray answer counted
     - 12,901
     - 0
   * - ``sda_gen_from_register``
     - as ``sda_hung_only``, answers matched against the GEN register
     - deadlock
     - 36,077
     - 3
   * - ``sda_counter_match``
     - as ``sda_two``, answers counted, not masked
     - no error
     - 98,640
     - 19
   * - ``sda_no_target_timeout``
     - as ``sda_two``, no target time-out
     - deadlock
     - 4,003
     - 1
   * - ``sda_timeout_no_tlb_wait``
     - as ``sda_reuse``, time-out answer without waiting for ``fence_ack``
     - completed early
     - 43,123
     - 3
   * - ``sda_timeout_keeps_l1``
     - as ``sda_reuse``, time-out leaves the L1 flush with its slot
     - completed early
     - 45,482
     - 3
   * - ``sda_apply_at_tlb_ack``
     - as ``sda_two``, applied at the last ``fence_ack``
     - completed early
     - 4,044
     - 1
   * - ``sda_drain_no_record``
     - as ``sda_two``, ``drain_ack`` drains every applied entry
     - completed early
     - 46,549
     - 4
   * - ``sda_drain_pointer_wraps``
     - as ``sda_reuse``, recorded pointer compared without the clamp
     - completed early
     - 64,519
     - 4
   * - ``sda_agent_only_reset``
     - as ``sda_two``, agent reset without its hart
     - completed early
     - 101,445
     - 6

Every property holds in the runs without error. ``sda_counter_match`` is
expected to pass, as explained below.

Counterexamples
~~~~~~~~~~~~~~~

Each trace below is one that the checker reported, with X the initiator and
Y the target. Each one is a directed test of the agent's top-level testbench.

Generation not compared (``sda_no_gen_match``). X pushes C1 to Y, and C1's
request waits in X's output register when C1 times out. Firmware writes a
new GEN, and C2 to Y takes the same operation index. C1's request now leaves,
Y answers it (here with an error at the entry's limit), and X counts that
answer for C2. The run stops at the count. With that check taken out
(``sda_no_gen_match_done``), Y applies, drains and answers C1's request done,
and X completes C2 without error while C2's own request has not yet reached
Y. This is review case S1.

No GEN write after a time-out (``sda_no_gen_after_timeout``) gives the same
trace without the write, and C2 carries C1's generation. No GEN write after a
reset (``sda_no_gen_after_reset``) gives it through a reset of X: Y holds C1's
request, X is reset alone, X pushes C2 to Y on the same index, and Y's answer
to C1 is counted for C2.

Answers compared with the GEN register (``sda_gen_from_register``). X starts
A and B to Y. Y is reset and drops A's entry, A times out and firmware writes
GEN. Y's answer to B carries the old generation and is dropped as stray, so B
never completes. With time-outs only on hung or reset targets, the model
stops with nothing left to do. Each operation must keep its own generation.

No target time-out (``sda_no_target_timeout``). Y's L1 flush hangs (its
drain in other runs) with a request of X in Y's queue, the entry is never
answered, and the run stops with nothing left to do. This is review case
S4. With the time-out, every entry leaves within its limit and the
liveness property holds with a hung drain or a hung L1 flush.

Entry answered at its limit while its TLB fence is in flight
(``sda_timeout_no_tlb_wait``). Y's entry e0 in slot 0 times out while its
fence is in the TLB and is answered at once, with the sequencer still
waiting. The ``fence_ack`` then arrives, and the sequencer sends the L1 flush
for slot 0, which is now free. e1 in slot 1 times out as well, a third
request e2 takes slot 0, and the acknowledge of that L1 flush applies e2,
which is drained and answered done although it was never fenced.

L1 acknowledge credited after a time-out (``sda_timeout_keeps_l1``). Y
accepts e0 into slot 0 and e1 into slot 1. e0's fence is acknowledged and its
L1 flush sent, and e0 then times out and is answered. e1 is fenced and times
out as well, a third request takes slot 0, and the L1 acknowledge of e0's
flush arrives. Credited to slot 0, it applies the new entry, which is drained
and answered done without its own fence.

Applied at the TLB acknowledge (``sda_apply_at_tlb_ack``). Y takes X's
request and fences the TLB. At ``fence_ack`` the entry counts as applied and
the drain starts while the L1 flush is still in flight. ``drain_ack``
arrives, Y answers done, and X completes with Y's L1 flush still
outstanding.

Drain without a recorded batch (``sda_drain_no_record``). Y applies e0 and
starts a drain for it, and e1 is applied while that drain runs.
``drain_ack`` makes both drained, and e1 is answered done although no drain
began after it was applied.

Recorded pointer without the clamp (``sda_drain_pointer_wraps``). Y applies
e0, and the drain records the pointer just past it. e0 times out and is
answered, and so does e1, which was not yet applied when the drain started.
The answer pointer is now past the recorded pointer. e2 arrives and is
applied while the old drain still runs, and when its ``drain_ack`` arrives,
the compare modulo twice the queue depth puts e2 below the recorded pointer.
e2 is answered done without a drain of its own.

Agent reset without its hart (``sda_agent_only_reset``). Y applies a request
and raises ``drain_req``, and the hart starts draining. The entry times out
and is answered, and the agent alone is reset. After the reset, a new request
is applied and ``drain_req`` rises again, and the hart's ``drain_ack`` for
the old request drains the new entry, which is answered done. The agent must
be reset together with the far ends of its handshakes.

Counting instead of the answered mask (``sda_counter_match``) passes, with
the same number of states as the design, because the fabric delivers every
message exactly once and the generation rules keep stale answers out. We
keep the masks, since the time-out error names the lowest unanswered node
and a duplicated answer is then dropped as stray.

Decisions
~~~~~~~~~

- An operation keeps the generation it started with. Its requests carry it,
  its answers are compared with it, and a GEN write does not touch it.
- Firmware writes a GEN value that no live operation, request, entry or
  answer of its node still carries. The specification states this as the
  firmware's rule, together with the width of GEN and a requirement on the
  fabric that a request for one target is never passed over forever.
  Without that requirement a request can live without bound, and no width of
  GEN is safe.
- When an operation times out during its fan-out, no further request is sent
  for it, and a request already in the output register still leaves. Its
  answer is stray.
- Target entries time out oldest first and are answered in queue order. A
  drained entry is answered done, even if its limit has passed.
- An entry answered at its limit with its L1 flush in flight does not wait
  for the L1 acknowledge, because an L1 that never acknowledges is one of the
  reasons for the limit. The flush stays outstanding but belongs to no entry.
  While it is outstanding, later entries get their TLB fences, wait for the
  L1 stage, and reach their own limits.
- The L1 flush port takes one flush at a time, with ready low from accept to
  acknowledge, like the TLB fence port.
- A running drain is never withdrawn. It holds ``drain_req`` until
  ``drain_ack`` even when every entry of its batch has been answered, and
  entries applied meanwhile wait for the next drain. An entry whose last L1
  acknowledge arrives in the cycle in which ``drain_req`` rises is not in
  that batch.
- A lone reset resets the agent together with its hart's side of the TLB
  fence port, the L1 flush port and the drain. The hart's own fences share
  the TLB port, so an agent reset alone would also lose the acknowledge of a
  hart fence in the TLB.
- One ``TIMEOUT`` value serves both the operation and the entry. A request to
  a healthy node can wait in the output register behind a request to a hung
  node, and that request waits up to one entry limit for each request ahead
  of it at the hung node. The operation limit must cover that wait, or
  commands to healthy nodes fail with time-outs while another node hangs. We
  propose separate fields for the two limits, with the operation limit a
  few times the entry limit. The model does not check this figure.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

The model has no fence types, IDs, address ranges beyond a page count of one
or two, malformed requests or empty ranges, and no APB side: the command
queue holds one command, a push to a full queue is not made, and the error
bits and ``irq`` are not kept (a stray answer is only dropped). The hart's
own fences and the fence-port arbiter are left out. They share the TLB port
but change no protocol state, since the TLB holds ``fence_ready`` low while a
fence is in progress, and the arbiter's bound is proved on the RTL. The limits
are events rather than counters, so the model says nothing about their
values, including the relation between the operation limit and the entry
limit. It has no fairness either, so its liveness property says that every
command can end, not that it must.

The sizes are 2 generation values, 2 operations per node, a command queue of
one, one request per target in the fabric, and at most 2 or 3 commands, one
lone reset and one hang per run. A run ends once its commands are done, so a
fault can meet state left by earlier commands only within one run. We cut
two things to keep each run inside five minutes on the loaded host:

- Letting the firmware push again whenever the system is idle, with two
  nodes, passed 1.6 million states at two and a half minutes without
  finishing.
- Three nodes with every fault (time-outs at any step, a reset and a hang)
  and 2 commands of up to two targets passed 1.2 million states at four and
  a half minutes, and still did with a target queue of one. The three-node
  runs therefore have 3 requests and no hang (a hang with 3 requests passed
  410,000 states in a minute and a half), and the two-node runs carry every
  fault.
