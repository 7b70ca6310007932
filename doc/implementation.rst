Veldt-TLB implementation
========================

We implement the block for ASAP7 at 320 MHz (3,125 ps) with Yosys and the
stock OpenROAD flow scripts. ``make synth`` synthesizes the full-size default
build and times it at the slow corner (SS, 0.63 V, 100 C) before placement,
with wire loads ignored. It gives +695.5 ps of slack, where the worst path
ends at an output port and the worst inside a unit is +775.1 ps in vt_ctx,
and 191,390 cells (37,137 um2). That is over the 40,000-cell limit of the
layout flow, so the layout is unit by unit.

Layout
------

The full design is 4.8 times the 40,000-cell budget of the layout flow on our
machines, so ``make pnr`` lays it out unit by unit with the stock OpenROAD flow
scripts for ASAP7. Every run reads the same ``syn/config.mk`` and
``syn/vt_tlb.sdc``. ``VT_UNIT`` selects the top, and the size table in
``syn/config.mk`` gives the parameters of a unit that does not fit at full size.
``make synth-units`` synthesizes every unit alone at full size, which is where
the choice of sizes comes from. ``make pnr PNR_UNITS="vt_axi vt_rsp"`` lays out
the named units (all ten by default, with ``PNR_CORES=4`` threads each) and ends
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
     - 2,112
     - full
     -
   * - vt_rsp
     - 4,164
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
     - 25,073
     - full
     -
   * - vt_fe
     - 21,178 (15,861 before walker contexts were split from walk entries)
     - full
     -
   * - vt_ctx
     - 15,904
     - full
     -
   * - vt_fnc
     - 903
     - full
     -
   * - vt_ptw with both walk caches
     - 94,355 (84,052 before the split)
     - ``GTLB_ENTRIES`` 4, ``NLC_ENTRIES`` 4
     - the G-stage TLB alone is over the budget, and at 16 and 8 entries (50,531 cells after clock tree) detailed routing needed more than the machine's 24 GB
   * - vt_sda
     - 19,882
     - full (``NODES`` 64)
     -


The cell counts are from ``make synth-units`` (Yosys, before placement).
After the split, only vt_fe and vt_ptw were synthesized again
(``make synth-unit-vt_fe``, ``make synth-unit-vt_ptw``), and neither has been
laid out on the new RTL, so the vt_fe row of the layout table below is of the
RTL before the split. The walker is laid out with its walk caches inside it, as in the
block, and the two caches are also laid out alone. The two caches get a core
utilization of 25% and a placement density of 0.40, because at 40% and 0.55
their detailed routing was still clearing thousands of violations after an
hour.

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
inside the block it comes from the reset synchronizer. Hold is repaired with
10 ps to spare (``HOLD_SLACK_MARGIN``), since the repair sees estimated wires
and the final check sees extracted ones. The units with many ports for their
logic (vt_rsp, vt_ctx, vt_fnc, vt_spa, vt_ptw) get a lower core utilization so
that their pins can be routed.

