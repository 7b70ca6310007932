#!/usr/bin/env python3
"""Spike cross-check: program data from the model dump, then the run and the comparison."""

import argparse
import subprocess
import sys

# page numbers, TABLE_BASE as in vt_spike.ld and vt_spike_image.sv
TABLE_BASE = 0x80100
MEMORY_END = 0x100000

HOW_S, HOW_VS, HOW_HLV = 0, 1, 2
HOW_NAMES = ("S", "VS", "HLV")
EXPECT_CODES = {"OK": 0, "PF": 1, "GPF": 2}

CAUSE_ECALL_S = 9
CAUSE_ECALL_VS = 10
CAUSE_LOAD_PAGE_FAULT = 13
CAUSE_LOAD_GUEST_PAGE_FAULT = 21

RESULT_FIELDS = ("value", "scause", "htval", "stval", "mcause", "mtval")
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
                    "status": fields[3],
                    "ppn": int(fields[4], 16),
                    "gpa": int(fields[5], 16),
                    "implicit": int(fields[6]),
                })
            elif fields[0] == "tables":
                tables = (int(fields[1], 16), int(fields[2], 16))
    if tables is None:
        sys.exit(f"{path}: no tables line")
    if tables[0] != TABLE_BASE:
        sys.exit(f"{path}: tables start at page {tables[0]:x}, not at {TABLE_BASE:x}")
    return contexts, words, cases, tables


def expected_value(case):
    if case["status"] == "OK":
        return case["ppn"]
    if case["status"] == "GPF":
        # htval holds the faulting guest-physical address with its page
        # offset, except for an implicit PTE read, where it is the PTE address
        if case["implicit"]:
            return case["gpa"] >> 2
        return (case["gpa"] | (case["va"] & 0xFFF)) >> 2
    return 0


def expand(contexts, cases):
    """A V=1 case runs twice, as a VS-mode load and as an HLV.D from HS mode."""
    runs = []
    for case in cases:
        if case["status"] not in EXPECT_CODES:
            sys.exit(f"case at {case['va']:x}: no Spike check for status {case['status']}")
        context = contexts[case["context"]]
        for how in ((HOW_VS, HOW_HLV) if context["v"] else (HOW_S,)):
            runs.append(dict(case, how=how, expect=expected_value(case), **context))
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
        lines.append(f"  # {index}: context {run['context']} {how} {run['status']}")
        values = (run["satp"], run["vsatp"], run["hgatp"], run["va"], run["how"],
                  EXPECT_CODES[run["status"]], run["expect"])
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
    ecall = CAUSE_ECALL_VS if run["how"] == HOW_VS and run["status"] == "OK" else CAUSE_ECALL_S
    if result["mcause"] != ecall:
        return False
    if run["status"] == "OK":
        return result["scause"] == 0 and result["value"] == run["expect"]
    if run["status"] == "PF":
        return (result["scause"] == CAUSE_LOAD_PAGE_FAULT and result["htval"] == 0
                and result["stval"] == run["va"])
    return (result["scause"] == CAUSE_LOAD_GUEST_PAGE_FAULT and result["htval"] == run["expect"]
            and result["stval"] == run["va"])


def describe(run, result):
    where = f"context {run['context']} {HOW_NAMES[run['how']]} va {run['va']:x}"
    if run["status"] == "OK":
        wanted = f"frame {run['expect']:x}"
    elif run["status"] == "GPF":
        wanted = f"guest-page fault, htval {run['expect']:x}"
    else:
        wanted = "page fault"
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
