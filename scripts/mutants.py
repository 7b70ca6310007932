#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants.tsv."""

import argparse
import concurrent.futures
import glob
import hashlib
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
SEED = "veldt-tlb mutants"
PER_CLASS = 15

HEADER = """\
# Veldt-TLB mutants
#
# Every row is a deliberate bug planted in one line of the RTL to check that
# the named test catches it. `make mutants` applies each row to a copy of the
# tree under build/mutants/<id>, never to the sources, and runs the row's test
# or eqy proof there.
# scripts/mutants.py draw appends rows and never rewrites one. A row is removed
# only when it no longer builds or its line is gone.
#
# The last column is the make goal that kills the row, or "eqy
# dv/formal/<id>.eqy" for a row whose equivalence make mutants proves with
# eqy, or "waived" for one of at most two rows waived by a line "# waived
# <id>: reason".
id\tunit\tfile\tline\told text\tnew text\ttest or proof
"""

# helper modules belong to the unit that instantiates them
UNIT_OF = {"perm": "rsp"}
TEST_OF = {"arr": "test-arr", "spa": "test-arr", "ptw": "test-ptw", "axi": "test-ptw",
           "gtlb": "test-ptw", "nlc": "test-ptw", "sda": "test-sda SDA_BUILDS=n8 SDA_TESTS=malformed"}

# last word of a signal name (after stage and register suffixes) that marks
# valid, ready, select or state logic
CONTROL_WORDS = {
    "vld", "valid", "rdy", "ready", "state", "sel", "grant", "lock", "busy",
    "stale", "kill", "retire", "done", "ack", "start", "pend", "free", "live",
    "hit", "miss", "en", "ptr", "cnt", "count", "rr", "epoch", "go", "fin",
    "match", "empty", "full"}
SUFFIXES = {"l0", "l1", "l2", "l3", "q", "d", "c", "all", "next"}
DECLARATION = re.compile(
    r"^((input|output|inout|wire|reg|logic|integer|genvar|localparam|parameter|"
    r"module|endmodule|function|endfunction|task|endtask|generate|endgenerate|"
    r"for|case|casez|endcase|begin|end|default)(?!\w)|[`.)]|else\s+begin)")
SIZED = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
BARE = re.compile(r"(?<![\w'.$])(\d+)(?![\w'])")
BINARY = re.compile(r" (&&|\|\||&|\|) ")


def is_control(name):
    words = [w for w in name.lower().split("_") if w]
    while words and words[-1] in SUFFIXES:
        words.pop()
    return bool(words) and words[-1] in CONTROL_WORDS


def unit_of(path):
    stem = os.path.basename(path)[len("vt_"):-len(".v")]
    first = stem.split("_")[0]
    return UNIT_OF.get(first, first)


def test_of(unit):
    return TEST_OF.get(unit, "test-top")


# table

def read_table():
    rows = []
    if not os.path.exists(TABLE):
        return rows
    with open(TABLE) as table:
        for text in table:
            text = text.rstrip("\n")
            if not text or text.startswith("#") or text.startswith("id\t"):
                continue
            fields = text.split("\t")
            if len(fields) != 7:
                sys.exit("mutants: bad row in dv/mutants.tsv: %s" % text)
            rows.append(dict(zip(
                ["id", "unit", "file", "line", "old", "new", "test"], fields)))
    return rows


# A row is killed by the make goal of its last column, or is equivalent to
# the design, with "eqy dv/formal/<id>.eqy" there and that proof run on the
# row like a test, or is waived, with "waived" there and a header line of
# the form "# waived m07: reason". A waived row is not run, and neither is
# an equivalent row without its own proof file, which fails the run.
WAIVER = re.compile(r"^#\s*waived\s+(m\d+)\s*:\s*(\S.*)$")
MAX_WAIVERS = 2


def proof_of(row):
    """The eqy file that an equivalent row names, or None."""
    words = row["test"].split()
    return words[1] if len(words) == 2 and words[0] == "eqy" else None


def is_killed_row(row):
    return proof_of(row) is None and row["test"] != "waived"


def read_waivers():
    waivers = {}
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            for text in table:
                match = WAIVER.match(text.strip())
                if match:
                    waivers[match.group(1)] = match.group(2)
    return waivers