The slacks below are the worst of each corner on the extracted final layout,
from the flow's own final report step. Cells are the standard cells after
layout, tap cells and repair buffers included and fillers excluded. The rows
of vt_axi, vt_rsp and vt_fnc were laid out on the released RTL (vt_fnc gave
the same figures as its earlier run). vt_ctx, vt_nlc and vt_gtlb have not
changed since their runs. vt_spa and vt_arr were
laid out before the walk index grew by one bit when walker contexts were
freed at the finish, which changed two lines in each, and have not been laid
out again. Time and peak memory are the sums and the largest of the flow's
steps, synthesis included, with other layout runs, synthesis or the test
suite sharing an 8-core, 23 GB machine, so they are far above a quiet
machine's.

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
     - 2,601
     - 342
     - 44.6%
     - +1,282.2 ps
     - +20.0 ps
     - +1,574.6 ps
     - +13.7 ps
     - 0
     - 14 min, 1.7 GB
     - ``make pnr PNR_UNITS=vt_axi``
   * - vt_rsp
     - full
     - 8,490
     - 852
     - 10.3%
     - +1,336.0 ps
     - +31.3 ps
     - +1,906.3 ps
     - +14.2 ps
     - 0
     - 83 min, 5.4 GB
     - ``make pnr PNR_UNITS=vt_rsp``
   * - vt_fnc
     - full
     - 1,658
     - 158
     - 21.2%
     - +1,541.9 ps
     - +24.9 ps
     - +1,703.0 ps
     - +13.0 ps
     - 0
     - 10 min, 1.3 GB
     - ``make pnr PNR_UNITS=vt_fnc``
   * - vt_spa
     - full
     - 26,986
     - 3,706
     - 20.8%
     - +370.8 ps
     - +27.3 ps
     - +1,244.5 ps
     - +14.9 ps
     - 0
     - 221 min, 9.2 GB
     - ``make pnr PNR_UNITS=vt_spa``
   * - vt_ctx
     - full
     - 20,168
     - 2,637
     - 16.7%
     - +681.0 ps
     - +18.2 ps
     - +1,284.9 ps
     - +13.6 ps
     - 0
     - 116 min, 10.0 GB
     - ``make pnr PNR_UNITS=vt_ctx``
   * - vt_fe
     - full
     - 17,045
     - 2,123
     - 42.0%
     - +505.3 ps
     - +13.5 ps
     - +1,191.1 ps
     - +5.4 ps
     - 0
     - 86 min, 5.0 GB
     - ``make pnr PNR_UNITS=vt_fe``
   * - vt_arr
     - full
     - 44,057
     - 16,247 (8 RAM macros included)
     - 42.5%
     - +683.5 ps
     - +30.6 ps
     - +1,408.7 ps
     - +12.6 ps
     - 0
     - 212 min, 16.7 GB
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
     - 74 min, 9.1 GB
     - ``make pnr PNR_UNITS=vt_nlc``
   * - vt_ptw
     - ``GTLB_ENTRIES`` 16, ``NLC_ENTRIES`` 8
     - 50,531 after clock tree
     -
     -
     - +228.7 ps after global routing
     - +20.1 ps after global routing
     -
     -
     -
     - detailed routing killed for lack of memory at 22.3 GB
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
     - 134 min, 10.9 GB
     - ``make pnr PNR_UNITS=vt_gtlb``
   * - vt_sda
     - full (``NODES`` 64)
     -
     -
     -
     -
     -
     -
     -
     -
     - first run killed for lack of memory in detailed routing, second running
     - ``make pnr PNR_UNITS=vt_sda``


The main array's detailed routing took 1 hour 58 minutes on 6 threads and
peaked at 17.1 GB, and it went from 15,035 violations after the first pass
to none after the fourth.

The walker at ``GTLB_ENTRIES`` 16 and ``NLC_ENTRIES`` 8 has not finished a
layout in three runs. The first was stopped after 3 hours 27 minutes at a
peak of 13.7 GB beside the main array, and the second after 34 minutes on 4
threads because it would have needed several more hours. The third, on the
released RTL with 8 threads and only paused builds beside it, was killed by
the kernel for lack of memory in its second detailed-routing pass, at 22.3 GB
after 48 minutes of flow. Its best figures are those after global routing
with the flow's estimated parasitics: 50,531 cells, +228.7 ps of setup slack
at the slow corner and +20.1 ps of hold slack. ``syn/config.mk`` therefore
lays the walker out with four entries in each walk cache from now on, while
vt_nlc (full size) and vt_gtlb (32 entries) are laid out alone. That run has
not been made yet.

The detailed routing of vt_nlc was first run on 2 threads beside the main
array. It had 5,969 violations after its first pass and was stopped in the
second to leave memory to the main array. Run again on 6 threads from the
same global route, it took 36 minutes and four passes to reach none. The
time in the table is that of the flow's steps, without the stopped run.

vt_gtlb was laid out at 25% utilization and 0.40 density with 8 threads,
beside Verilator builds and simulations of other work (its detailed routing
averaged 1.8 cores). Detailed routing took 1 hour 43 minutes and four passes,
from 5,032 violations after the first to none after the fourth, and peaked
at 11.1 GB. An earlier run at 40% and 0.55 on the same RTL did not finish its
detailed routing.


Gate-level runs
---------------

The gate-level runs use the full-size netlist of ``make synth``, 191,382
standard cells and 8 ``fakeram_256x128`` macros (191,390 cells). The platform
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
     - ``random``, seed 21, 1,046,052 cycles: 21,304 requests, 72,972 page-table reads (399 answered with an error), 2,471 fences and 128 resets
     - passed, 19,287 answers checked, no error, with the same counts as the run on the RTL
     - 427 s build, 102 s run (shared machine)
   * - ``make gl-reset``
     - 2 cycles with ``rst_n`` and every input unknown, 8 in reset, 1,000 idle
     - every control output known from the first reset cycle on
     - 13 s build, 59 s run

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
