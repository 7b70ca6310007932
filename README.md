# Veldt-TLB

Veldt-TLB is a shared second-level TLB for an RV64 core with the hypervisor
extension, written in Verilog-2005. It holds 2,048 entries in 8 ways, a
32-entry superpage array and 16 context slots, and walks the page tables with
six concurrent nested walks behind an AXI4 read master. Translations that
several VMs or address spaces hold in identical form (the same guest-virtual
page, host frame, size and permissions) are kept once, with a sharer bit per
context slot in place of the usual ASID and VMID tag.

```
  instruction L1 TLB      data L1 TLB                core (fences)
   req |  ^ hit/walk       req |  ^ hit/walk               |  ^ ack
       v  |                    v  |                        v  |
  +-----------------------------------------+      +----------------+
  | vt_fe  request front end                |      | vt_fnc         |
  |  round robin, pending table, miss queue |<---->| fences, sweeps |
  +-----------------------------------------+      +----------------+
     | L0 key      | L0..L1 lookup      ^ L3 miss     |  retire, sweep ops
     v             v                    |             v
  +---------+  +---------+ +---------+ +---------+  (slot table, array)
  | vt_ctx  |  | vt_arr  | | vt_spa  | | vt_rsp  |
  | 16 slots|  | 8 x 256 | | 32 ent. | | checks, |--> hit and walk lanes
  +---------+  | SRAM    | | flops   | | lanes   |
               +---------+ +---------+ +---------+
                    ^ fills     ^            ^ walk results
                    |           |            |
               +--------------------------------+     +---------+
               | vt_ptw  six nested walks       |<--->| vt_axi  |<--> AXI4 AR/R
               +--------------------------------+     +---------+
```

## Features

- Sv39 and Sv48 single-stage walks, and VS-stage Sv39/Sv48 over G-stage
  Sv39x4/Sv48x4, G-stage-only and VS-stage-only walks, with Svade (the walker
  never writes a PTE).
- Every check of the RISC-V privileged specification, page faults,
  guest-page faults with the faulting guest-physical address and the implicit
  flag, and access faults on AXI errors.
- A 3-cycle lookup pipeline over eight single-port SRAM ways and a 32-entry
  superpage array, with hit and walk answers on separate lanes.
- Deduplicating fills: a walked translation identical to a cached one adds its
  slot's sharer bit instead of taking a new entry.
- Six concurrent walks, misses to one page of one context merged onto one
  walk, and one step pipeline with two cycles from an R beat to the next read.
- A 64-entry G-stage TLB and a 32-entry VS-stage non-leaf cache under the
  walker, looked up in the lookup pipeline so that a walk issues its first
  read the cycle after L3.
- sfence.vma, hfence.vvma and hfence.gvma in all their forms, acknowledged
  within 16 cycles, with epochs so that a walk that straddles a fence never
  fills. An address fence removes only the fenced page, with one main-array
  set operation and a superpage-array clear.
- Build options `DEDUP` (a conventional VMID/ASID-tagged build when 0) and
  `HYP` (no hypervisor extension when 0), and every table size as a
  parameter.

The port-level specification is [doc/interface.rst](doc/interface.rst). The
units and their timing are in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the review of the plan
in [doc/design_review.rst](doc/design_review.rst), the protocol models in
[doc/protocol_model.rst](doc/protocol_model.rst) and the tests in
[doc/test_plan.rst](doc/test_plan.rst). The performance event numbers are in
[include/vt_tlb_perf.h](include/vt_tlb_perf.h).

## Running

The test command is:

```
make test
```

It runs the unit testbenches of the main array and the walker, the reference
model's self-test, the top-level tests on the four builds, the deduplication
comparison and the Spike cross-check (Verilator, SystemVerilog testbench).
`make lint` runs Verilator -Wall and slang on the four builds, and `make elab`
reads every build with Yosys and fails on a latch, a combinational loop, or an
undriven or multiply driven net. `make mutants UNITS="fe ctx arr spa ptw axi
rsp fnc"` runs the planted RTL faults of `dv/mutants.tsv` (deliberate test
bugs, applied to copies of the tree), `make coverage` measures line, branch
and cover-point coverage of the top-level tests, and `make formal` runs the
SymbiYosys proofs. CI runs all of these through `.ci/run`. `make model` runs
the Murphi models (Debian package `rumur`) and `make synth` synthesizes the
full design for ASAP7 with the OpenROAD flow scripts and times it at the slow
corner; neither is in CI.

Spike comes from the PyPI package `spike`, which ships the Spike binary; the
cross-check installs it into a virtual environment under the build folder.
The bare-metal programs are built with Debian's `gcc-riscv64-unknown-elf`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hit latency, isolated | 3 cycles | 3 cycles | `make test` (`hit_latency`) |
| hit latency, any traffic | at most 5 cycles | at most 5 cycles | `make test` (every top-level test) |
| fence acknowledge | at most 16 cycles | at most 13 cycles (design bound 14) | `make test` (every top-level test) |
| walker overhead beyond AXI round trips | at most 3 cycles a read | 3, 7, 9, 31 and 49 cycles for walks of 1, 3, 4, 15 and 24 reads | `make test` (`walk_overhead`) |
| hit throughput with six walks in flight | one a cycle | 200 accepted in 200 cycles | `make test` (`hit_latency`) |
| walks saved by deduplication, 8-context workload | at least 40% fewer | 52% fewer | `make test` (`dedup-compare`) |
| RTL line and branch coverage (Verilator's points) | 90% | 99.6% of lines, 98.7% of branches | `make coverage` |
| slow-corner slack at 320 MHz, before placement | 0 ps or more | +836 ps | `make synth` |
| cells, full size | layout limit 40,000 | 179,349 (35,343 um2) | `make synth` |

The synthesis figures are for the full-size default build at the ASAP7 slow
corner (SS, 0.63 V, 100 C) before placement, with wire loads ignored. At
reduced sizes (`SETS` 64, `SP_ENTRIES` 8, `SLOTS` 8, `GTLB_ENTRIES` 16,
`NLC_ENTRIES` 8, `ID_W` 2, set by `VT_SIZE=reduced` in `syn/config.mk`) the
design before the walk caches synthesized to 58,485 cells, still over the
layout limit, so layout will have to go unit by unit. The walk caches, kept in
flops with two compare ports on the G-stage TLB, added about 72,000 cells to
the full-size design (107,171 before them).

## Known issues

- Every fence answers RETRY to each waiting request of the contexts it
  covers, whatever the page, and cancels their walks. With address fences on
  one context every 20 to 200 cycles, a nested walk of that context (15 reads
  or more) never finishes. The tests keep such fences at least 300 cycles
  apart. An address fence should cancel only the walks that can read the
  fenced page's leaf.
- The full-size design is 4.5 times the 40,000-cell layout limit, and the
  reduced sizes tried are over it too. The walk caches are the largest single
  cost (about 72,000 cells in flops and compare logic). `make pnr` does not
  exist yet.
- The formal proofs cover the slot table, the fence engine, the main array (at
  4 ways), the front end and the AXI master. The walker, the superpage array
  and the response unit have no proof, and the front end's answer bound is a
  bounded check of depth 24.
- Two mutants (m11, m15) are waived as equivalent by a written argument; no
  equivalence checker was run on them.
- The Spike cross-check covers loads only, in S-mode, VS-mode and through
  HLV.D; stores, fetches, HLVX, SUM and MXR are checked only against the
  reference model.
- The bound checkers can fire at the first clock edge if `rst_n` is low from
  time zero with no falling edge, because the flops start from random values
  before the first reset edge. The testbench drops `rst_n` at 1 ns.
