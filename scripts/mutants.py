#!/usr/bin/env python3
# Mutation draw and run

import argparse
import csv
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.csv")
WORK = os.path.join(ROOT, "build", "mutants")
COPIED = ["rtl", "dv", "scripts", "Makefile"]
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
          "test", "plusargs", "disposition", "result"]
BANNER = ("# Deliberate test bugs. Each row is a one-line fault that "
          "scripts/mutants.py applies to a copy under build/mutants and never to rtl/.")
OUT_OF_TABLE = ("no-build", "gone")
MAX_WAIVED = 2

# Fixed operator lists, tried in this order
CONTROL_OPS = ["eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not", "bit", "mux"]
DATA_OPS = ["add", "sub", "const", "slice", "bit", "not", "mux"]

CONTROL_NAME = re.compile(
    r"valid|ready|enable|_en\b|_en_|\ben_|pop|push|\bwr_|\brd_|_wr\b|_rd\b|state|\bst_|"
    r"rst|reset|clear|_ok\b|_ok_|lock|start|done|busy|full|empty|stb|strobe|req|ack|hit|"
    r"flag|stop|step|commit|seen|pend|sel|fire|load|run|idle|trig|match|outlier|tick|"
    r"epoch|irq|err|ovf|drop|kick|_inc\b|_new\b|_go\b")
SKIP_WORDS = re.compile(
    r"^(module|endmodule|input|output|inout|integer|genvar|localparam|parameter|function|"
    r"endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else\s*$|else\s+begin|"
    r"default|always|initial|for\b|`|\$|/\*|\*|\)|\);)")
DECLARATION = re.compile(r"^(reg|wire)\b[^=]*;")


def log(msg):
    print("mutants: " + msg, flush=True)


def unit_test(path):
    """Unit and test target that own an RTL file."""
    name = os.path.basename(path)[:-2]
    if path.startswith("rtl/common/"):
        if re.match(r"mto_(crc|ptp_)", name):
            return "common", "unit-parser", ""
        return "common", "unit-fifo", ""
    unit = name.split("_")[1]
    test = {"servo": "unit-servo", "ddmtd": "unit-ddmtd"}.get(unit, "unit-" + unit)
    plusargs = "+short" if unit == "ddmtd" else ""
    return unit, test, plusargs


# Line parsing
def strip_comment(text):
    cut = text.find("//")
    return text if cut < 0 else text[:cut]


def close_paren(code, start):
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def assignment_op(code):
    match = re.search(r"(?<![=!<>])(<=|=)(?!=)", code)
    return match


def region(code, continued):
    """Return (start, end, is_condition) of the mutable part of a line, or None."""
    text = code.strip()
    lead = len(code) - len(code.lstrip())
    cond = re.match(r"(end\s+)?(else\s+)?(if|case|casez)\s*\(", text)
    if not text or (not cond and (SKIP_WORDS.match(text) or DECLARATION.match(text))):
        return None
    if cond:
        start = lead + cond.end() - 1
        end = close_paren(code, start)
        return (start + 1, end, True) if end > 0 else None
    port = re.match(r"\.\w+\s*\(", text)
    if port:
        # Leave parameter values alone
        start = lead + port.end() - 1
        end = close_paren(code, start)
        if end < 0 or re.fullmatch(r"\s*[\d_]+\s*", code[start + 1:end]):
            return None
        return (start + 1, end, False)
    if continued:
        end = code.rfind(";")
        return (lead, end if end >= 0 else len(code.rstrip()), False)
    match = assignment_op(code)
    if not match:
        return None
    end = code.find(";", match.end())
    return (match.end(), end if end >= 0 else len(code.rstrip()), False)


def bracket_mask(text):
    """Mark bit selects and replication counts, where operators change widths only."""
    depth, mask = 0, []
    for char in text:
        if char == "[":
            depth += 1
        mask.append(depth > 0)
        if char == "]":
            depth -= 1
    for start, char in enumerate(text):
        if char == "(" and text[:start].rstrip().endswith("{"):
            end = close_paren(text, start)
            if end > 0 and text[end + 1:].lstrip().startswith("{"):
                mask[start:end + 1] = [True] * (end + 1 - start)
    return mask


def first_outside(pattern, text):
    mask = bracket_mask(text)
    for match in re.finditer(pattern, text):
        if not mask[match.start()]:
            return match
    return None


