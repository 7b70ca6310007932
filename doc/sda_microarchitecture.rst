Shootdown agent microarchitecture
=================================

Target
------

The target (``vt_sda_tgt``) holds the requests of other agents in a queue of
``TQ_DEPTH`` entries in flops. An entry is allocated at the tail when a
request is accepted and freed at the head when its answer is accepted by the
fabric, so the queue order is the acceptance order. Three more pointers walk
the queue: the next entry to hand to the sequencer, the entry in the
sequencer, and the answer stage's entry, which is always the head. Every
entry keeps its state in flag vectors, one bit an entry, next to its fields
and its age.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - flag
     - meaning
   * - ``tgt_used_q``
     - the entry holds a request
   * - ``tgt_bad_q``
     - the request is malformed. It never goes to the sequencer and is
       answered with an error in its turn.
   * - ``tgt_queued_q``
     - well formed and not yet handed to the sequencer or passed over
   * - ``tgt_applied_q``
     - the sequencer finished the entry's job without an abort
   * - ``tgt_batch_q``
     - covered by the drain that runs
   * - ``tgt_drained_q``
     - a drain that covered the entry was acknowledged
   * - ``tgt_limit_q``
     - the entry reached its limit (sticky)
   * - ``tgt_age_q``
     - cycles since acceptance, saturating

Jobs
~~~~

The next-job pointer stops at the oldest entry that has not been handed on.
A queued entry that is not at its limit is offered to the sequencer while the
sequencer is idle, and the target keeps its own copy of the sequencer's busy
state, so ``tgt_job_valid`` is high only when ``seq_job_ready`` is. An entry
that is malformed or at its limit is passed over, one a cycle. The job fields
come from the entry through a ``TQ_DEPTH``:1 mux, and the sequencer registers
them. ``tgt_job_abort`` is the limit of the entry in the sequencer.

Limits
~~~~~~

Each entry compares its age with ``TIMEOUT`` in every cycle, so the limit
holds in the exact cycle that the specification names and takes a new
``TIMEOUT`` from its first cycle. An entry that is drained, or becomes drained
in that cycle, no longer reaches its limit. Once reached, the limit stays set,
and the entry is answered with ERR set even if a drain covers it later. The
compare feeds the abort, the next-job pointer and the answer stage in the
same cycle, because a fence of an entry must never be presented in the cycle
its limit is reached.

Drains
~~~~~~

A drain starts when no drain runs and some used entry is applied and not
drained. The sequencer ends a job in the cycle of its last L1 acknowledge,
and that cycle's entry counts as applied for the decision, so ``drain_req``
rises one cycle after that acknowledge. The batch is recorded as a bit vector
of the entries applied and not drained in the decision cycle, and on
``drain_ack`` exactly those become drained. A batch bit is cleared when its
entry is freed. An entry answered at its limit while the drain runs therefore
drops out of the batch, and a new request that reuses the entry is not
drained by the old acknowledge. A pointer into the queue could not tell the
new request from the old one once the answer pointer had passed it.

For example, entries 0 and 1 are applied and a drain starts with batch {0,
1}. The hart is slow to drain, so both entries reach their limits and are
answered with errors, which clears their batch bits. A new request is
accepted into entry 0, fenced and applied before the hart acknowledges the
drain. The acknowledge drains nothing, and the new request waits for the next
drain, whose request rises two cycles after the acknowledge.

Answers
~~~~~~~

An entry is due when it is drained, malformed, or at its limit and not in the
sequencer. The answer stage holds one answer in flops. It loads the head when
the head is due, and in the cycle the head's answer is accepted it loads the
entry behind it, so answers leave one a cycle while the fabric accepts. The
stage computes ERR when it loads, as the malformed flag or the limit. An
entry at its limit whose fence is on the TLB port stays in the sequencer
until the acknowledge, which ends the job, so it becomes due in the next
cycle. ``tgt_err_limit`` pulses in the first cycle of a limit answer.

Ready and reset
~~~~~~~~~~~~~~~

``fab_req_rx_ready`` comes from the entry count and is gated by the reset.
It is low in reset, high in the first cycle out of reset, and it does not
depend on ``fab_req_rx_valid``. Every other output comes from a flop that the
reset clears.

