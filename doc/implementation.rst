Veldt-TLB implementation
========================

We implement the block for ASAP7 at 320 MHz (3,125 ps) with Yosys and the
stock OpenROAD flow scripts. ``make synth`` synthesizes the full-size default
build and times it at the slow corner (SS, 0.63 V, 100 C) before placement,
with wire loads ignored. It gives +941.6 ps of slack, on a path from the
walker's fill flops to the performance event output, where the worst path
inside a unit has +958.8 ps (in vt_ctx), and 205,520 cells (38,776 um2). That is over the 40,000-cell limit of the
layout flow, so the layout is unit by unit.

Layout
------

The full design is 5.1 times the 40,000-cell budget of the layout flow on our
machines, so ``make pnr`` lays it out unit by unit with the stock OpenROAD flow
scripts for ASAP7. Every run reads the same ``syn/config.mk`` and
``syn/vt_tlb.sdc``. ``VT_UNIT`` selects the top, and the size table in
``syn/config.mk`` gives the parameters of a unit that does not fit at full size.
``make synth-units`` synthesizes every unit alone at full size, which is where
the choice of sizes comes from. ``make pnr PNR_UNITS="vt_axi vt_rsp"`` lays out
the named units (all eleven by default, with ``PNR_CORES=4`` threads each) and ends
with ``scripts/layout_report.py``, which prints the figures below. It fails on a
missing report, an unparsed figure, an unrouted net, a router DRC violation or
a negative slack.

.. list-table::
   :header-rows: 1

   * - unit
     - cells at full size
     - layout size
     - reason
   * - vt_axi
     - 1,155
     - full
     -
   * - vt_rsp
     - 5,481
     - full
     -
   * - vt_gtlb
     - 44,971
     - ``GTLB_ENTRIES`` 32
     - over the budget at 64 entries
   * - vt_nlc
     - 18,819
     - full
     -
   * - vt_arr
     - 30,690
     - full
     -
   * - vt_spa
     - 24,337
     - full
     -
   * - vt_fe
     - 28,635
     - full
     -
   * - vt_ctx
     - 15,904
     - full
     -
   * - vt_fnc
     - 939
     - full
     -
   * - vt_ptw with both walk caches
     - 94,355
     - ``GTLB_ENTRIES`` 4, ``NLC_ENTRIES`` 4
     - the G-stage TLB alone is over the budget, and at 16 and 8 entries (50,531 cells after clock tree) detailed routing needed more than the machine's 23 GB
   * - vt_sda
     - 19,866
     - full (``NODES`` 64)
     -

The cell counts of the units laid out at full size are those of the
synthesis step of their ``make pnr`` run below. Those of vt_gtlb, vt_arr and
the walker at full size are from ``make synth-units`` on earlier RTL, since
vt_gtlb and the walker are laid out at reduced sizes and the main array's
default build has not changed since. The walker is laid out with its walk
caches inside it, as in the block, and the two caches are also laid out
alone. The two caches get a core utilization of 25% and a placement density
of 0.40, because at 40% and 0.55 their detailed routing was still clearing
thousands of violations after an hour.

The clock is 3,125 ps at the slow corner (WC: SS, 0.63 V, 100 C) and the fast
corner (BC: FF, 0.77 V, 25 C). Every port other than ``clk`` has a maximum delay
of 625 ps. Inputs have a minimum delay of 20 ps and outputs one of -20 ps.
With the hold uncertainty of 20 ps, every output must hold until 40 ps after
the edge, which is the 20 ps that the next unit's inputs assume plus a 20 ps
margin. A path from one unit to another therefore keeps the hold margin,
although each unit is laid out and timed alone. The port delays are measured from the
clock at one of the unit's own flops rather than from the ideal edge, because
the neighbouring units sit on the same clock tree. Measured from the ideal
edge, every input would need a tree insertion delay of hold buffers. The
SDC has no false or multicycle path, and ``rst_n`` is timed like data because
inside the block it comes from the reset synchronizer. In the agent that
synchronizer's input is ``rst_n`` itself, which is timed like data as well.
Hold is repaired with 10 ps to spare (``HOLD_SLACK_MARGIN``), 25 in the main
array, since the repair sees estimated wires and the final check sees
extracted ones. The units with many ports for their
logic (vt_rsp, vt_ctx, vt_fnc, vt_spa, vt_ptw) get a lower core utilization so
that their pins can be routed.

