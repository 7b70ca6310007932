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

All paths are well inside the 3.125 ns period. The APB inputs and the
initiator's pulses reach flops through a few levels of logic, and the only
arithmetic is the ``DONE`` increment and the ``RANGE_MAX`` comparison.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - path
     - logic
     - depth
   * - APB write to a register
     - 10-bit address compare, byte-lane mux, enable into up to 200 flops
     - about 8 gates and the enable fan-out
   * - ``PUSH`` access to ``apb_pslverr`` and ``reg_push_valid``
     - address compare and four flops, then the initiator's queue enables
       (about 700 flops)
     - about 6 gates and the fan-out
   * - read data
     - 20-way AND-OR mux of 32 bits on ``apb_paddr``
     - about 6 gates
   * - ``RANGE_MAX`` write
     - byte-lane mux, 32-bit comparison, 2:1 mux
     - about 10 gates
   * - ``DONE``
     - 32-bit increment by 0, 1 or 2 from ``ini_done``, which the initiator
       drives from its completion select (about 8 gates)
     - one 32-bit adder (about 1.1 ns at the slow corner) and the select
   * - ``reg_empty_q``
     - 6-to-64 decode, 64-bit AND and OR, between flops
     - about 7 gates
