Veldt-TLB known issues
======================

Release 1.0 of Veldt-TLB and its shootdown agent has the known issues below.
Each section opens with the issue and its reason, as the README gives them,
and then says what was run and what was not.

Veldt-TLB
---------

Layout of the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~

No layout of the whole block has been run. The full-size design is 5.1 times
the 40,000-cell layout limit, so it is laid out only unit by unit, and the
G-stage TLB and the walker only at reduced sizes (see
``doc/implementation.rst``).

Formal proofs
~~~~~~~~~~~~~

The formal proofs are bounded or at small sizes. Larger sizes and answer
bounds without a depth did not finish within their time-outs.

The front end's 17-cycle answer bound is checked to depth 24 from reset and
fails in a 40-cycle check. At cycle 26 a request queued behind two busy walks
is answered 19 cycles after acceptance, which the specification allows,
since it sets no answer bound. PDR did not decide the 17-cycle bound in seven
minutes. The bound that is proved without a depth is that every walk is freed
within 13 cycles of its start.

The main array is proved at 4 ways and the superpage array at 4 entries. The
walker's cycle bound per read holds at two walks only, with the AR queue
never full. The front-end proof takes the walker's levels as free inputs,
and no proof covers end to end that an old leaf is never filled after an
address fence. The top-level tests check that.

The agent's units are proved at small sizes as well: the sequencer with a
2-bit page count, the target with 2 entries and a 3-bit ``TIMEOUT``, and the
initiator with 4 nodes, 2 operations, a queue of 2 and a 2-bit generation.
The register interface has no proof. ``dv/formal/README.rst`` gives every
size, depth and assumption.

New context in the cycle of an address fence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A new context's first request accepted in the cycle an address fence is
accepted is not tested. The fence's set operation takes that SRAM cycle, so
the ports cannot reach the case.

``afence_global_new_slot`` covers the cycles on either side. In a run of the
default build with seed 1, the new context's first request was accepted in
P-1 or P+1 and never in P (0 of 21 cases in each mode).

RETRY from slot pressure
~~~~~~~~~~~~~~~~~~~~~~~~

With 15 or more contexts on slots, the scoreboard accepts a RETRY from slot
pressure where the slot table may have retired the context, not only where
it did. The ports do not show when a context that waits on a reserved slot
is used at the end of a sweep pass.

A context may hold a slot from its first accepted request until a fence
without an address or an hfence.gvma covers it with no request outstanding.
A hit-lane RETRY is accepted for a request accepted while 16 other contexts
may hold slots. A walk-lane RETRY to a request of context C is accepted if,
between its acceptance and its answer, a request of another context was
accepted while 16 others may hold slots, or 15 or more contexts may hold
slots and 14 of the others may have been used since C's last accepted
request. A context counts as used in every cycle in which it has a request
outstanding and at each walk-lane answer it gets.

The ports cannot tell more, because a context is also used when the slot
that it waits for becomes ready at the end of a sweep pass. Event 7 shows
that a pass ended, but not which contexts were waiting on a reserved slot
rather than holding a FREE one. The start of a pass, which decides when a
retired slot is FREE again, is not visible, and neither is the cycle in
which retire-ahead acts. With 14 or fewer contexts on slots every
slot-pressure RETRY is an error.

Seed sweeps
~~~~~~~~~~~

The seed sweeps of this release are not part of ``make test``, and none of
them ran on the released RTL. They ran before walker contexts were freed at
the finish and before the corner-case monitor was added.

A seed sweep of ``super_slot_mix`` (18 seeds on three builds) against the RTL
before the slot-recency fix (design review row 29) failed 10, 10 and 17 of
them, and it fired ``a_fill_stable`` (design review row 30) in five
``random`` and ``random_fastmem`` runs of the ``HYP=0`` builds. After both
fixes all of those runs passed (seeds 32 and 201 to 211 on three builds,
``random`` 204, ``random_fastmem`` 302, 303, 309 and 305). A further sweep
of 825 runs on the four builds (``random`` and ``random_fastmem`` seeds 400
to 411, more ``super_slot_mix``, ``random_fastmem`` and directed-test seeds)
had no scoreboard, checker or assertion error. Its only failures were 12 of
40 ``mc_fence_storm`` seeds of the ``HYP=0`` build, which ended below the
test's own count of sweep passes. The test now fences whole address spaces
in that build, and seeds 9 and 500 to 539 pass.

Equivalent mutants at reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Six mutant rows are proved equivalent instead of killed, and the proof of
m15 holds only at a reduced size: on vt_arr at 4 sets, 4 ways and 4 slots in
the tag format. The five agent rows are proved at the units' default sizes
(``dv/formal/README.rst``, equivalent mutants).