def bump_literal(match):
    width, base, digits = int(match.group(1)), match.group(2), match.group(3)
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base[-1].lower()]
    value = (int(digits.replace("_", ""), radix) + 1) % (1 << width)
    shown = {10: "d", 16: "X", 2: "b", 8: "o"}[radix]
    return "%d'%s%s" % (width, base, format(value, shown))


def swap_mux(text):
    depth, query, colon = 0, [], []
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "?":
            query.append(index)
        elif depth == 0 and char == ":":
            colon.append(index)
    if len(query) != 1 or len(colon) != 1 or colon[0] < query[0]:
        return None
    left, right = text[query[0] + 1:colon[0]], text[colon[0] + 1:]
    if not left.strip() or not right.strip():
        return None
    return "%s? %s : %s%s" % (text[:query[0]], right.strip(), left.strip(),
                              " " if text.endswith(" ") else "")


def mutate(text, operator):
    """Apply one operator to the first place it fits in text, or return None."""
    simple = {
        "eq": (r"(?<![=!<>])==(?!=)", "!="),
        "ne": (r"!=(?!=)", "=="),
        "lt": (r"(?<![<])<(?![<=])", "<="),
        "le": (r"(?<![<])<=", "<"),
        "gt": (r"(?<![>\-])>(?![>=])", ">="),
        "ge": (r"(?<![>])>=", ">"),
        "and": (r"&&", "||"),
        "or": (r"\|\|", "&&"),
        "not": (r"!(?!=)|~", ""),
        "add": (r"(?<![+])\+(?![+:])", "-"),
        "sub": (r"(?<![\-])-(?![\-:>])", "+"),
        "bit": (r"\b1'b[01]\b", None),
    }
    if operator in simple:
        pattern, new = simple[operator]
        match = first_outside(pattern, text)
        if not match:
            return None
        if operator == "bit":
            new = "1'b0" if match.group(0).endswith("1") else "1'b1"
        return text[:match.start()] + new + text[match.end():]
    if operator == "const":
        match = first_outside(r"\b(\d+)'([sS]?[dDhHoObB])([0-9a-fA-F_]+)\b", text)
        if match and match.group(1) != "1":
            return text[:match.start()] + bump_literal(match) + text[match.end():]
        match = first_outside(r"(?<![\w'.])(\d+)(?![\w'.{])", text)
        if match:
            return text[:match.start()] + str(int(match.group(1)) + 1) + text[match.end():]
        return None
    if operator == "slice":
        match = re.search(r"\[(\d+):(\d+)\]|\[(\d+)\]", text)
        if not match:
            return None
        if match.group(3) is not None:
            bit = int(match.group(3))
            new = "[%d]" % (bit - 1 if bit > 0 else bit + 1)
        else:
            high, low = int(match.group(1)), int(match.group(2))
            step = -1 if low > 0 else 1
            new = "[%d:%d]" % (high + step, low + step)
        return text[:match.start()] + new + text[match.end():]
    if operator == "mux":
        return swap_mux(text)
    raise ValueError(operator)


def line_class(code, span, lhs):
    start, end, is_condition = span
    body = code[start:end]
    if is_condition or CONTROL_NAME.search(lhs):
        return "control"
    if re.search(r"&&|\|\||==|!=|(?<![<])<(?![<])|(?<![>])>(?![>])|!", body) and \
            not re.search(r"[+\-*]", body):
        return "control"
    return "data"


def candidates(path, lines):
    """Yield (line number, class, code, span) for every mutable line of a file."""
    continued = False
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw.rstrip("\n"))
        span = region(code, continued)
        lhs = "" if continued or span is None else code[:span[0]]
        text = code.strip()
        if text:
            opens_statement = assignment_op(code) and not SKIP_WORDS.match(text) \
                and not re.match(r"(end\s+)?(else\s+)?(if|case)\b", text)
            if continued:
                continued = not text.endswith(";")
            elif opens_statement:
                continued = not text.endswith(";") and not text.endswith("begin")
        if span is None:
            continue
        yield number, line_class(code, span, lhs), code, span


# Table
def read_table():
    if not os.path.exists(TABLE):
        return [], []
    with open(TABLE, newline="") as handle:
        lines = handle.read().splitlines(True)
    notes = [line.rstrip("\n") for line in lines if line.startswith("#")]
    rows = list(csv.DictReader(line for line in lines if not line.startswith("#")))
    return notes, rows


table_lock = threading.Lock()