# line scanning

def strip_comment(text, in_block):
    out = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        elif text.startswith("//", i):
            break
        else:
            out += text[i]
            i += 1
    return out, in_block


INPUT = re.compile(r"^\s*input\s+(?:wire\s+)?(?:\[[^\]]*\]\s*)?([\w\s,]+);", re.M)
INSTANCE = re.compile(r"^(vt_\w+)\s*(#\s*\(|\w+\s*\()")
CONNECTION = re.compile(r"^\.(\w+)\(\s*([A-Za-z_]\w*)\s*\)(,?)$")


def inputs_of(path, module):
    source = os.path.join(os.path.dirname(path), module + ".v")
    if not os.path.exists(source):
        return set()
    with open(source) as text:
        names = INPUT.findall(text.read())
    return {n.strip() for group in names for n in group.split(",") if n.strip()}


def scan_ports(path, lines):
    """Connections of instance inputs to a plain net, clocks aside."""
    module = None
    inputs = set()
    in_ports = False
    for number, raw in enumerate(lines, 1):
        code = raw.strip()
        header = INSTANCE.match(code)
        if header:
            module = header.group(1)
            inputs = inputs_of(path, module)
            in_ports = not header.group(2).startswith("#")
            continue
        if module is None:
            continue
        if re.match(r"^\)\s*\w+\s*\($", code):
            in_ports = True
            continue
        if code.startswith(");"):
            module = None
            in_ports = False
            continue
        match = CONNECTION.match(code)
        if in_ports and match and match.group(1) in inputs and match.group(1) != "clk":
            port = match.group(1)
            yield number, code, is_control(port) or port.startswith("rst")


def scan(path):
    """Yield (line number, text, is control) for every statement line and
    instance input."""
    with open(path) as source:
        lines = source.read().split("\n")
    for found in scan_ports(path, lines):
        yield found
    for found in scan_statements(lines):
        yield found


def scan_statements(lines):
    in_block = False
    depth = 0
    in_always = False
    single = False
    clocked = False
    statement = None
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comment(raw, in_block)
        code = code.strip()
        if not code:
            continue
        words = re.findall(r"\b(begin|end|case|casez|endcase)\b", code)
        opened = sum(1 for w in words if w in ("begin", "case", "casez"))
        closed = sum(1 for w in words if w in ("end", "endcase"))
        if code.startswith("always"):
            in_always = True
            single = opened == 0
            clocked = "posedge" in code or "negedge" in code
            depth = opened - closed
            continue
        if in_always and not single:
            depth += opened - closed
            if depth <= 0 and closed:
                in_always = False
                continue

        # continuation lines belong to the statement above
        lhs = re.match(r"^(assign\s+)?([A-Za-z_]\w*)\s*(\[[^\]]*\])?\s*(<=|=)", code)
        if statement is not None:
            name, assigned = statement
        elif lhs and (in_always or code.startswith("assign")):
            name, assigned = lhs.group(2), True
        else:
            name, assigned = None, False
        statement = (name, assigned) if (assigned and not code.endswith(";")) else None

        if in_always and single and code.endswith(";"):
            in_always = False
        if DECLARATION.match(code) and not code.startswith(("end else", "else")):
            continue
        condition = bool(re.match(r"^(end\s+)?(else\s+)?if\b", code)) or "?" in code
        control = (in_always and clocked) or condition or bool(
            name and is_control(name))
        if "//" in raw or "/*" in raw:
            continue
        if in_always or assigned or condition:
            yield number, raw.strip(), control


# operators, in a fixed order

def outside_brackets(code):
    inside = [False] * len(code)
    depth = 0
    for i, ch in enumerate(code):
        if ch == "[":
            depth += 1
        inside[i] = depth > 0
        if ch == "]":
            depth -= 1
    return inside


def op_eq(code, rng):
    spots = [m.start() for m in re.finditer(r"==", code)]
    if not spots:
        return None
    i = rng.choice(spots)
    return code[:i] + "!=" + code[i + 2:]


def op_and(code, rng):
    spots = [m.start() for m in re.finditer(r"&&", code)]
    if not spots:
        return None
    i = rng.choice(spots)
    return code[:i] + "||" + code[i + 2:]