Mutant m62 and the read data of the agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

m62 drives ``apb_prdata`` with the register read data during a write. When
it was drawn the interface said nothing of ``apb_prdata`` outside a read, so
no test could fail it. The rule that ``apb_prdata`` is zero while
``apb_psel`` is low or ``apb_pwrite`` is high was written into the interface
after m62 survived, and the register testbench's check of that rule kills
it. The RTL already met the rule, so its kill measures a check added for it,
not a test of an earlier requirement. In the same way the walker was made
to give a dropped walk's finish zero result fields so that the proof of m11,
a row whose line has since gone, would hold. Both rules stay, and the
history in ``dv/mutants.tsv`` records them.

Spike cross-check
~~~~~~~~~~~~~~~~~

The Spike cross-check runs no misaligned access, and of the AMOs only
``amoswap.d``. Neither the interface specification nor the model defines a
misaligned access.

The cross-check had 272 cases in 390 runs, all agreeing with the model.
Access faults are compared only for PTE reads where Spike has no memory,
which stand in for the SLVERR and DECERR answers of the model.

Walker overhead at a sweep-pass end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss that reaches L3 in the cycle in which a queued miss, whose slot has
just gone LIVE at the end of a sweep pass, takes the walk start, starts one
cycle later. The front end has one walk start a cycle and gives it to the
older, queued miss.

``walk_wait_sweep_end`` builds the case and is a known failure in the base
and ``DEDUP=0`` builds: beside a late walk that makes no read, the probe's
one read takes 4 cycles of overhead against the figure's 3 (design review
row 40). In the two ``HYP=0`` builds the late walk makes a read and the
probe's extra cycle falls inside the AR wait, so the test passes there.
Letting the miss in L3 go first would put the L3 merge compares into the
select of the walk-start mux, on the walker's start path, and needs a
reviewed change of its own.

The overhead counts a read's waits on AR, behind reads of other walks or
with ARREADY low, as part of its round trip, and before a walk's first read
two waits that the requirements force (``doc/interface.rst``, timing). The
ports do not show when a read was ready, so the tests count the whole busy
run of the AR channel before each handshake, which can hide a few cycles,
and they give the slot-table credit to every context that has taken no slot
since reset or lost its slot to a fence, which is looser than the rule.
A hit still in the pipeline counts as an outstanding request in the
figure's condition, so the condition is looser than it must be (design
review row 39).

Answers due together
~~~~~~~~~~~~~~~~~~~~

The walk lane answers the smallest count first, and the counts hold the
walk's spare and the start cycles a queued request lost, so a port keeps
every walk answer figure whenever one answer a cycle in some order can,
outside the marked RETRYs of a fence after its window
(``doc/interface.rst``, timing). Two cases fall outside that.

A queued request can lose more start cycles than its walk has spare, as the
miss of the sweep-pass end above does. It is then late already when its
result is there, and its count of 0 makes it due but lets older due entries
go first, so it can come more than n cycles after its figure.
``walk_answer_queue_late`` builds the case on the base and ``DEDUP=0``
builds and is a known failure there: a one-read miss that lost a start to a
queued leader at a sweep-pass end is seen 2 cycles after its figure with
one other request outstanding at its acceptance, because the leader, whose
count reached 0 in the same cycle, is older. It comes one cycle after its
figure in the rounds where no walk that reads nothing is answered just
before it.

The ports do not show the start cycles that a queued request lost, so the
tests check the order by counts only over runs of answers whose counts they
can work out (``walk_answer_mix`` skips the others and counts them), and the
bound of c + 8 cycles with the lost cycles taken as 0, which is looser.
Counts are capped at 15, so a request with more slack can be answered ahead
of one that needed the cycle more. The review of the change found no case
where that costs a figure with eight IDs a port, and no test has shown one.

Queued misses and tables cached while they wait
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A queued miss starts its walk from the tables that were cached when it was
looked up, not from tables cached while it waited. It keeps the walk start
descriptor of its own lookup in its pending entry (design review rows 40
and 41).

Eight cold misses of one 2 MiB block that all queue behind six busy walks
therefore read 3 PTEs each, though the first walk has cached both tables by
the time the others start. The answers are correct, only the reads differ.

Early free of finished walks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end drops the fill of a finished walk early while six or more
finished walks hold entries, so such a page is walked again. The
specification sets no bound on how often.

