#!/usr/bin/env python3
"""Run make test targets side by side and print a summary line."""
import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from jobslots import Lent, Slots


def known_failures(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


DELIVERED_PASSED = re.compile(r"\[delivered\] [1-9]\d* blocks checked, \d+ bytes differ, all in failed rows or columns")


def delivered_passed(log):
    """Whether every delivered-bytes summary in the log checked some blocks and found no fault."""
    lines = [line for line in log.read_text(errors="replace").splitlines()
             if line.startswith("[delivered] ") and " blocks checked, " in line]
    return bool(lines) and all(DELIVERED_PASSED.fullmatch(line) for line in lines)


def test_times(path):
    times = {}
    if path and path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) >= 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--logs", default="build/logs")
    # Stop a target only as a last resort, because the cycle watchdog of every testbench ends a hung
    # simulation. The limit is more than twice the time of a top-level build pinned to two cores beside
    # another build on a loaded machine, and longer than the whole test command may take.
    parser.add_argument("--timeout", type=int, default=7200, help="wall-clock seconds of one target")
    parser.add_argument("--jobs", type=int, default=3, help="tests at once when make gives no job slots")
    parser.add_argument("--build-jobs", type=int, default=4, help="job slots that a shared build compiles in")
    parser.add_argument("--times", help="CPU seconds of each test, to start the longest first")
    parser.add_argument("--first", help="make target to build before any test")
    parser.add_argument("--first-needed-by", default="", help="tests that fail when that build fails")
    parser.add_argument("--build", action="append", default=[],
                        help="further shared build and the tests that need it, as TARGET=TEST,TEST")
    parser.add_argument("--coverage-data", help="folder of the runs' coverage data, emptied first")
    parser.add_argument("--run", default="", help="name of this run in the list of planned work")
    parser.add_argument("--record-times", help="file to write the CPU seconds of each test of this run to")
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

    # List the planned work and mark each piece as it ends, so that the planted-fault runner can wait
    # for the product build that its own build would take from the compiler cache
    done = logs / "done"
    shutil.rmtree(done, ignore_errors=True)
    done.mkdir()
    builds = {}
    for item in args.build:
        target, _, needers = item.partition("=")
        builds[target] = set(needers.split(","))
    planned = [args.run] + ([args.first] if args.first else []) + list(builds) + args.tests
    (done / "planned.new").write_text("\n".join(planned) + "\n")
    (done / "planned.new").rename(done / "planned")

    # Order the work: the shared builds, then the longest tests, then the rest as given
    times = test_times(pathlib.Path(args.times) if args.times else None)
    if args.first:
        builds = {args.first: set(args.first_needed_by.split()), **builds}
    tests = list(dict.fromkeys(args.tests))
    order = sorted(range(len(tests)), key=lambda index: (-times.get(tests[index], 0.0), index))
    pending = list(builds) + [tests[index] for index in order]
    slots = Slots(args.jobs, keep_own=True)
    print(f"[test] {len(tests)} tests on {slots.describe()}", flush=True)

    # Under make -j a build's compiles would draw on the shared slots, where the tests, planted faults and
    # proofs take nearly every slot that frees, and a top-level build was left with one compile. So the
    # first build starts in this script's own slot, and each shared build is lent slots of its own up to
    # its share, ahead of the tests. Without make's slots each build compiles with JOBS at once.
    share = min(args.build_jobs, slots.total) if slots.shared else 1
    lent = {}

    state = threading.Condition()
    build_state = {target: {"done": False, "ok": True} for target in builds}

    def build_of(name):
        return next((target for target, needers in builds.items() if name in needers), None)

    cpu_seconds = {}

    # Stop a target with everything it started, because a compile or simulation left running would go on
    # loading the machine
    def stop(process):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    # Reap make with wait4, whose usage figures include every process that make waited for
    def run_make(name, target, log, pool=None):
        env, fds = None, ()
        if pool is not None:
            env, fds = dict(os.environ, MAKEFLAGS=pool.flags), pool.fds
        with log.open("w") as out:
            process = subprocess.Popen(["make", "--no-print-directory", target], stdout=out,
                                       stderr=subprocess.STDOUT, env=env, pass_fds=fds, start_new_session=True)
            running[process.pid] = process
            timer = threading.Timer(args.timeout, stop, (process,))
            timer.start()
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            timed_out = not timer.is_alive()
            timer.cancel()
            stop(process)
            running.pop(process.pid, None)
            cpu_seconds[name] = usage.ru_utime + usage.ru_stime
            if timed_out:
                out.write(f"\ntimed out after {args.timeout} s\n")
                return False
            return process.returncode == 0

    def report(name, ok, seconds, log):
        if ok and name in known:
            fixed.append(name)
            passed.append(name)
            print(f"[test] {name} passed ({seconds:.0f} s), listed as a known failure", flush=True)
        elif ok:
            passed.append(name)
            print(f"[test] {name} passed ({seconds:.0f} s)", flush=True)
        elif name in known and delivered_passed(log):
            known_failed.append(name)
            print(f"[test] {name} FAILED ({seconds:.0f} s), known issue: {known[name]}", flush=True)
        else:
            failed.append(name)
            if name in known:
                print(f"[test] {name} is a known issue, but its delivered-bytes check failed or did not run",
                      flush=True)
            print(f"[test] {name} FAILED ({seconds:.0f} s), log {log}", flush=True)
            for line in log.read_text().splitlines()[-25:]:
                print(f"    {line}", flush=True)

    def build_shared(target):
        start = time.time()
        print(f"[test] building {target}", flush=True)
        log = logs / f"{target}.log"
        pool = lent.get(target)
        ok = run_make(target, target, log, pool)
        with state:
            slots_used = 1
            if pool is not None:
                del lent[target]
                pool.close()
                slots_used += pool.count
                for _ in range(pool.count):
                    slots.release()
            if ok:
                print(f"[test] {target} built ({time.time() - start:.0f} s, {slots_used} job slots)", flush=True)
            else:
                print(f"[test] {target} FAILED, log {log}", flush=True)
                for line in log.read_text().splitlines()[-25:]:
                    print(f"    {line}", flush=True)
            build_state[target].update(done=True, ok=ok)
            state.notify_all()
        (done / target).touch()

    def run_one(name):
        try:
            if name in builds:
                build_shared(name)
                return
            start = time.time()
            print(f"[test] {name} started", flush=True)
            log = logs / f"{name}.log"
            ok = run_make(name, f"test-{name}", log)
            with state:
                report(name, ok, time.time() - start, log)
            (done / name).touch()
        finally:
            # Hand the slot straight on where a build waits for one
            with state:
                work = next_work()
                slots.release(keep=work is not None and work[1] in builds)
                state.notify_all()

    def ready(name):
        build = build_of(name)
        return build is None or build_state[build]["done"]

    # Take the shared builds in order: start one, lend it slots up to its share, then go on to the next.
    # The tests come after.
    def next_work():
        for target in builds:
            if target in pending:
                return "start", target
            if target in lent and lent[target].count < share - 1:
                return "lend", target
        name = next((name for name in pending if ready(name)), None)
        return ("start", name) if name else None

    # Kill every running target when the runner itself is stopped
    running = {}

    def interrupted(number, _):
        for process in list(running.values()):
            stop(process)
        sys.exit(128 + number)

    signal.signal(signal.SIGTERM, interrupted)
    signal.signal(signal.SIGINT, interrupted)

    # Start each test once a slot is free and the build it needs is done
    threads = []
    while pending or lent:
        with state:
            while next_work() is None and (pending or lent):
                slots.flush()
                state.wait()
            if not (pending or lent):
                break
        slots.acquire()
        with state:
            work = next_work()
            if work is None:
                slots.release()
                continue
            kind, name = work
            if kind == "lend":
                lent[name].lend()
                continue
            pending.remove(name)
            if name in builds and share > 1:
                lent[name] = Lent(slots.flags)
            build = build_of(name)
            if build is not None and not build_state[build]["ok"]:
                slots.release()
                log = logs / f"{name}.log"
                log.write_text(f"not run: {build} failed\n")
                report(name, False, 0.0, log)
                (done / name).touch()
                continue
        thread = threading.Thread(target=run_one, args=(name,), daemon=True)
        thread.start()
        threads.append(thread)
    for thread in threads:
        thread.join()
    slots.close()

    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in fixed:
        print(f"note: {name} passes but is listed in {args.known}")
    if args.record_times:
        lines = ["# CPU seconds of make test-NAME on one core, by which the runners start the longest work first.",
                 "# Written by scripts/run_tests.py --record-times in a run of make test."]
        lines += [f"{name} {seconds:.0f}" for name, seconds in
                  sorted(cpu_seconds.items(), key=lambda item: (-item[1], item[0]))]
        pathlib.Path(args.record_times).write_text("\n".join(lines) + "\n")
    if args.coverage_data:
        (pathlib.Path(args.coverage_data) / "complete").write_text(" ".join(args.tests) + "\n")
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    if known_failed:
        print(f"({len(known_failed)} of the failures are listed known issues)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
