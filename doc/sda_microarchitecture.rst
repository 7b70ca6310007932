Shootdown agent microarchitecture
=================================

Register interface
------------------

The register interface (``vt_sda_reg``) is an APB4 slave without wait
states. ``apb_pready`` is the agent's synchronized reset itself, so the slave
is ready in the first cycle out of reset and in every cycle after it, and
low in reset. That reset is a flop output (see `Whole agent`_), so
``apb_pready`` changes only at rising edges of ``clk``.
A write takes effect at the end of its access cycle. A read is a
combinational mux of the register flops selected by ``apb_paddr[11:2]``, and
``apb_prdata`` is zero outside a read. Every register is a flop with the
asynchronous reset, including the staging registers.

Writes merge the strobed bytes into the current value. The target mask is
held as ``NODES`` flops and written 32 bits a word, and the bits of a word
above ``NODES`` are neither stored nor read. ``RANGE_MAX`` compares the merged
32-bit value with 2^``PAGES_W``-1 before it is stored, so the register never
holds a count that the request's COUNT field cannot carry. A write to ``GEN``
raises ``reg_gen_write`` in its access cycle whatever its strobes, and sets
the flop behind ``STATUS``.GEN_NEEDED for good until the next reset.

Push checks
~~~~~~~~~~~

The expensive checks of a push do not wait for the ``PUSH`` access. Two flops
are loaded in every cycle from the staging registers:

- ``reg_malformed_q``: TYPE 3, or hfence.vvma without VMID_VALID;
- ``reg_empty_q``: ADDR_VALID with a count of zero, or no mask bit set other
  than the node's own, which takes a 6-to-64 decode of ``node_id`` and a
  64-bit OR.

APB never has access phases in two adjacent cycles, because every transfer
starts with a setup phase. A staging write in access cycle c is therefore in
these flops by c+2, the first cycle in which the ``PUSH`` access can follow.
The ``PUSH`` access itself combines only the address decode, the GEN flop,
the two check flops and ``ini_cq_room``, which is a flop of the initiator
(the queue count compared with ``CQ_DEPTH``), in the order of the
specification. The outcome drives ``apb_pslverr`` and ``reg_push_valid`` in
the access cycle, and the initiator writes its queue at the end of that
cycle. A push refused or completed at push changes only ``EVENT`` and
``DONE``.

Counters, events and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``DONE`` adds ``ini_done`` and a completion at push, so it can step by two in
one cycle. The initiator drops the command from ``ini_pending`` at the same
clock edge, which keeps ``DONE`` plus PENDING equal to the pushes accepted.
``EVENT`` takes its set terms from the push outcome and from the initiator's
and target's pulses, and a set term wins over a write of one in the same
cycle. ``irq`` is a flop loaded with the OR of ``EVENT`` and ``IRQ_ENABLE``,
so it follows them by exactly one cycle and never glitches. ``TIMEOUT_NODE``
and ``ERROR_NODE`` are loaded with the node that comes with
``ini_err_timeout`` and ``ini_err_answer``.

Timing
~~~~~~

Every path of the unit is a few levels of logic between a flop or port and a
flop or port, and the only arithmetic is the ``DONE`` increment and the
``RANGE_MAX`` comparison.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - path
     - logic
   * - APB write into a register
     - 10-bit address compare, byte-lane mux, enable into up to 200 flops
   * - ``PUSH`` access to ``apb_pslverr`` and ``reg_push_valid``
     - address compare and four flops, then the enables of the initiator's
       queue (about 700 flops)
   * - read data
     - 20-way AND-OR mux of 32 bits on ``apb_paddr``
   * - ``RANGE_MAX`` write
     - byte-lane mux, 32-bit comparison, 2:1 mux
   * - ``DONE``
     - 32-bit increment by 0, 1 or 2, from ``ini_done``
   * - ``reg_empty_q``
     - 6-to-64 decode of ``node_id``, 64-bit AND and OR, between flops

Synthesized alone at the default parameters with ``make sta-unit-vt_sda_reg``
(1,753 cells) and timed at the slow corner against ``syn/vt_tlb.sdc``, which
gives every port a fifth of the period on each side, the unit has a worst
slack of 1,353 ps. That path runs from ``apb_paddr`` to ``apb_prdata``
through the read mux. The worst path between flops is the ``DONE`` increment,
531 ps. These figures are for the netlist before placement, with an ideal
clock and no wires.
Initiator
---------

