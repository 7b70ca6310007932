Shootdown agent microarchitecture
=================================

Register interface
------------------

The register interface (``vt_sda_reg``) is an APB4 slave without wait
states. ``apb_pready`` is the released reset itself, so the slave is ready in
the first cycle out of reset and in every cycle after it, and low in reset.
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

``fab_rsp_rx_ready`` is the released reset, so a response is taken in every
cycle out of reset. It goes into a register first (R1), and the match works
on that register in the next cycle. An answer counts for operation ``o`` when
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
``TIMEOUT`` comparison to the table enables, 862 ps. The two units
were not synthesized together. Inside the agent, ``ini_timeout_node`` ends
in a flop of the register interface behind one load enable, and ``ini_done``
behind the ``DONE`` increment, so we expect the joined paths to stay well
inside the 3.125 ns period.