Timing
~~~~~~

No path searches over cycles, and the only arithmetic is one ``TIMEOUT_W``-bit
increment and compare per entry.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - path
     - logic
   * - entry ages to the limit, the due vector and the answer stage
     - ``TQ_DEPTH`` compares of ``TIMEOUT_W`` bits in parallel, an AND-OR
       per entry, a ``TQ_DEPTH``:1 mux and the stage's load enable
   * - ``fab_rsp_tx_ready`` to the stage, head pointer and flags
     - The load enable and the free vector are two gates from the input.
   * - ``fab_req_rx_valid`` to the entry fields
     - The write enable of the tail entry. Its fan-out of about 120 flops an
       entry is buffered, and the data comes straight from the port.
   * - next-job mux to the sequencer's job registers
     - A ``TQ_DEPTH``:1 mux of the job fields, three levels at the default.
   * - ``drain_ack`` and ``seq_job_done`` to the drain and batch flags
     - A few gates per entry.

The ages cost ``TQ_DEPTH`` x ``TIMEOUT_W`` flops (192 at the defaults) and
as many incrementers. A single cycle counter with acceptance stamps would
need a subtract per entry instead, which is no cheaper.

Synthesized alone at the default parameters with ``make sta-unit-vt_sda_tgt``
(6,900 cells) and timed at the slow corner against ``syn/vt_tlb.sdc``, which
gives every port a fifth of the period on each side, the unit has a worst
slack of 1,342 ps, on the path from ``reg_timeout`` through an entry's limit
compare to ``tgt_job_valid`` (483 ps of logic). The worst path between flops
is the saturating age increment, 679 ps. These figures are for the netlist
before placement, with an ideal clock and no wires.

Checks
~~~~~~

``rtl/sva/vt_sda_tgt_chk.sv`` keeps its own shadow of the queue, with its own
ages, limits, applies and drain batches, and checks the answers, their order
and status, the job order, the abort, the drain handshake and the fabric
handshakes against it. ``make test-sda-tgt`` runs the target with the
sequencer against models of the TLB, the L1 TLBs, the drain and the fabric,
at the default size and with two and sixteen entries, and ``make formal``
proves the answer order and the drain batches with two entries (run
``sdatgt``).

Fence sequencer
---------------

The fence sequencer (``vt_sda_seq``) turns one job of the target into fences
on the TLB fence port and flushes on the L1 flush port, and it owns the
arbiter that shares the TLB fence port with the hart. It holds one job at a
time. A job without an address is one fence. A job with an address is
``COUNT`` page fences from ``START``, and a count of zero applies nothing and
ends in the cycle after the job is taken.

Job and page counter
~~~~~~~~~~~~~~~~~~~~

When the sequencer is idle, ``seq_job_ready`` is high and a job is taken in
the cycle ``tgt_job_valid`` rises. The job's fields go into registers that
drive the sequencer's side of the fence mux. ``seq_page_q`` holds the page of
the fence on the port and steps by one on each acknowledge of a sequencer
fence, so the 52-bit incrementer sits between two flops and has the whole
cycle. ``seq_left_q`` counts the fences still to be presented and steps down
when the TLB takes one. A page number wraps modulo 2^52.

The next page's fence is wanted (``seq_want``) when the job has fences left,
no sequencer fence is on the port, the job is not aborted and the L1 stage has
no page waiting. All of these come from flops except the abort, which the
target computes from its entry ages in the same cycle.

Fence port arbiter
~~~~~~~~~~~~~~~~~~

The arbiter has three states: free, offered (a fence is presented and not yet
taken) and waiting (the TLB took it and its acknowledge is due). The owner of
the fence is kept with the state, so an offered fence stays on the port with
the same owner until the TLB takes it, and the acknowledge is routed to its
owner.