def write_table(notes, rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE + ".tmp", "w", newline="") as handle:
        for note in notes:
            handle.write(note + "\n")
        writer = csv.DictWriter(handle, FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    os.replace(TABLE + ".tmp", TABLE)


# Draw
def random_stream(seed, path):
    with open(path, "wb") as handle:
        for block in range(1 << 14):
            handle.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())


def draw(args):
    notes, rows = read_table()
    notes = notes or [BANNER]
    taken = {(row["file"], row["old"]) for row in rows}
    live = [row for row in rows if row["result"] not in OUT_OF_TABLE]
    if args.add is not None:
        control = args.add // 2 if args.add_control is None else args.add_control
        need = {"control": control, "data": args.add - control}
    else:
        need = {"control": args.control - sum(r["class"] == "control" for r in live),
                "data": args.data - sum(r["class"] == "data" for r in live)}
    quota = {}
    for entry in args.quota:
        name, _, count = entry.rpartition("=")
        quota[name] = int(count)

    # List the mutable lines of the committed RTL
    files = subprocess.run(["git", "ls-files", "rtl/*.v", "rtl/common/*.v"], cwd=ROOT,
                           check=True, capture_output=True, text=True).stdout.split()
    files = [name for name in files if name.count("/") == 1 or name.startswith("rtl/common/")]
    files = [name for name in files if os.path.basename(name) != "mto_top.v"]
    pool, sources = [], {}
    for name in files:
        text = subprocess.run(["git", "show", "HEAD:" + name], cwd=ROOT, check=True,
                              capture_output=True, text=True).stdout
        sources[name] = text.splitlines()
        for number, kind, code, span in candidates(name, sources[name]):
            ops = CONTROL_OPS if kind == "control" else DATA_OPS
            if any(mutate(code[span[0]:span[1]], op) for op in ops):
                pool.append("%s %s %d" % (kind, name, number))
    log("%d files, %d candidate lines (%d control)" % (
        len(files), len(pool), sum(p.startswith("control") for p in pool)))

    # Shuffle once and take lines in that order
    os.makedirs(WORK, exist_ok=True)
    source = os.path.join(WORK, "random-%s" % args.seed)
    random_stream(args.seed, source)
    order = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(pool) + "\n",
                           check=True, capture_output=True, text=True).stdout.split("\n")
    order = list(filter(None, order))
    missing = [name for name in quota if name not in sources]
    if missing:
        sys.exit("mutants: no mutable lines in %s" % " ".join(missing))

    # Fill the file quotas first, then take the rest from every file
    picks = []
    for filling in (True, False):
        for entry in order:
            kind, name, number = entry.split()
            old = sources[name][int(number) - 1]
            if filling and quota.get(name, 0) <= 0:
                continue
            if need[kind] <= 0 or (name, old) in taken:
                continue
            if filling:
                quota[name] -= 1
            picks.append((kind, name, int(number)))
            taken.add((name, old))
            need[kind] -= 1
    short = {name: count for name, count in quota.items() if count > 0}
    if short or any(need.values()):
        sys.exit("mutants: draw short of rows, quotas %s, classes %s" % (short, need))

    added = []
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for kind, name, number in picks:
        old = sources[name][number - 1]
        code = strip_comment(old)
        span = next(c[3] for c in candidates(name, sources[name]) if c[0] == number)
        ops = CONTROL_OPS if kind == "control" else DATA_OPS
        fits = [op for op in ops if mutate(code[span[0]:span[1]], op)]
        operator = fits[next_id % len(fits)]
        body = mutate(code[span[0]:span[1]], operator)
        new = code[:span[0]] + body + code[span[1]:] + old[len(code):]
        unit, test, plusargs = unit_test(name)
        row = {"id": "M%02d" % next_id, "unit": unit, "file": name, "line": number,
               "class": kind, "operator": operator, "old": old, "new": new, "test": test,
               "plusargs": plusargs, "disposition": "", "result": ""}
        rows.append(row)
        added.append(row)
        next_id += 1
        log("%s %-7s %s:%d %s" % (row["id"], kind, name, number, operator))
    notes.append("# Draw with seed %s added %s" % (args.seed, " ".join(r["id"] for r in added)))
    write_table(notes, rows)
    log("%d rows added, table has %d rows" % (len(added), len(rows)))


