#!/usr/bin/env python3
"""Spike cross-check: program data from the model dump, then the run and the comparison."""

import argparse
import subprocess
import sys

# page numbers, TABLE_BASE as in vt_spike.ld and vt_spike_image.sv
TABLE_BASE = 0x80100
MEMORY_END = 0x100000

# access kinds as in vt_spike_image.sv
LOAD, STORE, FETCH, HLVX, AMO = 0, 1, 2, 3, 4
KIND_NAMES = ("load", "store", "fetch", "hlvx", "amo")

# Mode the access runs in, numbered as in vt_spike.c. HS runs the hypervisor
# load or store with hstatus.SPVP set, and HU the same with SPVP clear.
HOW_S, HOW_VS, HOW_HS, HOW_U, HOW_VU, HOW_HU = 0, 1, 2, 3, 4, 5
HOW_NAMES = ("S", "VS", "HS", "U", "VU", "HU")

# probe entries of vt_spike_entry.S, in the order of vt_probes in vt_spike.c
PROBES = {
    (HOW_S, LOAD): 0, (HOW_S, STORE): 1, (HOW_S, FETCH): 2, (HOW_S, AMO): 6,
    (HOW_VS, LOAD): 0, (HOW_VS, STORE): 1, (HOW_VS, FETCH): 2, (HOW_VS, AMO): 6,
    (HOW_HS, LOAD): 3, (HOW_HS, STORE): 4, (HOW_HS, HLVX): 5,
    (HOW_U, LOAD): 7, (HOW_U, STORE): 8, (HOW_U, FETCH): 9, (HOW_U, AMO): 10,
    (HOW_VU, LOAD): 7, (HOW_VU, STORE): 8, (HOW_VU, FETCH): 9, (HOW_VU, AMO): 10,
    (HOW_HU, LOAD): 3, (HOW_HU, STORE): 4, (HOW_HU, HLVX): 5,
}
PROBE_NAMES = ("ld", "sd", "jr", "hlv.d", "hsv.d", "hlvx.wu", "amoswap.d",
               "ld", "sd", "jr", "amoswap.d")

# case status bits, then the sstatus and vsstatus bits they set
S_SUM, S_MXR, VS_SUM, VS_MXR, USER = 1, 2, 4, 8, 16
STATUS_SUM = 1 << 18
STATUS_MXR = 1 << 19

CAUSE_ECALL_U = 8
CAUSE_ECALL_S = 9
CAUSE_ECALL_VS = 10
ACCESS_FAULT = {LOAD: 5, HLVX: 5, STORE: 7, AMO: 7, FETCH: 1}
PAGE_FAULT = {LOAD: 13, HLVX: 13, STORE: 15, AMO: 15, FETCH: 12}
GUEST_PAGE_FAULT = {LOAD: 21, HLVX: 21, STORE: 23, AMO: 23, FETCH: 20}

# Every word of a data frame holds "lui a0, frame" and "ecall", so a load
# reads the frame number and a fetch returns it in a0. The value that the
# store probe writes is the same as in vt_spike_entry.S.
STORE_MARK = 0x5A5A5A5AA5A5A5A5


def frame_word(frame):
    return (0x00000073 << 32) | (frame << 12) | 0x537


RESULT_FIELDS = ("value", "scause", "htval", "stval", "mcause", "mtval", "changed")
CHECKED_FIELDS = ("value", "scause", "htval", "stval", "mcause", "changed")
SPIKE_TIMEOUT = 60


def read_dump(path):
    contexts = {}
    words = []
    cases = []
    tables = None
    with open(path) as dump:
        for text in dump:
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "mem":
                words.append((int(fields[1], 16), int(fields[2], 16)))
            elif fields[0] == "ctx":
                contexts[int(fields[1])] = {
                    "v": int(fields[2]),
                    "satp": int(fields[3], 16),
                    "vsatp": int(fields[4], 16),
                    "hgatp": int(fields[5], 16),
                }
            elif fields[0] == "case":
                cases.append({
                    "context": int(fields[1]),
                    "va": int(fields[2], 16),
                    "kind": int(fields[3]),
                    "bits": int(fields[4], 16),
                    "status": fields[5],
                    "ppn": int(fields[6], 16),
                    "gpa": int(fields[7], 16),
                    "implicit": int(fields[8]),
                })
            elif fields[0] == "tables":
                tables = (int(fields[1], 16), int(fields[2], 16))
    if tables is None:
        sys.exit(f"{path}: no tables line")
    if tables[0] != TABLE_BASE:
        sys.exit(f"{path}: tables start at page {tables[0]:x}, not at {TABLE_BASE:x}")
    return contexts, words, cases, tables


