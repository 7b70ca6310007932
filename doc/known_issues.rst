Veldt-TLB known issues
======================

Each section gives the whole case behind one line of the README's known
issues, with what was run and what was not.

Layout of the whole block
-------------------------

The full-size design is 4.5 times the 40,000-cell layout limit, so it is laid
out only unit by unit, and the G-stage TLB and the walker only at reduced
sizes (see ``doc/implementation.rst``). No layout of the whole block has been
run.

Layout of the walker
--------------------

``make pnr`` finished for nine of the ten units (vt_axi, vt_rsp, vt_fnc,
vt_spa, vt_ctx, vt_fe, vt_arr, vt_nlc and vt_gtlb at 32 entries), with every
net routed, no DRC violation and no negative slack at either corner. The
walker (``GTLB_ENTRIES`` 16, ``NLC_ENTRIES`` 8) was stopped in the first pass
of detailed routing in both of its runs, for lack of memory and then of time.
Its best figures are those after global routing: +249.1 ps of setup and
+10.6 ps of hold slack with estimated parasitics. The layout targets are not
shown to be met for the walker. The detailed routing of the main array peaked
at 17.1 GB, and the walker's is expected to need as much, so it must run alone
on a 23 GB machine.

Formal proofs
-------------

The formal proofs are bounded or small. The front end's 17-cycle answer bound
is checked to depth 24 from reset and fails in a 40-cycle check, at cycle 26,
with a request answered 19 cycles after acceptance. No answer bound is proved
without a depth; only the bound on how long a walk stays busy in the front end
is. The main array is proved at 4 ways and the superpage array at 4 entries.
The walker's cycle bound per read holds at two walks only, with the AR queue
never full. The front-end proof takes the walker's levels as free inputs, and
no proof covers end to end that an old leaf is never filled after an address
fence. The top-level tests check that.

New context in the cycle of an address fence
--------------------------------------------

The review case in which a new context's first request is accepted in the
cycle an address fence is accepted cannot be reached at the ports, because the
fence's set operation takes that SRAM cycle. ``afence_global_new_slot`` covers
the cycles on either side.

RETRY from slot pressure
------------------------

With 15 or more contexts on slots, the scoreboard accepts a RETRY from slot
pressure where the slot table may have retired the context, not only where it
did. A context may hold a slot from its first accepted request until a fence
without an address or an hfence.gvma covers it with no request outstanding. A
hit-lane RETRY is accepted for a request accepted while 16 other contexts may
hold slots. A walk-lane RETRY to a request of context C is accepted if,
between its acceptance and its answer, a request of another context was
accepted while 16 others may hold slots, or 15 or more contexts may hold slots
and 14 of the others may have been used since C's last accepted request. A
context counts as used in every cycle in which it has a request outstanding
and at each walk-lane answer it gets. The ports cannot tell more, because a
context is also used when the slot that it waits for becomes ready at the end
of a sweep pass. Event 7 shows that a pass ended, but not which contexts were
waiting on a reserved slot rather than holding a FREE one, since the start of
a pass (which decides when a retired slot is FREE again) is not visible, and
neither is the cycle in which retire-ahead acts. With 14 or fewer contexts on
slots every slot-pressure RETRY is an error.

Seed sweeps
-----------

A seed sweep of ``super_slot_mix`` (18 seeds on three builds) against the RTL
before the slot-recency fix (design review row 29) failed 10, 10 and 17 of
them, and it fired ``a_fill_stable`` (design review row 30) in five ``random``
and ``random_fastmem`` runs of the ``HYP=0`` builds. On this release all of
those runs pass again (seeds 32 and 201 to 211 on three builds, ``random``
204, ``random_fastmem`` 302, 303, 309 and 305). A further sweep of 825 runs on
the four builds (``random`` and ``random_fastmem`` seeds 400 to 411, more
``super_slot_mix``, ``random_fastmem`` and directed-test seeds) had no
scoreboard, checker or assertion error. Its only failures were 12 of 40
``mc_fence_storm`` seeds of the ``HYP=0`` build, which ended below the test's
own count of sweep passes. The test now fences whole address spaces in that
build, and seeds 9 and 500 to 539 pass. These sweeps are not part of ``make
test``, and they ran before the corner-case monitor was added.

Waived mutants
--------------

Two mutants (m11, m15) stay waived. ``make mutants-eqy`` (outside CI, about 15
minutes) proves both equivalent with eqy at their unit's ports at reduced
sizes: m15 on vt_arr at 4 sets, 4 ways and 4 slots in the sharer format only,
and m11 on vt_ptw at 2 walks with ``ptw_rd_addr`` and ``ptw_fin_res`` compared
only under their valids. The tag format of m15 was not run. The m11 proof
sends its hardest partition to k-induction by the name eqy gives it, so a
walker change that renames it will time out.