def op_or(code, rng):
    spots = [m.start() for m in re.finditer(r"(?<![|])\|(?![|=])", code)]
    if not spots:
        return None
    i = rng.choice(spots)
    return code[:i] + "&" + code[i + 1:]


def op_plus(code, rng):
    spots = list(re.finditer(r"\+\s*(\d+'[bd]1|1)\b", code))
    if not spots:
        return None
    m = rng.choice(spots)
    return code[:m.start()] + "- " + m.group(1) + code[m.end():]


def op_invert(code, rng):
    m = re.search(r"\bif\s*\(", code)
    if m:
        start = m.end() - 1
        depth = 0
        for i in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[i], 0)
            if depth == 0:
                return code[:start] + "(!" + code[start:i + 1] + ")" + code[i + 1:]
        return None
    m = re.match(r"^(.*?(?:<=|=)\s*)([^?]+?)(\s*\?.*)$", code)
    if m and m.group(2).count("(") == m.group(2).count(")"):
        return m.group(1) + "!(" + m.group(2) + ")" + m.group(3)
    return None


def op_swap(code, rng):
    spots = [m.start() for m in re.finditer(r"1'b[01]", code)]
    if not spots:
        return None
    i = rng.choice(spots)
    flipped = "1'b1" if code[i + 3] == "0" else "1'b0"
    return code[:i] + flipped + code[i + 4:]


def op_const(code, rng):
    inside = outside_brackets(code)
    spots = []
    for m in SIZED.finditer(code):
        if not inside[m.start()]:
            spots.append(("sized", m))
    for m in BARE.finditer(code):
        if not inside[m.start()] and not SIZED.match(code, m.start()):
            spots.append(("bare", m))
    if not spots:
        return None
    kind, m = rng.choice(spots)
    if kind == "sized":
        width, base, digits = int(m.group(1)), m.group(2), m.group(3).replace("_", "")
        value = int(digits, {"d": 10, "h": 16, "b": 2}[base])
        value = value + 1 if value + 1 < (1 << width) else value - 1
        text = {"d": str(value), "h": "%x" % value, "b": bin(value)[2:]}[base]
        new = "%d'%s%s" % (width, base, text)
    else:
        new = str(int(m.group(1)) + 1)
    return code[:m.start()] + new + code[m.end():]


def operand_end(code, i):
    depth = 0
    while i < len(code):
        ch = code[i]
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            if depth == 0:
                return i
            depth -= 1
        elif depth == 0 and ch in " ;,?:":
            return i
        i += 1
    return i


def op_drop(code, rng):
    spots = list(BINARY.finditer(code))
    if not spots:
        return None
    m = rng.choice(spots)
    end = operand_end(code, m.end())
    if end == m.end():
        return None
    return code[:m.start()] + code[end:]


OPERATORS = [op_eq, op_and, op_or, op_plus, op_invert, op_swap, op_const, op_drop]


def balance(code):
    return code.count("(") - code.count(")"), code.count("[") - code.count("]")


def op_port(code):
    match = CONNECTION.match(code)
    if not match:
        return None
    return ".%s(~%s)%s" % match.groups()


def mutate(code, rng):
    # instance inputs are inverted
    if CONNECTION.match(code):
        return op_port(code)
    applicable = []
    for op in OPERATORS:
        new = op(code, random.Random(rng.random()))
        if new and new != code and balance(new) == balance(code):
            applicable.append(new)
    return rng.choice(applicable) if applicable else None


# draw