# Run
def sh(command, cwd, timeout=None):
    """Run a shell command in its own process group, returning (rc, seconds, output, cpu).

    The group stays in the caller's session, so the mutants share the CPU with
    the tests that CI runs beside them instead of each taking a scheduler group
    of its own. The CPU time is user plus system time of the command and every
    process it waited for.
    """
    begin = time.time()
    proc = subprocess.Popen(command, cwd=cwd, shell=True, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, process_group=0)
    expired = threading.Event()

    def kill():
        expired.set()
        os.killpg(proc.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, kill) if timeout else None
    if timer:
        timer.start()
    output = proc.stdout.read()
    proc.stdout.close()
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    rc = None if expired.is_set() else proc.returncode
    return rc, time.time() - begin, output, usage.ru_utime + usage.ru_stime


def make_test(copy, test, plusargs, timeout=None):
    """Build and run one unit test in a copy, the same way CI does.

    Returns (rc, run seconds, output, cpu seconds). The time limit applies to
    the run alone, so a build slowed down by other load is never cut short.
    """
    sim = os.path.join("build", "unit_" + test[len("unit-"):], "sim")
    rc, _, built, build_cpu = sh("make -s %s" % sim, copy)
    if rc != 0:
        return rc, 0, built, build_cpu
    rc, seconds, ran, run_cpu = sh("make -s %s UNIT_ARGS=%s" % (test, shlex.quote(plusargs)),
                                   copy, timeout)
    return rc, seconds, built + ran, build_cpu + run_cpu


def copy_tree(source, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    os.makedirs(target)
    for name in COPIED:
        if os.path.isdir(os.path.join(source, name)):
            shutil.copytree(os.path.join(source, name), os.path.join(target, name),
                            symlinks=True)
        else:
            shutil.copy2(os.path.join(source, name), os.path.join(target, name))


def apply_row(row, base, copy):
    """Change the row's line in the copy; return the line number used, or None if gone."""
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (number <= len(lines) and lines[number - 1] == row["old"]):
        # Follow a line that moved, taking the nearest exact match
        matches = [i + 1 for i, line in enumerate(lines) if line == row["old"]]
        if not matches:
            return None
        number = min(matches, key=lambda i: abs(i - number))
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))

    # Check the copy differs from the snapshot in that line alone
    diff = "".join(sh("diff -r %s/%s %s/%s" % (base, name, copy, name), ROOT)[2]
                   for name in COPIED)
    expected = ["diff -r %s/%s %s/%s" % (base, row["file"], copy, row["file"]),
                "%dc%d" % (number, number), "< " + row["old"], "---", "> " + row["new"]]
    got = [line for line in diff.splitlines() if not line.startswith("\\ No newline")]
    if got != expected:
        raise RuntimeError("%s: copy differs in more than its line:\n%s" % (row["id"], diff))
    return number


def step_times(output):
    """Build and run times that the Makefile printed, as text."""
    found = re.findall(r"(built|ran) in ([\d.]+) s wall, ([\d.]+) s cpu", output)
    return ", ".join("%s %.0f s wall %.0f s cpu" % (step, float(wall), float(cpu))
                     for step, wall, cpu in found)


def verdict(copy, row, rc):
    unit_dir = os.path.join(copy, "build", "unit_" + row["test"][len("unit-"):])
    if rc is None:
        return "timeout", "wall-clock limit"
    if not os.path.exists(os.path.join(unit_dir, "sim")):
        return "no-build", "build failed"
    if rc == 0:
        return "survived", "test passed"
    with open(os.path.join(unit_dir, "run.log"), errors="replace") as handle:
        text = handle.read().splitlines()
    tail = [line for line in text if re.search(r"FAIL|%Error|fatal|watchdog", line)]
    tail += [line for line in text if re.search(r"\b[1-9]\d* failed", line)]
    return "killed", (tail[0].strip()[:100] if tail else "exit code %d" % rc)


def prove(row, base, copy):
    """Run the row's eqy proof in its copy, gold from the snapshot and gate from the copy."""
    config = os.path.join(base, "dv", "mutants", row["id"] + ".eqy")
    if not os.path.exists(config):
        log("%s has no %s" % (row["id"], os.path.relpath(config, base)))
        return False
    rc, seconds, output, cpu = sh("eqy -f -j 2 -d eqy %s" % config, copy, 1800)
    log("%s eqy %.0f s wall, %.0f s cpu" % (row["id"], seconds, cpu))
    with open(os.path.join(copy, "eqy.log"), "w") as handle:
        handle.write(output)
    return rc == 0 and "DONE (PASS" in output


