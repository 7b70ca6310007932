#!/usr/bin/env python3
"""Per-file line and branch figures of the merged coverage data, and the test plan cover points."""

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests"))
import known_failures

problems = []


def problem(text):
    problems.append(text)
    print(f"coverage: {text}", file=sys.stderr)


# Data file records

RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    header = None
    points = []
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1:
                header = text
                continue
            match = RECORD.match(text)
            if not match:
                problem(f"{path}:{number}: unreadable record")
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if not {"f", "l", "t", "page"} <= set(fields):
                problem(f"{path}:{number}: record without file, line, type or page")
                continue
            fields["count"] = int(match.group(2))
            fields["text"] = text
            points.append(fields)
    if header is None or not header.startswith("# SystemC::Coverage"):
        problem(f"{path}: not a coverage data file")
    return header, points


PARAMETERIZED = re.compile("(\x01page\x02[^\x01]*?)__[^\x01']*")


def merge_builds(tool, files, merged):
    # Verilator names a module built with other parameters vt_arr__D0 and so
    # on, and files its points under that name. We put them back under the
    # plain module name so that a point counts as covered when any build
    # reaches it, and let verilator_coverage add up the copies.
    with tempfile.NamedTemporaryFile("w", suffix=".dat", encoding="latin-1") as union:
        for path in files:
            header, points = read_points(path)
            if header is None:
                continue
            if union.tell() == 0:
                union.write(header + "\n")
            for point in points:
                union.write(PARAMETERIZED.sub(r"\1", point["text"], count=1) + "\n")
        union.flush()
        run = subprocess.run([tool, "--write", merged, union.name], capture_output=True, text=True, check=False)
    if run.returncode != 0:
        problem(f"{tool} --write failed: {run.stderr.strip()}")


# Figures from verilator_coverage itself

SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)")


def tool_summary(tool, header, points):
    with tempfile.NamedTemporaryFile("w", suffix=".dat", encoding="latin-1") as part:
        part.write(header + "\n")
        for point in points:
            part.write(point["text"] + "\n")
        part.flush()
        run = subprocess.run([tool, "--report", "summary", part.name],
                             capture_output=True,
                             text=True,
                             check=False)
    if run.returncode != 0:
        problem(f"{tool} --report failed: {run.stderr.strip()}")
        return {}
    figures = {}
    for text in run.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(figures) != {"line", "branch"}:
        problem(f"{tool} --report gave no line and branch figures")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


# Exclusions

ARMS = {"*", "block", "if", "else", "elsif", "case", "cond_then", "cond_else"}


def read_exclusions(path, root):
    """Each entry is a line "<file> <arm> <source line>" and an indented reason below it."""
    entries = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            if not text.strip() or text.startswith("#"):
                continue
            if text[0].isspace():
                if not entries:
                    problem(f"{path}:{number}: reason without an entry")
                else:
                    entries[-1]["reason"] = (entries[-1]["reason"] + " " + text.strip()).strip()
                continue
            parts = text.split(None, 2)
            if len(parts) != 3 or parts[1] not in ARMS:
                problem(f"{path}:{number}: expected <file> <arm> <source line>")
                continue
            entries.append({"at": f"{path}:{number}", "file": parts[0], "arm": parts[1],
                            "source": parts[2].strip(), "reason": ""})
    for entry in entries:
        if not entry["reason"]:
            problem(f"{entry['at']}: exclusion without a reason")
        try:
            with open(os.path.join(root, "rtl", entry["file"]), encoding="utf-8") as design:
                lines = [text.strip() for text in design]
        except OSError:
            problem(f"{entry['at']}: rtl/{entry['file']} not found")
            continue
        found = [number for number, text in enumerate(lines, 1) if text == entry["source"]]
        if len(found) != 1:
            problem(f"{entry['at']}: source line found {len(found)} times in rtl/{entry['file']}")
            continue
        entry["line"] = found[0]
    return [entry for entry in entries if "line" in entry]


def excluded(entry, name, point):
    return (entry["file"] == name and entry["line"] == int(point["l"]) and
            entry["arm"] in ("*", point.get("o")))


# Cover points of the test plan

