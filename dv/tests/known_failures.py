#!/usr/bin/env python3
"""Decide whether a failed run is the known failure that its list names.

usage: known_failures.py <list> <build> <test> <seed> <log>
Exit 0 for a known failure, 1 otherwise, with the reason on stdout.
"""
import re
import sys

ENTRY = re.compile(r'^(\S+)\s+(\S+)\s+(\S+)\s+"((?:[^"\\]|\\.)+)"\s+(\S.*)$')
ERROR = re.compile(r"ERROR|%Error|%Fatal|FAILED|Assertion failed|watchdog")
# $fatal(1, ...) of the testbench's own verdict
OWN_EXIT = 1


def read(path):
    """{(build, test, seed): message pattern}, or a ValueError for a bad line."""
    entries = {}
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            if not line.strip() or line.startswith("#"):
                continue
            found = ENTRY.match(line.rstrip("\n"))
            if not found:
                raise ValueError(f"{path}:{number}: not <build> <test> <seed> \"<message>\" <reason>")
            build, test, seed, message, _ = found.groups()
            entries[(build, test, seed)] = re.compile(message.replace('\\"', '"'))
    return entries


def check(path, build, test, seed, log):
    """None for a known failure, else why the run is not one."""
    try:
        message = read(path).get((build, test, seed))
    except (OSError, ValueError, re.error) as problem:
        return f"known-failure list unreadable: {problem}"
    if message is None:
        return "not listed"
    try:
        with open(log + ".result", encoding="utf-8") as result:
            status = result.read().split()
        with open(log, encoding="utf-8", errors="replace") as text:
            lines = text.read().splitlines()
    except OSError as problem:
        return f"no result: {problem}"
    if status[1:2] != [str(OWN_EXIT)]:
        return f"exit {' '.join(status[1:]) or 'unknown'}, the test's own failure exits {OWN_EXIT}"

    # The test's own verdict: its error count, its $fatal and Verilator's $stop.
    name = re.escape(test)
    verdict = [rf"^TEST {name} FAILED with (\d+) errors$", rf"%Fatal: .*: TEST {name} FAILED$",
               r"^%Error: .*: Verilog \$stop$"]
    found = [[i for i, line in enumerate(lines) if re.search(pattern, line)] for pattern in verdict]
    if not all(found):
        return "the test did not reach its own verdict"
    own = {places[-1] for places in found}
    errors = [line for i, line in enumerate(lines) if i not in own and ERROR.search(line)]
    other = [line for line in errors if not message.search(line)]
    if other:
        return f"another error: {other[0][:200]}"
    counted = int(re.search(verdict[0], lines[found[0][-1]]).group(1))
    if len(errors) != counted:
        return f"{len(errors)} expected error lines for {counted} errors counted"
    return None


def main():
    if len(sys.argv) != 6:
        sys.exit(__doc__)
    why = check(*sys.argv[1:])
    if why:
        print(why)
    return 0 if why is None else 1


if __name__ == "__main__":
    sys.exit(main())
