#!/usr/bin/env python3
"""Draw planted RTL faults into the mutant table, and run each against the test that must catch it.

The faults are deliberate test bugs. Each is applied to a copy of the tree, never to the product.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from jobslots import Slots

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
TABLE_NOTE = ("# Planted faults: deliberate test bugs, each applied by scripts/mutants.py to a copy of the\n"
              "# tree and run against each run of the named test in turn. They never change the product's RTL.\n")

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'1", "'0"),
    ("'0", "'1"),
    ("!", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|enable|busy|done|start|last|count|full|empty|"
                           r"pending|open|phase|owner|stall|grant)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|typedef|"
                  r"assert|assume|cover|a_\w+\s*:|else\s+\$|\$error|\)|\(|genvar|function|endfunction|end\b|"
                  r"begin\b|default\b)")


def unit_files(unit_globs):
    files = []
    for pattern in unit_globs:
        files.extend(sorted(ROOT.glob(pattern)))
    return files


def in_assertion_block(lines, index):
    # Lines after the first concurrent assertion of a module are checks, not logic
    for earlier in range(index, -1, -1):
        text = lines[earlier]
        if re.search(r"\bassert property\b", text):
            return True
        if re.match(r"^\s*module\b", text):
            return False
    return False


ASSIGNMENT = re.compile(r"^\s*[\w.\[\]:+\-' ]+<=")


def applicable(old, code):
    # A nonblocking assignment is not a comparison, and a lone ! must not be part of !=
    if old == "<=" and ASSIGNMENT.match(code) and code.count("<=") == 1:
        return False
    if old == "!" and "!=" in code:
        return False
    return old in code


def candidates(path):
    lines = path.read_text().splitlines()
    for index, text in enumerate(lines):
        if SKIP.match(text) or in_assertion_block(lines, index):
            continue
        code = text.split("//")[0]
        for old, new in OPERATORS:
            if applicable(old, code):
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                yield index + 1, text, kind
                break


def mutate(text, old_op, new_op):
    code, sep, comment = text.partition("//")
    start = 0
    if old_op == "<=" and ASSIGNMENT.match(code):
        start = code.index("<=") + 2
    return code[:start] + code[start:].replace(old_op, new_op, 1) + sep + comment


def fault_for(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if applicable(old, code):
            return mutate(text, old, new)
    return None


def known_survivors():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name.startswith("mutant-"):
                known[name[len("mutant-"):]] = reason.strip()
    return known


def read_table(table=TABLE):
    if not table.exists():
        return []
    with table.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    # Keep the notes on rows that left the table below the standard note
    notes = []
    if TABLE.exists():
        notes = [line for line in TABLE.read_text().splitlines(keepends=True)
                 if line.startswith("#") and line not in TABLE_NOTE.splitlines(keepends=True)]
    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_NOTE)
        handle.writelines(notes)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def shuffled(items, seed):
    # shuf with a fixed random source gives the same draw on every machine
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def changed_lines(relative, since):
    # Lines added or changed since a revision, from a diff without context
    result = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", relative],
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + count))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {"control": [], "data": []}
    for path in unit_files(args.files):
        relative = str(path.relative_to(ROOT))
        allowed = changed_lines(relative, args.changed_since) if args.changed_since else None
        for number, text, kind in candidates(path):
            if allowed is not None and number not in allowed:
                continue
            if (relative, str(number)) not in taken:
                pool[kind].append(f"{relative}:{number}")
    # Split an odd count of both kinds with the extra fault on the control side
    if args.kind == "both":
        control_count = (args.count + 1) // 2
        counts = [("control", control_count), ("data", args.count - control_count)]
    else:
        counts = [(args.kind, args.count)]
    picks = []
    for kind, count in counts:
        print(f"[mutant] drawing {count} {kind} of {len(pool[kind])} candidate lines, seed {args.seed}")
        picks += [(kind, item) for item in shuffled(pool[kind], args.seed)[:count]]
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, item in picks:
        relative, number = item.rsplit(":", 1)
        text = (ROOT / relative).read_text().splitlines()[int(number) - 1]
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": relative,
                     "line": number, "old": text.strip(), "new": fault_for(text).strip(),
                     "test": args.test})
        print(f"drew M{next_id:02d} {kind} {relative}:{number}")
        next_id += 1
    write_table(rows)


def squeeze(text):
    return " ".join(text.split())


def locate(lines, number, old):
    # A line that only moved or was realigned by formatting is found again by its unique text
    if number <= len(lines) and squeeze(lines[number - 1]) == squeeze(old):
        return number
    matches = [index + 1 for index, text in enumerate(lines) if squeeze(text) == squeeze(old)]
    return matches[0] if len(matches) == 1 else None


def export_tree(tree):
    # Take the committed sources, so that edits in progress never leak into a mutant. Outside a
    # checkout the tree as it stands is copied instead.
    archive = subprocess.run(["git", "-C", str(ROOT), "archive", "HEAD"], capture_output=True)
    if archive.returncode != 0:
        shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns("build", ".git"))
        return
    tree.mkdir(parents=True)
    subprocess.run(["tar", "-x", "-C", str(tree)], input=archive.stdout, check=True)


# First line of a failing check in each testbench's own words: FAIL in the unit testbenches, ERROR in the
# output DMA's and the top level's. Each such line adds to the count that fails the run at its end.
FAILED_CHECK = re.compile(r"^(\[[^\]]*\] )?(cycle \d+: )?(FAIL\b|ERROR\b)")


def simulators(group):
    # Simulator processes of one make run, found by their process group
    found = []
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            text = stat.read_text()
        except OSError:
            continue
        name = text[text.index("(") + 1:text.rindex(")")]
        fields = text[text.rindex(")") + 2:].split()
        if name == "sim" and int(fields[2]) == group:
            found.append(int(stat.parent.name))
    return found


def run_make(tree, target, timeout, stop_at_failed_check=False):
    """Run one make target in a copy and return its exit code (None on a time-out), its output, the CPU
    seconds of make and every process it waited for, and the first failing check if the run was ended
    there."""
    # Share the product tree's compiler cache, so that only the mutated unit is compiled again
    env = dict(os.environ, CCACHE_DIR=str(ROOT / "build" / "ccache"), CCACHE_BASEDIR=str(tree))
    process = subprocess.Popen(["make", "--no-print-directory", "-C", str(tree), target, "JOBS=2"],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace",
                               env=env, start_new_session=True)
    output = []
    failed_check = []

    # End the simulator at the first failing check rather than let it run to its summary. Only the
    # simulator is ended, so that make and its shell wait for it and its CPU time is counted.
    def read():
        for line in process.stdout:
            output.append(line)
            if stop_at_failed_check and not failed_check and FAILED_CHECK.match(line):
                failed_check.append(line.strip())
                for pid in simulators(process.pid):
                    try:
                        os.kill(pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass

    reader = threading.Thread(target=read, daemon=True)
    reader.start()
    deadline = time.monotonic() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.monotonic() > deadline and not timed_out:
            timed_out = True
            os.killpg(process.pid, signal.SIGKILL)
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    reader.join(timeout=10)
    cpu = usage.ru_utime + usage.ru_stime
    log = "".join(output)
    if timed_out:
        return None, log + f"\ntimed out after {timeout} s\n", cpu, None
    return process.returncode, log, cpu, failed_check[0] if failed_check else None


def make_database(tree):
    # Rules of the copy's makefiles, read without running any recipe
    result = subprocess.run(["make", "--no-print-directory", "-C", str(tree), "-pq", ".mutant-rules"],
                            capture_output=True, text=True)
    rules = {}
    target = None
    for line in result.stdout.splitlines():
        if line.startswith("\t") and target is not None:
            rules[target][1].append(line[1:])
            continue
        match = re.match(r"^([\w.-]+):(?!=)(.*)$", line)
        if match and not line.startswith("#"):
            target = match.group(1)
            rules.setdefault(target, (match.group(2).split(), []))
        elif not line.startswith("#"):
            target = None
    return rules


SUB_MAKE = re.compile(r"^@?\$\(MAKE\) --no-print-directory (.*)$")


def expand(tree, text):
    # Expand a recipe's variables as make would
    result = subprocess.run(["make", "--no-print-directory", "-s", "-C", str(tree), "--eval",
                             f".mutant-words: ; @echo {text}", ".mutant-words"],
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def test_runs(tree, rules, test):
    """Every run of a test, in the order of its test target: the main run with its further seeds, then the
    follow-on runs, and the runs that an assertion must stop."""
    def runs_of(target):
        prerequisites, recipe = rules.get(target, ([], []))
        calls = [SUB_MAKE.match(line.strip()) for line in recipe]
        if recipe and all(calls):
            runs = []
            for call in calls:
                for word in expand(tree, call.group(1)):
                    runs += runs_of(word) if word.startswith("run-") else []
            return runs
        if not recipe and target.startswith("test-"):
            return [run for name in prerequisites if name.startswith("run-") for run in runs_of(name)]
        return [target] if target.startswith("run-") else []

    return runs_of(f"test-{test}")


def product_builds(names, test):
    # A top-level test runs on the shared top-level build, and a group such as storage stands for the
    # tests named after it
    if test.startswith("top_"):
        return [name for name in names if name == "build-top"]
    return [name for name in names if name == test or name.startswith(test + "_")]


def test_cost(times, test):
    if test.startswith("top_"):
        return times.get("build-top", 0.0) + times.get(test, 0.0)
    return sum(times[name] for name in product_builds(times, test))


def run(args):
    rows = read_table(pathlib.Path(args.table).resolve())
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    base = ROOT / "build" / "mutants"

    def run_one(row):
        tree = base / row["id"]
        if tree.exists():
            shutil.rmtree(tree)
        export_tree(tree)
        path = tree / row["file"]
        lines = path.read_text().splitlines()
        number = locate(lines, int(row["line"]), row["old"])
        if number is None:
            return row, "not run: line gone", 0.0
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"]
        path.write_text("\n".join(lines) + "\n")
        build_target = "build-top" if row["test"].startswith("top_") else f"build-{row['test']}"
        code, log, cpu, _ = run_make(tree, build_target, args.timeout)
        if code is None:
            verdict = "not run: build timed out"
        elif code != 0:
            verdict = "not run: does not build"
        else:
            runs = test_runs(tree, make_database(tree), row["test"])
            verdict = "survived" if runs else "not run: no run of the test found"

            # Run every run of the test until one catches the fault
            for target in runs:
                code, run_log, run_cpu, failed_check = run_make(tree, target, args.timeout,
                                                                stop_at_failed_check=True)
                log += run_log
                cpu += run_cpu
                if code is None:
                    verdict = f"survived (wall-clock time-out in {target})"
                    break
                if code != 0:
                    verdict = f"killed by {target}"
                    if failed_check:
                        log += f"\n[mutant] {target} ended at its first failing check: {failed_check}\n"
                    break
        log += f"\n[mutant] {row['id']} {verdict}, {cpu:.1f} s CPU\n"
        (base / f"{row['id']}.log").write_text(log)
        if not args.keep:
            shutil.rmtree(tree)
        return row, verdict, cpu

    # Start the faults with the longest builds first, each in a job slot
    times = {}
    if args.times and pathlib.Path(args.times).exists():
        for line in pathlib.Path(args.times).read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    rows.sort(key=lambda row: -test_cost(times, row["test"]))
    slots = Slots(args.jobs)
    print(f"[mutant] {len(rows)} planted faults on {slots.describe()}", flush=True)

    # Print whole lines from the fault threads, so that two reports never share a line
    print_lock = threading.Lock()

    def report(text):
        with print_lock:
            print(text, flush=True)

    def wait_for_product(row):
        # Let the product tree compile first, so that the fault's build finds the unchanged files in the
        # compiler cache. Only the time is at stake, so the wait is bounded.
        folder = pathlib.Path(args.after)
        deadline = time.monotonic() + args.timeout
        while time.monotonic() < deadline:
            planned = folder / "planned"
            names = planned.read_text().split("\n") if planned.exists() else []
            if names and names[0] == args.run:
                needed = product_builds([name for name in names[1:] if name], row["test"])
                if all((folder / name).exists() for name in needed):
                    return
            time.sleep(2)
        report(f"[mutant] {row['id']} stopped waiting for the product build")

    def run_in_slot(row):
        if args.after:
            wait_for_product(row)
        slots.acquire()
        try:
            report(f"[mutant] {row['id']} started ({row['test']})")
            return run_one(row)
        finally:
            slots.release()

    results = []
    base.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows) or 1) as pool:
        futures = [pool.submit(run_in_slot, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, cpu = future.result()
            results.append((row, verdict))
            report(f"[mutant] {row['id']} {row['unit']} {row['file']}:{row['line']} {row['test']} {verdict}, "
                   f"{cpu:.1f} s CPU")
    slots.close()
    results.sort(key=lambda result: result[0]["id"])
    killed = sum(1 for _, verdict in results if verdict.startswith("killed"))
    not_run = [row["id"] for row, verdict in results if verdict.startswith("not run")]
    survived = [row["id"] for row, verdict in results if verdict.startswith("survived")]
    waived = set(args.waive.split(",")) if args.waive else set()
    proved = set(args.proved.split(",")) if args.proved else set()
    known = known_survivors()
    for name in survived:
        if name in waived:
            print(f"waived: {name}")
        elif name in proved:
            print(f"proved equivalent: {name}")
        elif name in known:
            print(f"known issue: {name}: {known[name]}")
    failing = [name for name in survived if name not in waived | proved and name not in known]
    print(f"{killed} passed, {len(set(survived) - waived - proved) + len(not_run)} failed")
    if failing:
        print("unlisted survivors: " + ", ".join(failing))
    if not_run:
        print("not run: " + ", ".join(not_run))
    return 1 if failing or not_run else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--kind", choices=["control", "data", "both"], default="both",
                             help="draw only control or only data faults, or half of each")
    draw_parser.add_argument("--changed-since", help="draw only lines added or changed since this revision")
    draw_parser.add_argument("files", nargs="+")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    run_parser.add_argument("--waive", default=os.environ.get("MUTANT_WAIVE", ""))
    run_parser.add_argument("--proved", default=os.environ.get("MUTANT_PROVED", ""))
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--keep", action="store_true")
    run_parser.add_argument("--table", default=str(TABLE))
    run_parser.add_argument("--jobs", type=int, default=4, help="faults at once when make gives no job slots")
    run_parser.add_argument("--times", help="CPU seconds of each test, to start the longest first")
    run_parser.add_argument("--after", help="folder where the test runner marks the tests it has finished")
    run_parser.add_argument("--run", default="", help="name of the test run to wait for")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