def expected_runs(build, listing, variants, tests):
    """(variant, test, seed) of every run of the list in the given builds."""
    runs = []
    with open(listing, encoding="utf-8") as text:
        for line in text:
            fields = line.split()
            if not fields or fields[0].startswith("#") or len(fields) < 4:
                continue
            name, seeds, builds = fields[0], fields[1].split(","), fields[2].split(",")
            if tests and name not in tests:
                continue
            for variant in variants:
                if variant in builds:
                    runs += [(variant, name, seed) for seed in seeds]
    return runs


def stale_runs(build, runs, binary_name="Vtb_top"):
    """Runs without a result as new as their build, or passed without data.

    A run that stops on an error writes no data, and its result stands."""
    missing = []
    for variant, name, seed in runs:
        binary = os.path.join(build, variant, binary_name)
        result = os.path.join(build, "logs", variant, f"{name}_{seed}.log.result")
        data = os.path.join(build, "data", variant, f"{name}_{seed}.dat")
        if not os.path.exists(binary) or not os.path.exists(result):
            missing.append(f"{variant}/{name}_{seed}")
            continue
        with open(result, encoding="utf-8") as text:
            passed = text.read().strip() == "PASS"
        newest = data if passed else result
        if not os.path.exists(newest) or os.path.getmtime(newest) < os.path.getmtime(binary):
            missing.append(f"{variant}/{name}_{seed}")
    return missing


def unknown_failures(build, runs, known_list):
    """Failed runs that are not the known failure that their list names."""
    failed = []
    for run in runs:
        if run["passed"]:
            continue
        variant, name = run["run"].split("/")
        test, seed = name.rsplit("_", 1)
        log = os.path.join(build, "logs", variant, f"{name}.log")
        if known_failures.check(known_list, variant, test, seed, log) is not None:
            failed.append(run["run"])
    return failed


def read_summaries(build, expected):
    runs = []
    for variant, test, seed in expected:
        log = os.path.join(build, "logs", variant, f"{test}_{seed}.log")
        name = f"{test}_{seed}"
        try:
            with open(log, encoding="utf-8", errors="replace") as text:
                body = text.read()
        except OSError:
            body = ""
        try:
            with open(log + ".result", encoding="utf-8") as result:
                passed = result.read().strip() == "PASS"
        except OSError:
            passed = False
        run = {"run": f"{variant}/{name}", "test": test, "passed": passed, "printed": False}
        runs.append(run)
        patterns = {
            "events": r"events: hit (\d+) miss (\d+) walk (\d+) pte (\d+) merge (\d+) alloc (\d+) "
                      r"fence (\d+) sweep (\d+) retry (\d+)/(\d+)/(\d+)/(\d+)",
            "core": r"core: (\d+) fences, max ack latency (\d+), (\d+) resets",
            "axi": r"axi: (\d+) reads, (\d+) errors sent, (\d+) protocol errors, (\d+) most outstanding",
            "l1": r"max hit latency \d+ \((\d+)/(\d+)/(\d+) at 3/4/5\)",
            "old": r"(\d+) old translations",
            "lanes": r"fe checker: (\d+) check-cycle answers beside marks, (\d+) marks after a walk answer, "
                     r"(\d+) due answers ahead of a finishing walk, (\d+) finishing walks ahead of due answers, "
                     r"(\d+) ready waiters passed by a finishing walk, (\d+) due answers beside marks, "
                     r"(\d+) stale entries ahead of waiters, (\d+) smaller counts ahead of older ready waiters, "
                     r"(\d+) finishing walks passed by a smaller count, (\d+) merges with a spare, "
                     r"(\d+) debts at a finish, (\d+) cycles with two drops or more",
        }
        for key, pattern in patterns.items():
            found = re.findall(pattern, body)
            if not found:
                if passed:
                    problem(f"{log}: no '{key}' line in the summary")
                break
            values = [[int(v) for v in (item if isinstance(item, tuple) else (item,))] for item in found]
            run[key] = [sum(column) for column in zip(*values)] if key == "l1" else values[-1]
        else:
            run["printed"] = True
    return runs