def random_source(path, seed):
    with open(path, "wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(("%s/%d" % (seed, block)).encode()).digest())


def shuffle_pick(keys, count, source, workdir, name):
    listing = os.path.join(workdir, name + ".txt")
    with open(listing, "w") as out:
        out.write("".join(k + "\n" for k in keys))
    picked = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source, listing],
        check=True, capture_output=True, text=True).stdout.split()
    return picked


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    seed = "%s, %d rows" % (SEED, len(rows))
    workdir = os.path.join(ROOT, args.build, "mutants")
    os.makedirs(workdir, exist_ok=True)
    source = os.path.join(workdir, "random-source")
    random_source(source, seed)

    # the RAM model is replaced by the macro wrapper in synthesis
    files = sorted(p for p in glob.glob(os.path.join(ROOT, "rtl", "vt_*.v"))
                   if os.path.basename(p) not in ("vt_tlb.v", "vt_ram_1rw.v"))
    lines = {}
    classes = {True: [], False: []}
    for path in files:
        rel = os.path.relpath(path, ROOT)
        for number, text, control in scan(path):
            if (rel, text) in taken:
                continue
            key = "%s:%d" % (rel, number)
            lines[key] = text
            classes[control].append(key)

    # A draw over named files takes per_file rows from each, and alternates
    # which file gets the extra control row so that half of them are control.
    # A file with too few data lines that mutate gives control rows instead.
    picks = []
    if args.files:
        for index, stem in enumerate(sorted(args.files.replace(",", " ").split())):
            rel = "rtl/%s.v" % stem
            if not os.path.exists(os.path.join(ROOT, rel)):
                sys.exit("mutants: no such file: %s" % rel)
            count = (args.per_file + (index % 2 == 0)) // 2
            for control, wanted in ((False, args.per_file - count), (True, count)):
                pool = [k for k in classes[control] if k.rsplit(":", 1)[0] == rel]
                name = "%s-%s" % (stem, "control" if control else "data")
                picks.append((pool, wanted, name))
    else:
        for control in (True, False):
            picks.append((classes[control], args.per_class, "control" if control else "data"))

    # Rows leave the table, so the next id follows the highest one named
    # anywhere in it, the comments included.
    named = []
    if os.path.exists(TABLE):
        with open(TABLE) as table:
            named = [int(n) for n in re.findall(r"\bm(\d+)\b", table.read())]
    new_rows = []
    next_id = max(named + [0]) + 1
    short = 0
    for pool, wanted, name in picks:
        if args.files and name.endswith("-control"):
            wanted += short
        chosen = []
        order = shuffle_pick(pool, len(pool), source, workdir, name)
        for key in order:
            if len(chosen) == wanted:
                break
            rng = random.Random(hashlib.sha256((seed + key).encode()).digest())
            new = mutate(lines[key], rng)
            if new is not None:
                chosen.append((key, new))
        short = 0
        if len(chosen) < wanted and args.files and name.endswith("-data"):
            short = wanted - len(chosen)
        elif len(chosen) < wanted:
            sys.exit("mutants: only %d of %d rows in %s" % (len(chosen), wanted, name))
        for key, new in chosen:
            rel, number = key.rsplit(":", 1)
            unit = unit_of(rel)
            new_rows.append([
                "m%02d" % next_id, unit, rel, number, lines[key], new, test_of(unit)])
            next_id += 1

    if not os.path.exists(TABLE):
        with open(TABLE, "w") as table:
            table.write(HEADER)
    with open(TABLE, "a") as table:
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print("mutants: %d rows added to dv/mutants.tsv" % len(new_rows))


# run

def copy_tree(dest, build="build"):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    # the copies live in the build folder, so it is never copied
    skip = {".git", "build", os.path.normpath(build).split(os.sep)[0]}
    for entry in os.listdir(ROOT):
        if entry in skip:
            continue
        src = os.path.join(ROOT, entry)
        if os.path.isdir(src):
            shutil.copytree(src, os.path.join(dest, entry), symlinks=True)
        else:
            shutil.copy2(src, os.path.join(dest, entry))


def apply(dest, row):
    path = os.path.join(dest, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as source:
        lines = source.read().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        # Edits above the line move it. A line found elsewhere is taken only
        # when no other line has the same text, because a guess among equal
        # lines can plant the fault in another statement.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


CLOSING = re.compile(r"(\d+) passed, (\d+) failed")
# a simulation that stopped on an assertion, $fatal or $stop
SIM_STOP = re.compile(r"^(\[\d+\] %(Error|Fatal)|.*Verilog \$(stop|fatal))", re.M)


def make_env(build_jobs):
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "VT_ROOT", "BUILD")}
    env["TOP_JOBS"] = build_jobs
    return env


