#!/usr/bin/env python3
"""Run make test targets one by one and print a summary line."""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import threading
import time


def known_failures(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--first", help="make target to build before any test")
    parser.add_argument("--first-needed-by", default="", help="tests that fail when that build fails")
    parser.add_argument("--coverage-data", help="folder of the runs' coverage data, emptied first")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    known = known_failures(pathlib.Path(args.known))
    logs = pathlib.Path(args.logs)
    logs.mkdir(parents=True, exist_ok=True)
    passed, failed, known_failed, fixed = [], [], [], []

    # Start the coverage data afresh, so that every file in it comes from this run
    if args.coverage_data:
        data = pathlib.Path(args.coverage_data)
        shutil.rmtree(data, ignore_errors=True)
        data.mkdir(parents=True)

    # Build the shared testbench beside the first tests; the tests that need it wait for it
    needs_first = set(args.first_needed_by.split()) if args.first else set()
    first_done = threading.Event()
    first_ok = [True]

    def build_first():
        print(f"[test] building {args.first}", flush=True)
        log = logs / f"{args.first}.log"
        with log.open("w") as out:
            result = subprocess.run(["make", "--no-print-directory", args.first], stdout=out,
                                    stderr=subprocess.STDOUT)
        if result.returncode != 0:
            first_ok[0] = False
            print(f"[test] {args.first} FAILED, log {log}", flush=True)
            for line in log.read_text().splitlines()[-25:]:
                print(f"    {line}")
        else:
            print(f"[test] {args.first} built", flush=True)
        first_done.set()

    if args.first:
        threading.Thread(target=build_first, daemon=True).start()
    else:
        first_done.set()

    def run_one(name):
        log = logs / f"{name}.log"
        start = time.time()
        if name in needs_first:
            first_done.wait()
            if not first_ok[0]:
                log.write_text(f"not run: {args.first} failed\n")
                return name, False, 0.0, log
        print(f"[test] {name} started", flush=True)
        with log.open("w") as out:
            try:
                result = subprocess.run(["make", "--no-print-directory", f"test-{name}"],
                                        stdout=out, stderr=subprocess.STDOUT,
                                        timeout=args.timeout)
                ok = result.returncode == 0
            except subprocess.TimeoutExpired:
                out.write(f"\ntimed out after {args.timeout} s\n")
                ok = False
        return name, ok, time.time() - start, log

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, ok, seconds, log in pool.map(run_one, args.tests):
            if ok and name in known:
                fixed.append(name)
                passed.append(name)
                print(f"[test] {name} passed ({seconds:.0f} s), listed as a known failure", flush=True)
            elif ok:
                passed.append(name)
                print(f"[test] {name} passed ({seconds:.0f} s)", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"[test] {name} FAILED ({seconds:.0f} s), known issue: {known[name]}", flush=True)
            else:
                failed.append(name)
                print(f"[test] {name} FAILED ({seconds:.0f} s), log {log}", flush=True)
                for line in log.read_text().splitlines()[-25:]:
                    print(f"    {line}")

    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in fixed:
        print(f"note: {name} passes but is listed in {args.known}")
    if args.coverage_data:
        (pathlib.Path(args.coverage_data) / "complete").write_text(" ".join(args.tests) + "\n")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    if known_failed:
        print(f"({len(known_failed)} of the failures are listed known issues)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