# Seen in the summary, by cover point as the plan names it: a label and a
# figure per run. A point is hit when some run has a non-zero figure, and for
# the acknowledge latency we also give the largest figure.
PRINTED = {
    "AF from SLVERR and from DECERR": [("errors sent", lambda r: r["axi"][1])],
    "merged miss": [("misses beyond walk starts", lambda r: max(r["events"][1] - r["events"][2], 0))],
    "dedup merge": [("event 4", lambda r: r["events"][4])],
    "RETRY on each lane of each port": [
        ("event 8, I hit lane", lambda r: r["events"][8]),
        ("event 9, I walk lane", lambda r: r["events"][9]),
        ("event 10, D hit lane", lambda r: r["events"][10]),
        ("event 11, D walk lane", lambda r: r["events"][11]),
    ],
    "sweep pass": [("event 7", lambda r: r["events"][7])],
    "fence of every type and form": [("event 6", lambda r: r["events"][6])],
    "fence acknowledge at its largest": [("ack latency", lambda r: r["core"][1])],
    "hit latency of 4 and 5 cycles": [
        ("4 cycles", lambda r: r["l1"][1]),
        ("5 cycles", lambda r: r["l1"][2]),
    ],
    "six reads outstanding": [("6 outstanding", lambda r: r["axi"][3] if r["axi"][3] >= 6 else 0)],
    "old translation accepted before a fence": [("old translations accepted", lambda r: r["old"][0])],
    "walk answered in its check cycle beside a fence's marks": [
        ("check-cycle answers beside marks", lambda r: r["lanes"][0])],
    "mark answered after a walk answer from P+6": [("marks after a walk answer", lambda r: r["lanes"][1])],
    "entry with count zero answered ahead of the first waiter of a walk that finishes": [
        ("due answers ahead of a finishing walk", lambda r: r["lanes"][2])],
    "first waiter of a walk that finishes answered ahead of younger entries with count zero": [
        ("finishing walks ahead of due answers", lambda r: r["lanes"][3])],
    "ready waiter with a count above zero passed by a walk that finishes": [
        ("ready waiters passed by a finishing walk", lambda r: r["lanes"][4])],
    "waiter with count zero and a clear spent flag answered while a mark is left": [
        ("due answers beside marks", lambda r: r["lanes"][5])],
    "stale entry answered by its count ahead of a waiter": [
        ("stale entries ahead of waiters", lambda r: r["lanes"][6])],
    "younger entry with a smaller count answered ahead of an older ready waiter": [
        ("smaller counts ahead of older ready waiters", lambda r: r["lanes"][7])],
    "first waiter of a walk that finishes passed by a smaller count": [
        ("finishing walks passed by a smaller count", lambda r: r["lanes"][8])],
    "merge onto a walk with a spare": [("merges with a spare", lambda r: r["lanes"][9])],
    "queued request whose debt is converted at its walk's finish": [
        ("debts at a finish", lambda r: r["lanes"][10])],
    "two walks or more dropped in one cycle": [
        ("cycles with two drops or more", lambda r: r["lanes"][11])],
}


def plan_cover_points(plan):
    with open(plan, encoding="utf-8") as text:
        body = text.read()
    section = body.split("\nCover points\n", 1)
    if len(section) != 2:
        problem(f"{plan}: no Cover points section")
        return []
    # The section ends at the next heading of its level, where the parts of
    # the shootdown agent begin.
    cover = section[1].split("\n", 1)[1]
    end = re.search(r"\n[^\n]+\n-{3,}\n", cover)
    cover = cover[: end.start()] if end else cover
    rows = re.findall(r"^   \* - (.+?)\n     - (.+?)\n     - (.+?)\n", cover, re.M | re.S)
    points = []
    for name, _, tests in rows[1:]:
        points.append((" ".join(name.split()), re.findall(r"``([^`]+)``", tests)))
    if not points:
        problem(f"{plan}: no cover point rows")
    return points


def cover_points(plan, runs, out):
    missed = 0
    for name, tests in plan_cover_points(plan):
        named = [r for r in runs if any(fnmatch.fnmatch(r["test"], t) for t in tests)]
        if name not in PRINTED:
            state = "passed" if named and all(r["passed"] for r in named) else "NOT RUN" if not named else "FAILED"
            out(f"  {name}: checked inside {', '.join(tests)} ({state})")
            if state != "passed":
                missed += 1
            continue
        for label, figure in PRINTED[name]:
            seen = [(int(figure(r)), r["run"]) for r in runs if r["printed"] and figure(r) > 0]
            if not seen:
                out(f"  {name}, {label}: MISSED")
                missed += 1
                continue
            largest = max(seen)
            out(f"  {name}, {label}: {len(seen)} runs, largest {largest[0]} in {largest[1]}")
    return missed