def run(args):
    notes, rows = read_table()
    if not rows:
        sys.exit("mutants: no table at %s, run draw first" % TABLE)
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
    else:
        # Rows of a new draw join the default run once they have a result
        chosen = [row for row in rows if row["result"] not in OUT_OF_TABLE
                  and (row["result"] or args.pending)]
        pending = [row["id"] for row in rows if not row["result"] and row not in chosen]
        if pending:
            log("%d rows not yet run, left to --pending: %s" % (len(pending), " ".join(pending)))
    waived = [row for row in rows if row["disposition"].startswith("waived")]
    if len(waived) > MAX_WAIVED:
        sys.exit("mutants: %d waivers, at most %d allowed" % (len(waived), MAX_WAIVED))

    # Snapshot the tree so every copy starts from the same files
    base = os.path.join(WORK, "base")
    copy_tree(ROOT, base)
    tests = sorted({(row["test"], row["plusargs"]) for row in chosen},
                   key=lambda t: t[0] != "unit-ddmtd")
    log("%d mutants on %d tests, %d at a time" % (len(chosen), len(tests), args.jobs))

    baseline = {test: {"done": threading.Event(), "ok": False, "seconds": 0} for test in tests}
    counts, proved = {}, {}

    def run_baseline(test):
        rc, seconds, output, cpu = make_test(base, test[0], test[1])
        state = baseline[test]
        state["ok"], state["seconds"] = rc == 0, seconds
        log("baseline %s %s (%s)" % (" ".join(filter(None, test)), "passed" if rc == 0
                                      else "FAILED, its rows wait", step_times(output)))
        if rc != 0:
            print("\n".join(output.splitlines()[-10:]), flush=True)
        state["done"].set()

    def run_mutant(row):
        copy = os.path.join(WORK, row["id"])
        copy_tree(base, copy)
        number = apply_row(row, base, copy)
        if number is None:
            result, why = "gone", "line no longer in %s" % row["file"]
        else:
            test = (row["test"], row["plusargs"])
            baseline[test]["done"].wait()
            if not baseline[test]["ok"]:
                result, why = None, "%s fails unmutated" % row["test"]
            else:
                limit = max(900, 4 * baseline[test]["seconds"])
                rc, seconds, output, cpu = make_test(copy, row["test"], row["plusargs"], limit)
                result, why = verdict(copy, row, rc)
                why += " (%s, %.0f s cpu in all)" % (step_times(output), cpu)
                if result == "survived" and row["disposition"].startswith("equivalent"):
                    proved[row["id"]] = prove(row, base, copy)
                    why += ", equivalence %s" % ("proved" if proved[row["id"]] else "NOT proved")
        with table_lock:
            if result:
                row["result"] = result
                write_table(notes, rows)
            counts[result or "waiting"] = counts.get(result or "waiting", 0) + 1
            done = sum(counts.values())
            log("[%d/%d] %s %s:%s %s, %s" % (done, len(chosen), row["id"], row["file"],
                                               number or row["line"], result or "waiting", why))

    with ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_baseline, test) for test in tests]
        futures += [pool.submit(run_mutant, row) for row in chosen]
        for future in futures:
            future.result()

    # Summary
    open_rows = [row for row in chosen if row["result"] in ("survived", "timeout")
                 and not row["disposition"].startswith("waived")
                 and not proved.get(row["id"])]
    log(", ".join("%d %s" % (n, k) for k, n in sorted(counts.items())))
    for row in chosen:
        if row["result"] in ("survived", "timeout"):
            log("%s survived at %s:%s %s" % (row["id"], row["file"], row["line"],
                                             row["disposition"] or "with no disposition"))
    sys.exit(1 if open_rows else 0)


def main():
    parser = argparse.ArgumentParser(description="Mutation testing on copies of the RTL")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_args = sub.add_parser("draw", help="add rows to the mutant table")
    draw_args.add_argument("--seed", default="1588")
    draw_args.add_argument("--control", type=int, default=15)
    draw_args.add_argument("--data", type=int, default=15)
    draw_args.add_argument("--add", type=int, help="add this many rows, live or not")
    draw_args.add_argument("--add-control", type=int, help="control rows among --add")
    draw_args.add_argument("--quota", action="append", default=[], metavar="FILE=N",
                           help="rows taken first from FILE, in shuffled order")
    run_args = sub.add_parser("run", help="run mutants against their tests")
    run_args.add_argument("ids", nargs="*")
    run_args.add_argument("--pending", action="store_true",
                          help="also run the rows that have no result yet")
    run_args.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