The early free keeps a walk entry free for every free walker context
(``doc/microarchitecture.rst``, early free). ``walk_again_early_free``
counts it from the ports: of 160 second requests presented right after
their page's walk was answered, 27 to 32 were walked again behind 100 to
113 address fences presented back to back, and 7 to 10 with no fence
(seeds 1 to 3, every build, ``make test-top``). The ports do not tell an
early free from other reasons for a second walk.

Walk-cache replacement at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The walk caches' replacement is checked only for walks made one at a time
after a reset, with no fence, retirement or fault between them. Only that
case is specified exactly (``doc/interface.rst``, walk caches).

Where an entry emptied by a retirement or a flush goes, two fills of one key
by concurrent walks, the order of one walk's fills, fills by faulting walks
and G-only walks are left open by the specification, and
``wcache_capacity`` does not test them.

Superpage array replacement at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``super_array_full`` does not check a fill whose place the specification
leaves open until the pointer has passed it. Any place is correct for such a
fill.

The open cases are fills after reset, fills after a fence empties several
entries, and fills that finish together. Apart from those, the test checks
every hit and miss of a full array against the replacement rule (empty
entries first, then the rotating pointer). It passed with seeds 1 to 23 in
all four builds.

Cover points from measured figures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cover point taken from a measured figure counts as seen when any run has
that figure above zero, so it can be met without the extreme case in its
name. The coverage report reads only the end-of-test summary, which shows
that the event happened somewhere.

For example, ``fence acknowledge at its largest`` is seen once any fence was
acknowledged. The 14-cycle worst case is a cover point of its own
(``doc/test_plan.rst``, cover points).

Page-table changes during a walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard does not model a walk that reads some levels before a
page-table change and some after it. Such a walk can give a translation that
matches no single image, so the page-table builder avoids such walks for the
changes the tests make.

Elaboration at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make elab`` reads the three reduced builds only at 16 sets, and only the
default build at full size. This keeps the target short.

Hand-written address-fence mutants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hand-written address-fence mutants (m31 to m35, m50 and m51) are caught
first by bound checkers that restate the RTL's own rules. A mistake made in
both would go unseen.

The address-fence lines carried seven hand-written mutants (m31 to m37). All
but m36 were caught first by a bound checker (vt_fe_chk, vt_fnc_chk or
vt_ptw_chk), and m36 by the scoreboard as a RETRY that no fence allows. m36
and m37 left the table with their walker lines, and m50 and m51 plant the
same faults in the walk-entry lines. m51 is killed by ``smoke``. m50 survived
``afence_piece_written``, because the arrays drop a cancelled walk's fill at
its write as well, and is killed by ``make test-ptw``. The checkers restate
the RTL's region compare, fence timing and level rules.

m31 (a level-2 walk compared as level 1) was caught only by the compare
assertion of vt_fe_chk in ``fence_walks_random``. With that assertion
removed it passed the 13 earlier ``afence_`` tests, ``fence_walks_random``,
``fence_around_miss``, ``splinter_fence``, ``mc_fence_storm`` and both
``fence_storm_`` tests (default build), so ``afence_gigapage`` was added,
which fails on it in its own checks and in the scoreboard.

RETRY inside the fenced leaf
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard allows RETRY anywhere in the largest first-stage leaf of the
fenced address (1 GiB or 512 GiB). The level a walk has reached when the
fence arrives is not visible at the ports.

A walk cancelled needlessly inside that block is therefore caught only where
a directed test expects no RETRY (``afence_spare_walk``, ``afence_nlc_start``,
``afence_gonly``, ``fence_storm_sv39``, ``fence_storm_sv48``) or by the
compare assertion of vt_fe_chk.

Murphi run of a queued miss
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make model`` does not check a second miss of the same page and slot
meeting a queued miss. The run in which a queued miss keeps its descriptor
(``case3_queue_keeps_desc``) is cut to one request to stay well inside five
minutes on a loaded host.

With two requests the run explored 2,676,621 states in 93 seconds once, and
283 seconds in an earlier run on a busier host. A cover in the one-request
run shows that it still reaches the case (``doc/protocol_model.rst``).

Size of the top module
~~~~~~~~~~~~~~~~~~~~~~

``rtl/vt_tlb.v`` has about 840 non-comment lines and is not split. Nearly all
of them are wire declarations and instance connections, with no logic to
move into a unit of its own.

Shootdown agent
---------------

Hart fence acknowledge through the agent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hart's own fence is acknowledged within 34 cycles through the agent,
against the 16 cycles of the requirements. The agent shares the TLB's one
fence port with remote fences, so the hart's fence can wait for one
sequencer fence that takes the TLB the full 16 cycles (design review S2).