def expected(run):
    """The result record the program must see, field by field."""
    kind = run["kind"]
    result = dict.fromkeys(CHECKED_FIELDS, 0)
    result["mcause"] = CAUSE_ECALL_S
    if run["status"] == "OK":
        ppn = run["ppn"]
        if kind in (STORE, AMO):
            result["value"] = STORE_MARK
            result["changed"] = 1
        elif kind == FETCH:
            result["value"] = (ppn << 12) | (0xFFFFFFFF00000000 if ppn & 0x80000 else 0)
        elif kind == HLVX:
            result["value"] = frame_word(ppn) & 0xFFFFFFFF
        else:
            result["value"] = frame_word(ppn)
        if run["how"] == HOW_VS:
            result["mcause"] = CAUSE_ECALL_VS
        elif run["how"] in (HOW_U, HOW_VU):
            result["mcause"] = CAUSE_ECALL_U
        return result
    result["stval"] = run["va"]
    if run["status"] == "AF":
        result["scause"] = ACCESS_FAULT[kind]
        return result
    if run["status"] == "PF":
        result["scause"] = PAGE_FAULT[kind]
        return result
    result["scause"] = GUEST_PAGE_FAULT[kind]
    # htval holds the faulting guest-physical address with its page offset,
    # except for an implicit PTE read, where it is the PTE address
    if run["implicit"]:
        result["htval"] = run["gpa"] >> 2
    else:
        result["htval"] = (run["gpa"] | (run["va"] & 0xFFF)) >> 2
    return result


def ways(kind, virtual, user):
    """Modes that run a case: a V=1 load or store runs twice, directly and as HLV.D or HSV.D."""
    direct, hyper = (HOW_VU, HOW_HU) if user else (HOW_VS, HOW_HS)
    if not virtual:
        return () if kind == HLVX else ((HOW_U,) if user else (HOW_S,))
    if kind == HLVX:
        return (hyper,)
    if kind in (FETCH, AMO):
        return (direct,)
    return (direct, hyper)


def expand(contexts, cases):
    runs = []
    for case in cases:
        where = f"case {KIND_NAMES[case['kind']]} at {case['va']:x}"
        if case["status"] not in ("OK", "PF", "GPF", "AF"):
            sys.exit(f"{where}: no Spike check for status {case['status']}")
        if case["va"] & 7:
            sys.exit(f"{where}: the address must be 8-byte aligned")
        context = contexts[case["context"]]
        hows = ways(case["kind"], context["v"], case["bits"] & USER)
        if not hows:
            sys.exit(f"{where}: HLVX needs a V=1 context")
        for how in hows:
            run = dict(case, how=how, probe=PROBES[(how, case["kind"])], **context)
            run["expect"] = expected(run)
            run["check_pa"] = 0
            if case["kind"] in (STORE, AMO) and case["status"] == "OK":
                run["check_pa"] = (case["ppn"] << 12) | (case["va"] & 0xFF8)
            bits = case["bits"]
            run["sstatus"] = (STATUS_SUM if bits & S_SUM else 0) | (STATUS_MXR if bits & S_MXR else 0)
            run["vsstatus"] = (STATUS_SUM if bits & VS_SUM else 0) | (STATUS_MXR if bits & VS_MXR else 0)
            runs.append(run)
    return runs