Spike cross-check
-----------------

The Spike cross-check (272 cases, 390 runs, all agreeing with the model) runs
no misaligned access, because neither the interface specification nor the
model defines one, and of the AMOs it runs only ``amoswap.d``. Access faults
are compared only for PTE reads where Spike has no memory, which stand in for
the SLVERR and DECERR answers of the model.

Walker overhead and walker contexts
-----------------------------------

The walker overhead of 3 cycles a read is given for a request accepted while
at most five others are outstanding (``doc/interface.rst``, timing). Two
waits remain inside that condition. A walk that a fence or a slot retirement
cancels keeps its walker context and AXI ID until its read returns, so for up
to one round trip after a walk-lane RETRY a miss can find all six contexts
busy. A queued miss whose slot goes LIVE at the end of a sweep pass takes the
start of that cycle, and a miss that reaches L3 in the same cycle starts one
cycle later. No test measures either case. The overhead counts a read's wait
for the AR channel behind reads of other walks as part of its round trip. The
ports do not show when a read was ready, so the test counts the whole busy
run of the AR channel before each handshake, which can hide a few cycles.

To keep a walk entry free for every free walker context, the front end drops
the fill of a finished walk early while six or more finished walks hold
entries (``doc/microarchitecture.rst``, early free), for example behind
address fences presented back to back. Such a page misses again and is
walked again. No test counts how often this happens.

Walk-cache replacement at the top level
---------------------------------------

The walk caches' rule is checked only where it is specified exactly: walks
one at a time after a reset, with no fence, retirement or fault in between
(``doc/interface.rst``, walk caches). Where an entry emptied by a retirement
or a flush goes, two fills of one key by concurrent walks, the order of one
walk's fills, fills by faulting walks and G-only walks are not specified, and
``wcache_capacity`` does not test them.

Superpage array replacement at the top level
--------------------------------------------

``super_array_full`` fills the superpage array far past its 32 entries and
checks every hit and miss against its replacement rule (empty entries first,
then the rotating pointer). Fills whose places the specification leaves open
(after reset, after a fence empties several entries, and fills that finish
together) are not checked until the pointer has passed them. It passed with
seeds 1 to 23 in all four builds.

Cover points from measured figures
----------------------------------

The cover points taken from a measured figure count as seen when any run has
that figure above zero, so such a point can be met without the extreme case in
its name (``doc/test_plan.rst``).

Page-table changes during a walk
--------------------------------

The scoreboard does not model a walk that reads some levels before a
page-table change and some after it, which can give a translation that matches
no single image. The page-table builder avoids such walks for the changes the
tests make.

Elaboration at reduced size
---------------------------

``make elab`` reads the three reduced builds only at 16 sets; only the default
build is elaborated at full size.

Hand-written address-fence mutants
----------------------------------

The address-fence lines carried seven hand-written mutants (m31 to m37). All
but m36 were caught first by a bound checker (vt_fe_chk, vt_fnc_chk or
vt_ptw_chk), and m36 by the scoreboard as a RETRY that no fence allows. m36
and m37 left the table with their walker lines, and m50 and m51 plant the
same faults in the walk-entry lines. m51 is killed by ``smoke``. m50 survived
``afence_piece_written``, because the arrays drop a cancelled walk's fill at
its write as well, and is killed by ``make test-ptw``. The checkers
restate the RTL's region compare, fence timing and level rules, so a mistake
made in both would go unseen. m31 (a level-2 walk compared as level 1) was
caught only by the compare assertion of vt_fe_chk in ``fence_walks_random``.
With that assertion removed it passed the 13 earlier ``afence_`` tests,
``fence_walks_random``, ``fence_around_miss``, ``splinter_fence``,
``mc_fence_storm`` and both ``fence_storm_`` tests (default build), so
``afence_gigapage`` was added, which fails on it in its own checks and in the
scoreboard.

RETRY inside the fenced leaf
----------------------------

The scoreboard allows RETRY anywhere in the largest first-stage leaf of the
fenced address (1 GiB or 512 GiB), so a walk cancelled needlessly inside that
block is caught only where a directed test expects no RETRY
(``afence_spare_walk``, ``afence_nlc_start``, ``afence_gonly``,
``fence_storm_sv39``, ``fence_storm_sv48``) or by the compare assertion.

Murphi run of a queued miss
---------------------------

The Murphi run in which a queued miss keeps its descriptor
(``case3_queue_keeps_desc``) is cut to one request to stay well inside five
minutes on a loaded host. A second miss of the same page and slot meeting that
queued miss is not checked by ``make model``.

Size of the top module
----------------------

``rtl/vt_tlb.v`` has about 840 non-comment lines, nearly all wire declarations
and instance connections. It is not split.