The 16-cycle figure still holds at the TLB's own port and is measured there.
The arbiter lets neither side wait for more than one fence of the other. The
sequencer proof of ``make formal`` bounds the hart's acknowledge at 33 cycles
once the TLB has left its init pass, and the measured worst case is in the
README's results.

Agent line coverage
~~~~~~~~~~~~~~~~~~~

The agent's 100% of lines and branches in ``make coverage`` says little on
its own. Verilator puts few points in the agent (93 lines, 178 branches),
because most of it is continuous assignments and ``vt_sda.v`` holds only
instances, and the list before its cover tests already reached all but one
line. The 45 cover points of ``doc/test_plan.rst`` are the stronger measure,
and the hart-fence and range points are counted by their tests after their
checks pass rather than from the port traffic.

Agent timing
~~~~~~~~~~~~

Before placement, the agent as a whole has no positive slack figure from a
make target. ``make sta-unit-vt_sda`` reported -8,777 ps, all of it on the
reset net that the synchronizer drives into 1,968 flops, on the RTL before
the synchronizer sampled ``rst_n`` on ``clk``. With that net left out by hand the worst path has +1,127 ps, and
each unit alone has over a nanosecond (``make sta-unit-<unit>``). The
layout's own figures replace these.

Hart-side inputs at a node reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hart, its TLB, its L1 TLBs and its drain logic take ``rst_n``
asynchronously, so their outputs to the agent can change between two edges
when the node's reset falls, up to two edges before the agent enters its own
reset. A flop of the agent that samples such an input at that edge, for
example the answer flop behind ``fab_rsp_tx_valid``, which takes
``drain_ack``, can go metastable and then has one clock period to settle
before the fabric samples it. Either value it settles to is an allowed
outcome (an answer for a drain that was acknowledged in that cycle, or
none), but the period is the only synchronizer on that path. Sampling
``rst_n`` on ``clk`` for the whole node, or a rule that the hart-side blocks
change their outputs only at edges, would remove it.

Commands behind a hung node
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command to healthy nodes waits behind a request to a hung node, although
it does not time out. The initiator has one request output and starts a
command only after the fan-out before it has finished.

A request to a hung node waits for room in that node's queue, and a hung
node frees an entry only when the entry reaches its limit, ``TIMEOUT``
cycles after its acceptance. While the request waits, it holds the output
and every command queued behind it. The waiting commands have no running
count, because an operation's age starts at its first request, so they are
delayed and never timed out by the hang. That is why one ``TIMEOUT`` value
can serve both the operation and the entry (``doc/interface.rst``,
time-out). An operation that has timed out holds the output in the same way,
since its presented request stays until the fabric takes it.

``s4_hung_drain`` and the four-node system tests ``hung_drain``,
``hung_flush`` and ``hung_fabric`` check that every command that does not
name the hung node completes without error. The specification gives no
figure for the delay, which was 775 cycles behind a hung drain or flush and
about 3,700 behind a held response output (``make test-sys``).

Liveness in the protocol model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The agent's protocol model shows that every operation can end, not that it
must. Rumur has no fairness, and the three-node runs leave out the hang to
stay inside five minutes.

The two-node runs carry a hart whose drain or L1 flush never ends, and their
operations and accepted requests can all end. The limits are events in the
model, so it says nothing about the values of ``TIMEOUT``
(``doc/protocol_model.rst``).

Generation rule
~~~~~~~~~~~~~~~

Late answers are kept out only while firmware follows the generation rule
and the fabric never starves requests to one target. Neither is checked in
hardware, because the agent sees neither the values firmware keeps nor the
fabric's arbitration.

The rule is in ``doc/interface.rst`` (generations and fabric contract).
Firmware keeps the last ``GEN`` value in memory that survives the node's
reset, stores each new value there before writing it, and ``GEN_W`` must be
wide enough that 2^``GEN_W`` writes cannot happen within the longest life of
a message. That life is bounded only while every node has a nonzero
``TIMEOUT``. If the rule is broken, a late answer can be counted for a new
operation on the same index, which can then complete before its target has
fenced, as in design review S1. The testbench's firmware model keeps the
rule, and no test breaks it on purpose.

System test of the agent
~~~~~~~~~~~~~~~~~~~~~~~~

The system test reaches four nodes at most, and it does not test a TLB that
never acknowledges a fence. Its tasks keep their local variables at the call
site, so each node has a call of its own, and the agent's checker flags a
late TLB acknowledge as the fault it is, with no way to switch it off for
one node. ``hung_fabric`` stops a node's answers instead.

Its TLBs are built at reduced sizes with at most five contexts each, so the
slot table never retires a slot for lack of room (``doc/test_plan.rst``,
system test).