The initiator (``vt_sda_ini``) holds the command queue, the operation table
and one fan-out stage. A pushed command is converted as it enters the queue.
The head command takes a free operation, and the fan-out stage presents its
requests one a cycle, lowest node first. Responses are registered as they
arrive and matched a cycle later against the operation table. An operation
whose every node has answered, or which has timed out, is counted once in the
completion stage, at most one a cycle.

Command queue
~~~~~~~~~~~~~

The queue has ``CQ_DEPTH`` entries of flops with a write pointer, a read
pointer and a count. An entry holds the fence part of the request message
(TYPE to COUNT, in message order) and the target mask with the node's own bit
cleared. The conversion happens on the way in, from the staging registers and
``RANGE_MAX`` in the push cycle. ADDR_VALID is cleared for hfence.gvma and for
a count above ``RANGE_MAX`` (a 32-bit comparison), ASID_VALID is cleared for
hfence.gvma, and VMID_VALID for sfence.vma. ``ini_cq_room`` is the count
compared with ``CQ_DEPTH``, taken from the flop, so an entry that leaves in
the cycle of a push does not make room for it.

Operation table
~~~~~~~~~~~~~~~

Each of the ``OPS`` entries has these flops:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - meaning
   * - ``live``
     - the operation is in flight and not yet counted
   * - ``gen``
     - the value of ``GEN`` in the cycle the operation started
   * - ``mask``
     - the converted target mask
   * - ``sent``
     - nodes whose request the fabric has accepted
   * - ``answered``
     - nodes whose answer has been counted, always a subset of ``sent``
   * - ``age``
     - cycles since the first request was presented, ``TIMEOUT_W`` bits,
       saturating
   * - ``expired``, ``late``
     - the age had reached ``TIMEOUT`` by the cycle before, and by two
       cycles before
   * - ``regen``
     - ``GEN`` was written after the operation expired

The fan-out state of an operation is the fan-out stage itself, because only
the operation that started last can be fanning out.

Start and fan-out
~~~~~~~~~~~~~~~~~

The head command starts when the queue is not empty, an operation is free,
the hold is clear, no live operation has expired, and the fan-out stage is
free or hands over its last request in this cycle. The start pops the queue,
takes the lowest free operation index, copies ``GEN`` and the mask into the
table and loads the fan-out stage. The stage registers the whole request
message. The lowest node of the mask is found by a binary tree of
log2(``NODES``) mux levels, and the remaining nodes are kept in
``ini_fo_left_q``. Each accepted request loads the next lowest node from
``ini_fo_left_q`` and sets the node's bit in the operation's ``sent`` mask.
``fab_req_tx_valid`` and the message come straight from flops, and the fabric's
ready only selects what the flops load next.

A push in access cycle A is in the queue at the end of A, starts in A+1 when
nothing holds it, and its first request is presented in A+2. The next command
starts in the cycle of the previous command's last accepted request, so
requests of two commands follow each other without a gap.

Answers
~~~~~~~

``fab_rsp_rx_ready`` is the synchronized reset, so a response is taken in
every cycle out of reset. It goes into a register first (R1), and the match
works on that register in the next cycle. An answer counts for operation ``o`` when
the OP field names ``o``, the operation is live and had not expired two cycles
before, the GEN field equals the operation's ``gen``, and the SRC node is set
in ``sent`` and clear in ``answered``. The SRC decode, the 64-bit AND with
``sent`` and ``answered`` and the OR over it are done for all operations in
parallel. A counted answer sets its ``answered`` bit and, with ERR, pulses
``ini_err_answer`` with its node. Every other response pulses
``ini_err_stray``. Both pulses leave in the cycle after the response was
taken.

Completion and time-out
~~~~~~~~~~~~~~~~~~~~~~~

An operation is complete when ``answered`` equals ``mask``, which includes
that every request has been sent. It has timed out when ``late`` is set and it
is not complete. The completion stage picks the lowest such operation, clears
its ``live`` bit and pulses ``ini_done``. For a time-out it also pulses
``ini_err_timeout`` with the lowest node of ``mask`` that has not answered,
found by the same tree.

