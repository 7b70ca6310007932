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
- sfence.vma, hfence.vvma and hfence.gvma in all their forms, acknowledged
  within 16 cycles, with epochs so that a walk that straddles a fence never
  fills. In this release every fence retires the slots it covers.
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
make lint test elab
```

`make lint` runs Verilator -Wall and slang on the four builds, `make test` the
unit, model and top-level tests (Verilator, SystemVerilog testbench), and
`make elab` reads every build with Yosys and fails on a latch, a combinational
loop, or an undriven or multiply driven net. `make mutants` runs the planted
RTL faults of `dv/mutants.tsv`, `make model` the Murphi models (Debian package
`rumur`, not in CI), and `make synth` synthesizes the full design for ASAP7
with the OpenROAD flow scripts and times it at the slow corner. CI runs
`.ci/run`.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| hit latency, isolated | 3 cycles | 3 cycles | `make test-top` (`hit_latency`) |
| hit latency, any traffic | at most 5 cycles | at most 5 cycles | `make test-top` (every test) |
| fence acknowledge | at most 16 cycles | at most 5 cycles | `make test-top` (every test) |
| walker overhead beyond AXI round trips | at most 3 cycles a read | 7, 9, 31 and 49 cycles for walks of 3, 4, 15 and 24 reads | `make test-top` (`walk_overhead`) |
| hit throughput with six walks in flight | one a cycle | 200 accepted in 200 cycles | `make test-top` (`hit_latency`) |
| walks saved by deduplication, 8-context workload | at least 40% fewer | 51% fewer (3,376 against 7,018) | `make dedup-compare` |
| slow-corner slack at 320 MHz, before placement | 0 ps or more | +1,002 ps | `make synth` |
| cells, full size | layout limit 40,000 | 107,171 | `make synth` |

The synthesis figures are for the full-size default build before the walk
caches, at the ASAP7 slow corner (SS, 0.63 V, 100 C) with wire loads ignored.

## Known issues

- The walk caches (the 64-entry G-stage TLB and the 32-entry VS-stage
  non-leaf cache) are not built yet, so every walk starts at the root and the
  walker overhead for a one-read walk is not measured.
- Address fences are not exact yet: every fence retires the slots it covers,
  so an address fence drops all of their cached translations.
- The full-size design is over the 40,000-cell layout limit, and no reduced
  size for layout has been synthesized yet.
- Coverage, formal proofs and the Spike cross-check of the reference model
  are not in CI yet.
- The bound checkers can fire at the first clock edge if `rst_n` is low from
  time zero with no falling edge, because the flops start from random values
  before the first reset edge. The testbench drops `rst_n` at 1 ns.