def prerequisites(tree, build, words, env):
    """Files the make goal of a row depends on, from make's database."""
    goals = [w for w in words if "=" not in w]
    settings = [w for w in words if "=" in w]
    database = subprocess.run(
        ["make", "-pq", "-C", tree, "BUILD=" + build] + settings + goals,
        capture_output=True, text=True, env=env).stdout
    rules = {}
    phony = set()
    for text in database.splitlines():
        if text.startswith(".PHONY:"):
            phony.update(text.split(":", 1)[1].split())
        elif ":" in text and "=" not in text and not text.startswith(("#", "\t")):
            target, needs = text.split(":", 1)
            rules.setdefault(target, needs.split())

    # A phony prerequisite, such as a target that builds several binaries,
    # stands for its own prerequisites.
    def expand(names):
        found = []
        for name in names:
            found += expand(rules.get(name, [])) if name in phony else [name]
        return found

    files = []
    for goal in goals:
        files += expand(rules.get(goal, []))
    return settings, files


def run_make(tree, build, words, jobs, build_jobs, log, timeout=None):
    """Make in a process group of its own, killed whole at the time-out."""
    with open(log, "a") as out:
        # A process group, not a session, so that the run stays in the
        # caller's scheduling group and a nice on the caller still holds.
        proc = subprocess.Popen(
            ["make", "--no-print-directory", "-j", jobs, "-C", tree, "BUILD=" + build] + words,
            stdout=out, stderr=subprocess.STDOUT, env=make_env(build_jobs), process_group=0)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def run_one(row, args, build_jobs):
    dest = os.path.join(ROOT, args.build, "mutants", row["id"])
    log = dest + ".log"
    copy_tree(dest, args.build)
    start = time.time()
    if not apply(dest, row):
        shutil.rmtree(dest, ignore_errors=True)
        return row, "gone", 0.0
    open(log, "w").close()

    # The binaries are built first and without a time-out, because a build
    # slowed by other work must not be taken for a hung test. Only the test
    # itself runs against the clock. A build error or a time-out kills no
    # mutant.
    words = row["test"].split()
    settings, files = prerequisites(dest, "build", words, make_env(build_jobs))
    code = run_make(dest, "build", settings + files, build_jobs, build_jobs, log) if files else 0
    if code != 0:
        result = "no build"
    else:
        built = time.time()
        code = run_make(dest, "build", words, build_jobs, build_jobs, log, args.timeout)
        with open(log, "a") as out:
            out.write("mutants: built in %.0f s, tested in %.0f s\n" % (
                built - start, time.time() - built))
        with open(log, errors="replace") as out:
            text = out.read()
        counts = CLOSING.findall(text)
        if code is None:
            result = "timeout"
        elif code == 0:
            result = "survived"
        elif (counts and int(counts[-1][1]) > 0) or SIM_STOP.search(text):
            result = "killed"
        else:
            result = "error"
    if not args.keep:
        shutil.rmtree(dest, ignore_errors=True)
    return row, result, time.time() - start