# Cover points of the shootdown agent

COUNTER = re.compile(r"^\s*cover:(.*)$", re.M)


def read_agent_runs(build, expected):
    """Result and cover-line counters of every agent run."""
    runs = []
    for variant, test, seed in expected:
        log = os.path.join(build, "logs", variant, f"{test}_{seed}.log")
        try:
            with open(log, encoding="utf-8", errors="replace") as text:
                body = text.read()
        except OSError:
            body = ""
        try:
            with open(log + ".result", encoding="utf-8") as result:
                passed = result.read().strip() == "PASS"
        except OSError:
            passed = False
        counters = {}
        lines = COUNTER.findall(body)
        for item in (lines[-1].split() if lines else []):
            key, _, value = item.partition("=")
            if value.isdigit():
                counters[key] = int(value)
        if passed and not lines:
            problem(f"{log}: no 'cover:' line in the summary")
        runs.append({"run": f"{variant}/{test}_{seed}", "test": test, "passed": passed, "counters": counters})
    return runs


def agent_cover_points(plan):
    """(point, counters, tests) of the table under the heading Agent cover points."""
    with open(plan, encoding="utf-8") as text:
        body = text.read()
    section = body.split("\nAgent cover points\n", 1)
    if len(section) != 2:
        problem(f"{plan}: no Agent cover points section")
        return []
    table = section[1].split("\n", 1)[1]
    end = re.search(r"\n[^\n]+\n[-~=^]{3,}\n", table)
    table = table[: end.start()] if end else table
    rows = re.findall(r"^   \* - (.+?)\n     - (.+?)\n     - (.+?)\n", table + "\n", re.M | re.S)
    points = []
    for name, seen, tests in rows[1:]:
        counters = re.findall(r"``([^`]+)``", seen)
        names = re.findall(r"``([^`]+)``", tests)
        if not counters or not names:
            problem(f"{plan}: agent cover point '{' '.join(name.split())}' names no counter or no test")
            continue
        points.append((" ".join(name.replace("``", "").split()), counters, names))
    if not points:
        problem(f"{plan}: no agent cover point rows")
    return points


def agent_cover(plan, runs, out):
    """A point is seen when every test it names has a passed run with each of its counters above zero."""
    missed = 0
    for name, counters, tests in agent_cover_points(plan):
        for test in tests:
            named = [r for r in runs if fnmatch.fnmatch(r["test"], test)]
            shown = [r for r in named if all(r["counters"].get(c, 0) > 0 for c in counters)]
            good = [r for r in shown if r["passed"]]
            if good:
                best = max(good, key=lambda r: min(r["counters"][c] for c in counters))
                figures = " ".join(f"{c}={best['counters'][c]}" for c in counters)
                out(f"  {name}, {test}: {len(good)} runs, {figures} in {best['run']}")
                continue
            state = "NOT RUN" if not named else "only in failed runs" if shown else "MISSED"
            out(f"  {name}, {test}: {state}")
            missed += 1
    return missed


# Figures of one part