The slacks below are the worst of each corner on the extracted final layout,
from the flow's own final report step, and every row is of the present RTL
and SDC. Cells are the standard cells after layout, tap cells and repair
buffers included and fillers excluded. Time and peak memory are the sums and
the largest of the flow's steps, synthesis included, with other layout runs,
synthesis or the test suite sharing an 8-core, 23 GB machine, so they are
above a quiet machine's. vt_nlc and vt_gtlb, whose RTL did not change, gave
the same figures as their runs under the earlier SDC, because no output port
is on their worst hold path.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells
     - area (um2)
     - utilization
     - WNS WC
     - WHS WC
     - WNS BC
     - WHS BC
     - DRC
     - time, peak
     - make target
   * - vt_axi
     - full
     - 1,964
     - 189
     - 55.6%
     - +1,328.9 ps
     - +29.3 ps
     - +1,593.2 ps
     - +11.5 ps
     - 0
     - 5 min, 1.8 GB
     - ``make pnr PNR_UNITS=vt_axi``
   * - vt_rsp
     - full
     - 9,267
     - 908
     - 11.0%
     - +1,338.5 ps
     - +31.5 ps
     - +1,918.4 ps
     - +13.1 ps
     - 0
     - 41 min, 6.1 GB
     - ``make pnr PNR_UNITS=vt_rsp``
   * - vt_fnc
     - full
     - 1,703
     - 164
     - 21.0%
     - +1,577.0 ps
     - +20.7 ps
     - +1,714.9 ps
     - +10.7 ps
     - 0
     - 3 min, 1.8 GB
     - ``make pnr PNR_UNITS=vt_fnc``
   * - vt_spa
     - full
     - 26,452
     - 3,667
     - 20.8%
     - +341.3 ps
     - +47.1 ps
     - +1,226.6 ps
     - +14.7 ps
     - 0
     - 73 min, 10.2 GB
     - ``make pnr PNR_UNITS=vt_spa``
   * - vt_ctx
     - full
     - 20,169
     - 2,637
     - 16.7%
     - +674.6 ps
     - +19.2 ps
     - +1,281.5 ps
     - +12.4 ps
     - 0
     - 66 min, 12.7 GB
     - ``make pnr PNR_UNITS=vt_ctx``
   * - vt_fe
     - full
     - 36,036
     - 4,477
     - 41.4%
     - +409.8 ps
     - +20.2 ps
     - +1,158.0 ps
     - +8.0 ps
     - 0
     - 57 min, 11.4 GB
     - ``make pnr PNR_UNITS=vt_fe``
   * - vt_arr
     - full
     - 44,895
     - 16,358 (8 RAM macros included)
     - 42.5%
     - +736.5 ps
     - +59.8 ps
     - +1,449.9 ps
     - +18.3 ps
     - 0
     - 64 min, 16.5 GB
     - ``make pnr PNR_UNITS=vt_arr``
   * - vt_nlc
     - full
     - 19,841
     - 2,780
     - 26.0%
     - +715.5 ps
     - +24.9 ps
     - +1,616.7 ps
     - +13.4 ps
     - 0
     - 34 min, 8.4 GB
     - ``make pnr PNR_UNITS=vt_nlc``
   * - vt_ptw
     - ``GTLB_ENTRIES`` 4, ``NLC_ENTRIES`` 4
     - 40,522
     - 4,973
     - 19.5%
     - +229.4 ps
     - +25.2 ps
     - +1,013.8 ps
     - +11.6 ps
     - 0
     - 64 min, 17.3 GB
     - ``make pnr PNR_UNITS=vt_ptw``
   * - vt_gtlb
     - ``GTLB_ENTRIES`` 32
     - 23,359
     - 3,334
     - 25.8%
     - +463.3 ps
     - +12.2 ps
     - +1,193.5 ps
     - +3.2 ps
     - 0
     - 39 min, 9.9 GB
     - ``make pnr PNR_UNITS=vt_gtlb``
   * - vt_sda
     - full (``NODES`` 64)
     - 23,097
     - 3,034
     - 43.4%
     - +699.4 ps
     - +26.2 ps
     - +1,323.6 ps
     - +11.0 ps
     - 0
     - 28 min, 7.4 GB
     - ``make pnr PNR_UNITS=vt_sda``