def prove_one(row, args):
    """Run the eqy proof of an equivalent row on a copy of the RTL.

    The .eqy files name the design as gold/rtl and the mutant as gate/rtl
    under the folder they run in. Only eqy's PASS counts; a failed or
    undecided partition, a crash or the time-out does not."""
    dest = os.path.join(ROOT, args.build, "mutants", row["id"])
    log = dest + ".log"
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    start = time.time()
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "gold", "rtl"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "gate", "rtl"))
    if not apply(os.path.join(dest, "gate"), row):
        shutil.rmtree(dest, ignore_errors=True)
        return row, "gone", 0.0
    for helper in glob.glob(os.path.join(ROOT, "dv", "formal", "*_equiv.sv")):
        shutil.copy2(helper, dest)
    # A session of its own, like the sby proofs, because autogroup scheduling
    # would otherwise give the proof a small part of the tests' share.
    with open(log, "w") as out:
        proc = subprocess.Popen(
            ["eqy", "-j", "1", "-f", os.path.join(ROOT, proof_of(row)), "-d", "work"],
            cwd=dest, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
        out.write("mutants: eqy exit %s after %.0f s\n" % (code, time.time() - start))
    if code is None:
        result = "timeout"
    elif code == 0 and os.path.exists(os.path.join(dest, "work", "PASS")):
        result = "equivalent"
    else:
        result = "not proved"
    if not args.keep:
        shutil.rmtree(dest, ignore_errors=True)
    return row, result, time.time() - start


def build_reference(rows, args, build_jobs):
    """Build the unmutated binaries of every row's goal in the tree itself.

    This fills the compiler cache that the copies share, and a binary that
    does not build from the sources fails the whole run."""
    files = set()
    for row in rows:
        files.update(prerequisites(ROOT, args.build, row["test"].split(), make_env(build_jobs))[1])
    log = os.path.join(ROOT, args.build, "mutants", "reference.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    open(log, "w").close()
    start = time.time()
    code = run_make(ROOT, args.build, sorted(files), str(args.jobs), build_jobs, log) if files else 0
    print("mutants: unmutated binaries built in %.0f s%s" % (
        time.time() - start, "" if code == 0 else ", FAILED (%s)" % log), flush=True)
    return code == 0


def is_top(row):
    return row["test"].split()[0].startswith(("test-top", "dedup"))


def outside_builds(row):
    """Agent tests of a row that would also run on a build it leaves out.

    A run on a build that was not made fails like a killed mutant, so a row
    that names SDA_BUILDS must name tests that run on those builds only."""
    words = row["test"].split()
    settings = dict(w.split("=", 1) for w in words if "=" in w)
    if words[0] != "test-sda" or "SDA_BUILDS" not in settings:
        return []
    builds = set(settings["SDA_BUILDS"].split())
    tests = settings.get("SDA_TESTS", "").split()
    wrong = [] if tests else ["(every test)"]
    with open(os.path.join(ROOT, "dv", "sda", "sda.list")) as listing:
        for text in listing:
            fields = text.split()
            if len(fields) == 4 and fields[0] in tests and set(fields[2].split(",")) - builds:
                wrong.append(fields[0])
    return wrong


def run(args):
    units = args.units.replace(",", " ").split()
    known = {unit_of(p) for p in glob.glob(os.path.join(ROOT, "rtl", "vt_*.v"))}
    if not units and (args.ids or args.mode == "prove"):
        units = sorted(known)
    if not units:
        print("mutants: no units listed, nothing run")
        return 1
    unknown = sorted(set(units) - known)
    if unknown:
        print("mutants: no such unit: %s" % " ".join(unknown))
        return 1
    rows = read_table()
    listed = [r for r in rows if r["unit"] in units]
    if args.ids:
        wanted = set(args.ids.replace(",", " ").split())
        listed = [r for r in listed if r["id"] in wanted]
    if args.mode == "prove":
        listed = [r for r in listed if proof_of(r) is not None]
    waivers = read_waivers()
    waived_rows = {r["id"] for r in rows if r["test"] == "waived"}
    stray = sorted(set(waivers) - waived_rows)
    if len(waived_rows) > MAX_WAIVERS:
        print("mutants: %d rows waived, at most %d allowed" % (len(waived_rows), MAX_WAIVERS))
        return 1
    if stray:
        print("mutants: waiver reasons for rows that are not waived: %s" % " ".join(stray))
        return 1
    for row in listed:
        wrong = outside_builds(row)
        if wrong:
            print("mutants: %s: %s also run on builds that SDA_BUILDS leaves out" % (
                row["id"], " ".join(wrong)))
            return 1
    empty = sorted(set(units) - {r["unit"] for r in rows})
    if empty and args.units:
        print("mutants: the draw gave no rows to %s" % " ".join(empty))
    if not listed:
        print("mutants: no rows to run")
        return 1

    # An equivalent row is proved only by its own proof file, and a waived
    # row counts only with its reason.
    results = {}
    proofs = []
    for row in listed:
        proof = proof_of(row)
        if proof is not None:
            if proof == "dv/formal/%s.eqy" % row["id"] and os.path.exists(os.path.join(ROOT, proof)):
                proofs.append(row)
            else:
                results[row["id"]] = ("no proof", 0.0)
        elif row["test"] == "waived":
            results[row["id"]] = ("waived" if row["id"] in waivers else "no reason", 0.0)
    if proofs and not shutil.which("eqy"):
        print("mutants: eqy not found, so %d proofs cannot run" % len(proofs))
        return 1

    # The copies share the compiler cache of the tree.
    os.environ.setdefault("CCACHE_DIR", os.path.join(ROOT, args.build, "ccache"))
    if not os.environ.get("OBJCACHE") and shutil.which("ccache"):
        os.environ["OBJCACHE"] = "ccache"

    # The top-level rows have the longest tests, so they go first, and every
    # build gets its share of the cores.
    cores = len(os.sched_getaffinity(0))
    build_jobs = os.environ.get("TOP_JOBS", str(max(1, cores // args.jobs)))
    order = sorted((r for r in listed if is_killed_row(r)), key=lambda r: not is_top(r))
    start = time.time()
    if order and not build_reference(order, args, build_jobs):
        print("mutants: the unmutated binaries do not build, nothing run")
        return 1
    # A proof takes one core for up to a few minutes, so the proofs run beside
    # the tests in a pool of their own, half as wide, and hold no test's place.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as provers, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [provers.submit(prove_one, r, args) for r in proofs]
        futures += [pool.submit(run_one, r, args, build_jobs) for r in order]
        for future in concurrent.futures.as_completed(futures):
            row, result, seconds = future.result()
            results[row["id"]] = (result, seconds)
            print("mutants: %s %s after %.0f s" % (row["id"], result, seconds), flush=True)

    print("%-5s %-5s %-20s %-10s %5s  %s" % ("id", "unit", "line", "result", "time", "test"))
    for row in listed:
        result, seconds = results[row["id"]]
        where = "%s:%s" % (os.path.basename(row["file"]), row["line"])
        print("%-5s %-5s %-20s %-10s %4.0fs  %s" % (
            row["id"], row["unit"], where, result, seconds, row["test"]))
    counts = {}
    for result, _ in results.values():
        counts[result] = counts.get(result, 0) + 1
    killed = counts.get("killed", 0)
    equivalent = counts.get("equivalent", 0)
    waived = counts.get("waived", 0)
    for row in listed:
        if results[row["id"]][0] == "waived":
            print("mutants: %s waived: %s" % (row["id"], waivers[row["id"]]))
    print("mutants: %d rows in %.0f s, %d tests and %d proofs at a time" % (
        len(results), time.time() - start, args.jobs if order else 0,
        max(1, args.jobs // 2) if proofs else 0))
    print("mutants: %d killed, %d equivalent, %d waived, %d not killed or proved" % (
        killed, equivalent, waived, len(results) - killed - equivalent - waived))
    print("mutants: the %d equivalent rows were proved by eqy in this run" % equivalent)
    return 0 if killed + equivalent + waived == len(results) else 1


def apply_one(args):
    rows = {r["id"]: r for r in read_table()}
    ids = args.ids.replace(",", " ").split()
    if len(ids) != 1 or ids[0] not in rows or not args.dest:
        sys.exit("mutants: apply takes one known id in --ids and a --dest folder")
    dest = os.path.abspath(args.dest)
    if os.path.exists(dest):
        shutil.rmtree(dest)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(dest, "rtl"))
    if not apply(dest, rows[ids[0]]):
        sys.exit("mutants: %s: its line is not at its number and not the only one of its text" % ids[0])
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=["draw", "run", "prove", "apply"])
    parser.add_argument("--units", default=os.environ.get("UNITS", ""))
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--per-class", type=int, default=PER_CLASS)
    parser.add_argument("--files", default=os.environ.get("FILES", ""))
    parser.add_argument("--per-file", type=int, default=3)
    parser.add_argument("--ids", default=os.environ.get("IDS", ""))
    parser.add_argument("--dest", default="")
    parser.add_argument("--jobs", type=int, default=int(
        os.environ.get("MUTANT_JOBS", max(2, len(os.sched_getaffinity(0)) // 2))), help="test rows at a time, and half as many proofs")
    parser.add_argument("--timeout", type=int, default=int(
        os.environ.get("MUTANT_TIMEOUT", 2400)), help="seconds for a row's test, its build aside, or for its whole proof")
    parser.add_argument("--keep", action="store_true", default=bool(os.environ.get("MUTANT_KEEP")),
                        help="keep the mutant copies and their builds")
    args = parser.parse_args()
    if not shutil.which("shuf") or not shutil.which("make"):
        sys.exit("mutants: shuf and make are needed")
    if args.mode == "draw":
        draw(args)
        return 0
    if args.mode == "apply":
        return apply_one(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