def measure(args, name, files, merged, annotate, selected, exclusions, out):
    """Merge the data of one part, print its per-file table, exclusions and uncovered points."""
    if not files:
        problem(f"{name}: no data files")
    merge_builds(args.tool, files, merged)
    header, points = read_points(merged) if os.path.exists(merged) else (None, [])
    subprocess.run([args.tool, "--annotate", os.path.abspath(annotate), "--annotate-min", "1",
                    os.path.abspath(merged)],
                   capture_output=True,
                   cwd=args.root,
                   check=False)
    rtl_dir = os.path.realpath(os.path.join(args.root, "rtl"))
    by_file = {}
    for point in points:
        path = os.path.realpath(os.path.join(args.root, point["f"]))
        base = os.path.basename(path)
        if os.path.dirname(path) == rtl_dir and selected(base):
            by_file.setdefault(base, []).append(point)
    for path in glob.glob(os.path.join(rtl_dir, "vt_*.v")):
        if selected(os.path.basename(path)):
            by_file.setdefault(os.path.basename(path), [])
    if not any(by_file.values()):
        problem(f"{merged}: no points in the files of the {name}")

    # exclusions come out before the figures
    exclusions = [entry for entry in exclusions if selected(entry["file"])]
    for entry in exclusions:
        points_before = len(by_file.get(entry["file"], []))
        by_file[entry["file"]] = [p for p in by_file.get(entry["file"], []) if not excluded(entry, entry["file"], p)]
        entry["points"] = points_before - len(by_file[entry["file"]])
        if entry["points"] == 0:
            problem(f"{entry['at']}: no coverage point on line {entry['line']} of rtl/{entry['file']}")

    # per-file table
    out(f"{'file':<16}{'lines':>16}{'':>9}{'branches':>16}")
    part_points = []
    for base in sorted(by_file):
        if not by_file[base]:
            out(f"{base:<16}{'no points':>16}")
            continue
        figures = tool_summary(args.tool, header, by_file[base])
        part_points += by_file[base]
        if figures:
            (lh, lt), (bh, bt) = figures["line"], figures["branch"]
            out(f"{base:<16}{lh:>7}/{lt:<6}{percent(lh, lt):6.1f}%{bh:>9}/{bt:<6}{percent(bh, bt):6.1f}%")
    total = tool_summary(args.tool, header, part_points) if part_points else {}
    if total:
        (lh, lt), (bh, bt) = total["line"], total["branch"]
        out(f"{name:<16}{lh:>7}/{lt:<6}{percent(lh, lt):6.1f}%{bh:>9}/{bt:<6}{percent(bh, bt):6.1f}%")
    out()
    out(f"excluded points ({os.path.basename(args.exclude)})")
    for entry in exclusions:
        out(f"  {entry['file']}:{entry['line']} {entry['arm']}, {entry.get('points', 0)} point(s)")
        out(f"    {entry['reason']}")
    if not exclusions:
        out("  none")

    # uncovered points, with the source line they sit on
    out()
    out("uncovered points (line, kind, lines spanned)")
    for base in sorted(by_file):
        with open(os.path.join(args.root, "rtl", base), encoding="utf-8") as design:
            source = design.read().splitlines()
        seen = {}
        for point in by_file[base]:
            key = (int(point["l"]), point["t"], point.get("o", ""), point.get("S", ""))
            seen[key] = seen.get(key, 0) + point["count"]
        missed = sorted(key for key, count in seen.items() if count == 0)
        if not missed:
            continue
        out(f"  {base}")
        for line, kind, comment, span in missed:
            text = source[line - 1].strip() if line <= len(source) else ""
            out(f"    {line:>5} {kind} {comment:<9} {span:<9} {text[:70]}")
    return total


def data_files(build, expected):
    files = []
    for variant, test, seed in expected:
        data = os.path.join(build, "data", variant, f"{test}_{seed}.dat")
        if os.path.exists(data):
            files.append(data)
    return files


def below(name, total, minimum):
    failed = []
    if not total:
        return [f"{name}: no figures"]
    for kind in ("line", "branch"):
        hit, count = total[kind]
        if hit * 100 < minimum * count:
            failed.append(f"{name} {kind} coverage {percent(hit, count):.1f}% is below {minimum:g}%")
    return failed


def is_agent(name):
    return name.startswith("vt_sda")