def write_program_data(path, words, tables, runs):
    first, end = tables
    frames = sorted({run["ppn"] for run in runs if run["status"] == "OK"})

    for address, _ in words:
        if not first <= address >> 12 < end:
            sys.exit(f"PTE word at {address:x} lies outside the table pages {first:x}..{end - 1:x}")
    for frame in frames:
        if not end <= frame < MEMORY_END:
            sys.exit(f"data frame {frame:x} overlaps the program or tables, or lies outside memory")

    lines = ["# generated from the reference-model dump", "", '  .section .vt_tables, "aw"']
    for address, value in sorted(words):
        lines.append(f"  .org 0x{address - (first << 12):x}")
        lines.append(f"  .dword 0x{value:016x}")
    lines.append(f"  .org 0x{(end - first) << 12:x}")

    lines += ["", "  .section .rodata", "  .balign 8", "  .globl vt_cases", "vt_cases:"]
    for index, run in enumerate(runs):
        how = HOW_NAMES[run["how"]]
        probe = PROBE_NAMES[run["probe"]]
        lines.append(f"  # {index}: context {run['context']} {how} {probe} {run['status']}")
        values = (run["satp"], run["vsatp"], run["hgatp"], run["va"], run["how"], run["probe"],
                  run["sstatus"], run["vsstatus"], run["check_pa"])
        values += tuple(run["expect"][name] for name in CHECKED_FIELDS)
        lines.append("  .dword " + ", ".join(f"0x{value:x}" for value in values))
    lines += ["  .globl vt_case_count", "vt_case_count:", f"  .dword {len(runs)}"]

    lines += ["  .globl vt_frames", "vt_frames:"]
    lines += [f"  .dword 0x{frame:x}" for frame in frames]
    lines += ["  .globl vt_frame_count", "vt_frame_count:", f"  .dword {len(frames)}"]

    lines += ["", "  .bss", "  .balign 8", "  .globl vt_results", "vt_results:",
              f"  .zero {len(runs) * 8 * len(RESULT_FIELDS)}", ""]
    with open(path, "w") as out:
        out.write("\n".join(lines))


def passed(run, result):
    return all(result[name] == run["expect"][name] for name in CHECKED_FIELDS)


def describe(run, result):
    bits = "".join(name for bit, name in ((S_SUM, " SUM"), (S_MXR, " MXR"), (VS_SUM, " vsSUM"),
                                          (VS_MXR, " vsMXR")) if run["bits"] & bit)
    where = (f"context {run['context']} {HOW_NAMES[run['how']]} {PROBE_NAMES[run['probe']]}{bits}"
             f" va {run['va']:x} model {run['status']}")
    wanted = " ".join(f"{name} {run['expect'][name]:x}" for name in CHECKED_FIELDS)
    if result is None:
        return f"{where}: expected {wanted}, no result"
    got = " ".join(f"{name} {result[name]:x}" for name in RESULT_FIELDS)
    return f"{where}: expected {wanted}, got {got}"


def run_spike(spike, elf, runs):
    try:
        done = subprocess.run([spike, "--isa=rv64gch", "-m0x80000000:0x80000000", elf],
                              capture_output=True, text=True, timeout=SPIKE_TIMEOUT)
    except subprocess.TimeoutExpired:
        print(f"spike: no exit within {SPIKE_TIMEOUT} s")
        return None, {}
    if done.stderr:
        sys.stdout.write(done.stderr)
    results = {}
    for text in done.stdout.splitlines():
        fields = text.split()
        if len(fields) == 2 + len(RESULT_FIELDS) and fields[0] == "result":
            values = [int(field, 16) for field in fields[2:]]
            results[int(fields[1], 16)] = dict(zip(RESULT_FIELDS, values))
    return done.returncode, results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    program = commands.add_parser("program", help="write the tables and case list as assembly")
    program.add_argument("dump")
    program.add_argument("output")
    check = commands.add_parser("check", help="run the program on Spike and compare")
    check.add_argument("dump")
    check.add_argument("--spike", required=True)
    check.add_argument("--elf", required=True)
    check.add_argument("--verbose", action="store_true")
    arguments = parser.parse_args()

    contexts, words, cases, tables = read_dump(arguments.dump)
    runs = expand(contexts, cases)

    if arguments.command == "program":
        write_program_data(arguments.output, words, tables, runs)
        return 0

    exit_code, results = run_spike(arguments.spike, arguments.elf, runs)
    failed = 0
    for index, run in enumerate(runs):
        result = results.get(index)
        ok = result is not None and passed(run, result)
        if not ok:
            failed += 1
        if not ok or arguments.verbose:
            print(("pass " if ok else "FAIL ") + describe(run, result))

    # The program counts its own failures into the HTIF exit code, and the
    # two counts must agree.
    code = 0
    if exit_code != failed:
        print(f"spike: exit code {exit_code}, but {failed} runs failed here")
        code = 1
    print(f"spike: {len(runs) - failed} passed, {failed} failed")
    return 1 if failed else code


if __name__ == "__main__":
    sys.exit(main())