When the port is free and both sides want it, the hart wins unless the last
fence taken was its own (``seq_last_core_q``), which is cleared by reset. With
one side waiting, that side gets the port. The hart's fence is passed through
without a register: ``core_fence_valid`` selects the port in the same cycle,
``core_fence_ready`` is ``tlb_fence_ready`` gated by the grant, and
``core_fence_ack`` is ``tlb_fence_ack`` gated by the owner. The two outputs
that the hart can reach combinationally (``tlb_fence_valid`` and
``core_fence_ready``) are also gated by the reset, because nothing else holds
a hart fence off while the agent is in reset.

Here is the worst case for the hart. The previous fence was the hart's, and
in cycle H both the hart and the sequencer present one. The sequencer wins and
the TLB acknowledges in H+16. The port is free in H+17, where the hart's fence
is presented, and the TLB acknowledges it by H+33. The sequencer likewise
waits for at most one hart fence before each of its own.

L1 flush stage
~~~~~~~~~~~~~~

An acknowledge of a sequencer fence hands its page to the L1 stage. If no
flush is outstanding (or the outstanding one is acknowledged in the same
cycle), the page goes straight into the flush registers and is presented in
the next cycle. Otherwise it waits in ``seq_pend_q``, and the next TLB fence
is held back until it has moved on. So page k+1 is fenced in the TLB while the
flush of page k is outstanding, and at most one TLB fence and one flush of the
sequencer are outstanding at a time.

Take a three-page job with a TLB that acknowledges after 4 cycles and L1 TLBs
that acknowledge after 6. Page 0 is presented in cycle 1 and acknowledged in
5. In cycle 6 the flush of page 0 and the fence of page 1 are both presented.
Page 1 is acknowledged in 10 and waits in the stage until the flush of page 0
is acknowledged in 12. From then on the L1 side sets the pace, and the job
ends in the cycle of the third flush acknowledge.

Abort
~~~~~

While ``tgt_job_abort`` is high, no new fence of the job is presented. A
fence already offered stays on the port until it is taken, as the port rules
require, and the job ends (``seq_job_done``) in the cycle its acknowledge
arrives, or at once if none of its fences is on the port. A page waiting in
the stage is dropped, and so is a flush loaded into the flush registers in the
cycle before the abort, which is never shown on the port. A flush already
presented stays presented, and its acknowledge still gates the next flush, of
a later job. ``seq_l1_cur_q`` tells whether the flush on the L1 port belongs
to the current job, so that a job of zero pages after an abort does not wait
for the flush of the aborted one.

Timing
~~~~~~

Every register of the sequencer is loaded from a few levels of logic.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - path
     - logic
   * - ``core_fence_*`` to ``tlb_fence_*``
     - a 2:1 mux, selected by the grant, which is two gates from
       ``core_fence_valid`` and flops
   * - ``tlb_fence_ready`` to ``core_fence_ready``, ``tlb_fence_ack`` to
       ``core_fence_ack``
     - one AND gate each
   * - ``tgt_job_abort`` to ``tlb_fence_valid`` and the field mux
     - ``seq_want``, the grant and the 2:1 mux of 87 field bits
   * - ``seq_page_q`` + 1
     - a 52-bit incrementer between two flops
   * - ``l1_flush_ack`` to ``seq_job_done``
     - about six gates, then four in the target to its drain and applied
       flags

Synthesized alone at the default parameters with ``make sta-unit-vt_sda_seq``
(1,565 cells) and timed in the same way, the unit has a worst slack of
1,479 ps, on the path from ``tgt_job_abort`` through the grant to the fence
fields (346 ps of logic). The worst path between flops is the page
increment, 570 ps. The two units were not synthesized together. Inside the
agent, the abort path runs from the ``TIMEOUT`` flop of the register
interface through the target's compare (468 ps) and the sequencer's grant
(346 ps) to the TLB fence port, which leaves the port's fifth of the period
and more than a nanosecond to spare.

Checks
~~~~~~

``rtl/sva/vt_sda_seq_chk.sv`` checks the three ports and the job handshake:
one fence on the TLB port, the hart's fence passed on unchanged with its
acknowledge, the tie rule, at most one fence of the other side for each
waiting side, the 33-cycle bound once the TLB has left its init pass, the
pages of each job in order, and each flush after the TLB acknowledge of its
page. ``make formal`` proves the port sharing, the hart's bound and the
flush order with a 2-bit page count (run ``sdaseq``).