# Report

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True, help="top-level build folder with data/ and logs/")
    parser.add_argument("--list", required=True, help="list of top-level runs")
    parser.add_argument("--variants", required=True)
    parser.add_argument("--tests", default="")
    parser.add_argument("--binary", default="Vtb_top", help="binary name of a build, for --check-runs")
    parser.add_argument("--check-runs", action="store_true", help="only list runs without current data")
    parser.add_argument("--merged")
    parser.add_argument("--annotate")
    parser.add_argument("--exclude")
    parser.add_argument("--plan")
    parser.add_argument("--known", default="")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--sda-build", help="agent build folder with data/ and logs/")
    parser.add_argument("--sda-list")
    parser.add_argument("--sda-variants", default="")
    parser.add_argument("--sda-tests", default="")
    parser.add_argument("--sda-merged")
    parser.add_argument("--sda-annotate")
    parser.add_argument("--sda-known", default="")
    parser.add_argument("--sda-min", type=float, default=90.0)
    parser.add_argument("--out")
    parser.add_argument("--tool", default=os.environ.get("VERILATOR_COVERAGE", "verilator_coverage"))
    args = parser.parse_args()

    expected = expected_runs(args.build, args.list, args.variants.split(), args.tests.split())
    stale = stale_runs(args.build, expected, args.binary)
    if args.check_runs:
        for run in stale:
            print(run)
        return 1 if stale or not expected else 0
    if not all((args.merged, args.annotate, args.exclude, args.plan, args.out)):
        parser.error("--merged, --annotate, --exclude, --plan and --out are needed for the report")
    agent = args.sda_build is not None
    if agent and not all((args.sda_list, args.sda_variants, args.sda_merged, args.sda_annotate)):
        parser.error("--sda-list, --sda-variants, --sda-merged and --sda-annotate are needed with --sda-build")

    lines = []

    def out(text=""):
        lines.append(text)
        print(text)

    # Every run of the list must have left current data, and a failed run
    # fails the target unless it is a known failure.
    if not expected:
        problem(f"{args.list}: no runs for the builds {args.variants}")
    for run in stale:
        problem(f"{run}: no result or no data newer than its build")
    exclusions = read_exclusions(args.exclude, args.root)
    total = measure(args, "rtl/vt_*.v", data_files(args.build, expected), args.merged, args.annotate,
                    lambda base: fnmatch.fnmatch(base, "vt_*.v") and not is_agent(base), exclusions, out)

    # cover points
    out()
    out("test plan cover points")
    runs = read_summaries(args.build, expected)
    missed = cover_points(args.plan, runs, out)
    failed_runs = unknown_failures(args.build, runs, args.known)
    out()
    out(f"runs: {len(runs)} read, {sum(r['passed'] for r in runs)} passed, "
        f"{len(runs) - sum(r['passed'] for r in runs) - len(failed_runs)} known failures, {len(failed_runs)} failed")

    # the shootdown agent, a part of its own with its own minimum
    failed = below("rtl/vt_*.v", total, args.min)
    if missed:
        failed.append(f"{missed} cover points missed or not passed")
    if failed_runs:
        failed.append(f"failed runs: {' '.join(failed_runs)}")
    if agent:
        sda_expected = expected_runs(args.sda_build, args.sda_list, args.sda_variants.split(), args.sda_tests.split())
        if not sda_expected:
            problem(f"{args.sda_list}: no runs for the builds {args.sda_variants}")
        for run in stale_runs(args.sda_build, sda_expected, "Vtb_sda"):
            problem(f"sda {run}: no result or no data newer than its build")
        out()
        out("shootdown agent")
        sda_total = measure(args, "rtl/vt_sda*.v", data_files(args.sda_build, sda_expected), args.sda_merged,
                            args.sda_annotate, lambda base: fnmatch.fnmatch(base, "vt_sda*.v"), exclusions, out)
        out()
        out("agent cover points")
        sda_runs = read_agent_runs(args.sda_build, sda_expected)
        sda_missed = agent_cover(args.plan, sda_runs, out)
        sda_failed = unknown_failures(args.sda_build, sda_runs, args.sda_known)
        sda_passed = sum(r["passed"] for r in sda_runs)
        out()
        out(f"agent runs: {len(sda_runs)} read, {sda_passed} passed, "
            f"{len(sda_runs) - sda_passed - len(sda_failed)} known failures, {len(sda_failed)} failed")
        failed += below("rtl/vt_sda*.v", sda_total, args.sda_min)
        if sda_missed:
            failed.append(f"{sda_missed} agent cover points missed")
        if sda_failed:
            failed.append(f"failed agent runs: {' '.join(sda_failed)}")

    # verdict
    out()
    if problems:
        failed.append(f"{len(problems)} problems reading the inputs")
    for text in failed:
        out(f"coverage: {text}")
    out("coverage: " + ("FAILED" if failed else "PASSED"))

    with open(args.out, "w", encoding="utf-8") as report:
        report.write("\n".join(lines) + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