The main array needed three runs. In the first, hold repair in clock tree
synthesis stopped at the resizer's budget of 20% of the instances (7,180
buffers) with 837 endpoints still failing, nearly all of them RAM
write-data inputs, which lose about 140 ps at the fast corner because the
clock tree reaches the RAM macros after the flops that drive them.
``syn/hold_buffers.tcl`` raises that budget to 40% for the main array alone.
The second run routed with no violation and met every target but one: an
input path (``ptw_fill_tr[6]`` to ``op_tr_q[62]``) had -1.5 ps of hold slack
at the fast corner after extraction, against the 10 ps of margin that the
repair had given it on estimated wires. The third run repairs the main
array's hold with 25 ps to spare (8,860 hold buffers in clock tree synthesis
and 145 after global routing) and is the row above.

vt_spa needed two runs. The first was killed by the kernel for lack of memory
in its first detailed-routing pass, beside three other layout runs and test
builds. The second was held for 39 minutes in clock tree synthesis while the
walker routed, and that wait is in its time. The walker's detailed routing
peaked at 17.5 GB, so it ran alone beside the continuous-integration run.

The walker at ``GTLB_ENTRIES`` 16 and ``NLC_ENTRIES`` 8 did not finish a
layout in three runs on earlier RTL. The last was killed by the kernel for
lack of memory in its second detailed-routing pass at 22.3 GB. At 4 entries
in each walk cache it needs 17.3 GB, and detailed routing goes from 11,440
violations after its first pass to none after its seventh. It ran beside
test builds.


Gate-level runs
---------------

The gate-level runs use the full-size netlist of ``make synth``, 205,512
standard cells and 8 ``fakeram_256x128`` macros (205,520 cells). The platform
has no simulation model of the fakeram macros, so ``dv/gl/vt_fakeram.v``
models them with the behavior of ``rtl/vt_ram_1rw.v``. The bound checkers are
left out because the internals they bind to are gone, and the testbench's
scoreboard checks every answer.

.. list-table::
   :header-rows: 1

   * - target
     - run
     - result
     - wall time
   * - ``make gl-test``
     - ``random``, seed 21, 1,069,585 cycles: 21,636 requests, 74,465 page-table reads (388 answered with an error), 2,533 fences and 132 resets
     - passed, 19,571 answers checked, no error, with the same counts as the run on the RTL
     - 652 s build, 123 s run (shared machine)
   * - ``make gl-reset``
     - 2 cycles with ``rst_n`` and every input unknown, 8 in reset, 1,000 idle
     - every control output known from the first reset cycle on
     - 13 s build, 66 s run

The other tests were not run on this netlist.

In ``make gl-reset`` every flop and RAM word starts at X, and so do the inputs
and ``rst_n`` for the first two cycles. While ``rst_n`` is unknown, every control
output except ``m_axi_rready`` is X. From the first cycle with ``rst_n`` low,
``ireq_ready``, ``dreq_ready``, ``fence_ready``, the four response valids,
``fence_ack``, ``m_axi_arvalid`` and ``m_axi_rready`` are known, and they stay known
through the release and the 1,000 idle cycles after it, with no valid,
acknowledge or AR request and RREADY high. The ready outputs rise 258 cycles
after the release, at the end of the init pass, as they do when the same
testbench runs on the RTL. The payload outputs of the response lanes and of
the AR channel stay X while idle, since they are not reset.

The Verilator build of ``make gl-test`` uses the platform's combinational cell
models with the two flop cells of the netlist (``DFFHQx4``, ``DFFASRHQNx1``)
replaced by the plain models in ``dv/gl/vt_seq_cells.v``. With the platform's
table-based flop models, Verilator let a flop take the value another flop
produced at the same clock edge (shown on a three-flop chain, where Icarus
gives the right result), and ``smoke`` hung with its first request never
missing. Verilator simulates two states, so X is checked only by ``make
gl-reset``, and only through reset and idle, not under traffic.