The age is compared with ``TIMEOUT`` in every cycle. We keep two delayed
copies of the result because an answer taken in cycle t reaches the table at
the end of t+1. With the time-out decided on ``late`` (the state of t) in
t+2, the completion stage sees exactly the answers taken up to t, so an answer
in the cycle of the time-out that completes the operation still ends it
without error, and every answer taken after t is stray. The fan-out stage
loads no further request once its operation has expired, and the request it
presents then stays until the fabric accepts it.

A counted time-out sets the hold unless ``GEN`` was written after the cycle
the operation expired (``regen``, or a write in the counting cycle). Such a
write already made every late answer stray, and the specification defines the
hold as a time-out since the last ``GEN`` write. A ``GEN`` write clears the
hold. Starts are also blocked while a live operation has expired, so no
operation starts between a time-out and its count.

``ini_pending`` is a counter that adds each push and subtracts each count, so
it changes at the same clock edge as ``DONE``.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - from
     - to
   * - ``PUSH`` write in access cycle A, queue empty, operation free, no
       hold, fan-out stage free
     - first request presented in A+2
   * - request accepted in t, more to send
     - next request presented in t+1
   * - last request of a command accepted in t, next command queued and an
       operation free
     - first request of the next command presented in t+1
   * - last answer taken in t
     - ``ini_done`` in t+2, so ``DONE``, PENDING and ``EVENT``.COMPLETE in
       t+3 and ``irq`` in t+4, one cycle later for each operation counted
       ahead of it
   * - operation times out in t
     - ``ini_done`` and ``ini_err_timeout`` in t+2, registers in t+3, ``irq``
       in t+4, with the same delay for operations counted ahead
   * - response taken in t
     - ``ini_err_answer`` or ``ini_err_stray`` in t+1, ``EVENT`` in t+2

``tb_sda_ini`` (``make test-sda-ini``) checks the first two rows and the
cycle of ``ini_done`` exactly, the first row for pushes into an idle
initiator and ``ini_done`` for operations that no other count delays.

Timing
~~~~~~

No path searches over cycles. The two searches over a 64-bit mask (the next
node of the fan-out and the node of a time-out) are trees of six 2:1 mux
levels, and the answer match is a decode, an AND and a 64-bit OR, done for
every operation in parallel.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - path
     - logic
   * - start
     - queue count, ``live``, hold, ``expired`` and ``age`` comparison (24
       bits), the fabric's ready, then the enables of the table entry and of
       the fan-out stage
   * - fan-out stage
     - 4:1 mux of the head mask or ``ini_fo_left_q``, lowest-node tree,
       6-to-64 decode, AND, into the stage
   * - answer match
     - 6-to-64 decode of SRC, AND with ``sent`` and ``answered``, 64-bit OR,
       8-bit GEN compare, into ``answered`` and the pulses
   * - completion
     - 64-bit compare of ``answered`` with ``mask`` per operation, 4-way
       priority, then ``live`` and the pulses, and for a time-out a 4:1 mux
       and the lowest-node tree into ``TIMEOUT_NODE``
   * - age
     - 24-bit saturating increment per operation

Synthesized alone at the default parameters with ``make sta-unit-vt_sda_ini``
(9,897 cells) and timed at the slow corner in the same way, the unit has a
worst slack of 1,525 ps, on the path from the table through the completion
select and the lowest-node tree to ``ini_timeout_node`` (925 ps). The worst
path between flops is the start decision, from ``age`` through the
``TIMEOUT`` comparison to the table enables, 862 ps. Inside the agent,
``ini_timeout_node`` ends in a flop of the register interface behind one
load enable, and ``ini_done`` behind the ``DONE`` increment. In the whole
agent synthesized together (see `Whole agent`_), no path other than those of
the unbuffered reset net has less than 1,127 ps of slack, so the joined paths
fit the period.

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
reset clears. The gate and the clears act only at rising edges of ``clk``,
because the reset is itself a flop output (see `Whole agent`_).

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
``sdatgt``). A request that the fabric withdraws is allowed only when the
agent enters reset at most two edges later, because the fabric may drop a
waiting request as soon as ``rst_n`` falls.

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
a hart fence off while the agent is in reset. They follow the hart and the
TLB within the cycle, so they change between clock edges when those blocks
are reset. Only blocks of the node sample them, and those are in reset
then.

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
increment, 570 ps. Inside the agent, the abort path runs from the
``TIMEOUT`` flop of the register interface or from ``drain_ack`` through the
target's compare and the sequencer's grant to the TLB fence port. In the
whole agent synthesized together, the path from ``drain_ack`` is the worst
one apart from the unbuffered reset net, with 1,127 ps of slack after the
port's fifth of the period on each side.

Checks
~~~~~~

``rtl/sva/vt_sda_seq_chk.sv`` checks the three ports and the job handshake:
one fence on the TLB port, the hart's fence passed on unchanged with its
acknowledge, the tie rule, at most one fence of the other side for each
waiting side, the 33-cycle bound once the TLB has left its init pass, the
pages of each job in order, and each flush after the TLB acknowledge of its
page. ``make formal`` proves the port sharing, the hart's bound and the
flush order with a 2-bit page count (run ``sdaseq``). A hart fence withdrawn
before its transfer is allowed only when the agent enters reset at most two
edges later, because the hart is reset by ``rst_n`` directly.

Whole agent
-----------

``vt_sda`` connects the four units and holds the reset synchronizer
(``vt_sda_rst_sync``), whose output is the ``rst_n`` of every unit. It is two
flops on ``clk`` that sample the ``rst_n`` port, so the agent enters reset at
the second rising edge after ``rst_n`` falls and leaves it at the second
after it rises. Every flop of the agent keeps its active-low asynchronous
clear, but the net that drives the clears is a flop output, so they act in
step with ``clk``. The outputs that must be low in reset and ready in the
first cycle out of it (``apb_pready``, the two fabric readies,
``tlb_fence_valid`` and ``core_fence_ready``) are gated by that reset
directly. The ``rst_n`` port drives nothing but the first synchronizer flop,
so no output depends on it within the cycle.

The two synchronizer flops have no clear. A clear from ``rst_n`` would make
the reset assert between edges again, and the fabric and the APB bridge,
which are not reset with the node, would see the readies and valids fall in
their setup window. The price is paid at power-up: until the second rising
edge of ``clk`` with ``rst_n`` low, the synchronizer and every flop behind it
hold unknown values. The TLB keeps ``vt_rst_sync``, which asserts
asynchronously.

Until the second rising edge after ``rst_n`` falls, the agent runs as usual.
A message that it takes or presents then is dropped at the reset, and the fabric may
already have discarded it, which the fabric contract allows. The hart, the
TLB, the L1 TLBs and the drain logic may already be in reset, so their
inputs to the agent can fall without a handshake in those cycles.

``rtl/sva/vt_sda_rst_sync_chk.sv`` checks from the third edge on that the
agent's reset equals ``rst_n`` of two edges before. A clear from ``rst_n``
would show there as a reset that comes too early.

The file list ``rtl/vt_sda.f`` names every file of the agent, the
synchronizer included, and none of the TLB's, so the system testbench reads
both lists without declaring a module twice.

The agent is a layout unit of ``make pnr`` at full size (``NODES`` 64). It
keeps the default core utilization (40%) and placement density (0.55) of
``syn/config.mk``, because its 670 port bits take about a tenth of the pin
slots on the edge of that die, where the units that get a larger die are
near a third. The layout has not been run yet.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - figure, default parameters
     - result
     - make target
   * - cells before placement
     - 19,882 (2,810 um2)
     - ``make synth-unit-vt_sda``
   * - worst slack at the slow corner, netlist before placement
     - -8,777 ps, on the synchronized reset
     - ``make sta-unit-vt_sda``

The negative slack comes from an unbuffered net, not from logic depth. Before
placement, the synchronizer's last flop drives the asynchronous pins of 1,968
flops and the reset gates of the outputs above through one inverter, so every
path through that net is several nanoseconds long. The recovery checks are
already off in this step, but the gated outputs and the APB access decode are
data paths. The placement buffers the net, and the layout run will give the
real figure. With a false path from the synchronizer added to
``syn/sta_unit.tcl`` in a run by hand (there is no make target for it), the
worst slack is +1,127 ps, from ``drain_ack`` through the target's limit check
and the sequencer's grant to ``tlb_fence_addr``. The worst path between flops
is then the page increment of the sequencer, 1,224 ps with a slack of +1,814
ps. Such a false path only shows the logic behind the reset. The reset net
must reach the gated outputs and the clears of the output flops within the
cycle of its edge, when it asserts as when it releases, so it stays timed
like data.

The figures in the table come from a netlist in which ``rst_n`` still
cleared the two synchronizer flops. As plain flops they change the count by
at most two cells.
