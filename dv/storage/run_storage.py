#!/usr/bin/env python3
"""Storage unit tests: buffer pool, syndrome store and memory parts in Verilator."""
import argparse
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
FILE_LIST = "dv/storage/storage.f"

# Testbench builds: name, top module, parameters
BUILDS = [
    ("pool", "tb_buffer_pool", []),
    ("store", "tb_syndrome_store", []),
    ("store_small", "tb_syndrome_store", ["-GSMALL=1"]),
    ("parts", "tb_storage_parts", []),
]

# Normal runs: build, seed
RUNS = [
    ("pool", 1),
    ("pool", 3),
    ("store", 1),
    ("store", 7),
    ("store_small", 3),
    ("parts", 1),
    ("parts", 5),
]

# Protocol errors that an assertion must catch: action, assertion
ILLEGAL = [
    ("alloc_clearing", "a_alloc_free"),
    ("fill_done_free", "a_fill_done_filling"),
    ("ingest_free", "a_ingest_owner"),
    ("drain_done_free", "a_drain_done_draining"),
    ("dma_clearing", "a_dma_owner"),
]


def build(name, top, params, out_dir, coverage, jobs):
    obj = out_dir / name
    command = [
        "verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "-Irtl", "-CFLAGS", "-O1",
        "-f", FILE_LIST, f"dv/storage/{top}.sv",
        "--top-module", top, "-Mdir", str(obj), "-o", top,
    ] + params
    if coverage:
        command += ["--coverage-line", "--coverage-toggle"]
    print(f"[storage] building {name}", flush=True)
    log = out_dir / f"build_{name}.log"
    with log.open("w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"[storage] build of {name} FAILED, log {log}", flush=True)
        return None
    return obj / top


def run(binary, seed, extra, log, coverage_file):
    command = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+seed={seed}"] + extra
    if coverage_file:
        command.append(f"+verilator+coverage+file+{coverage_file}")
    with log.open("w") as out:
        result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                timeout=1200)
    return result.returncode, log.read_text()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/storage")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--stage", choices=["build", "run", "all"], default="all")
    args = parser.parse_args()

    out_dir = (ROOT / args.out).resolve()
    out_dir.mkdir(parents=True, exist_ok=True)
    passed = 0
    failed = 0

    binaries = {}
    for name, top, params in BUILDS:
        if args.stage == "run":
            binary = out_dir / name / top
            binaries[name] = binary if binary.exists() else None
        else:
            binaries[name] = build(name, top, params, out_dir, args.coverage, args.jobs)
    if args.stage == "build":
        built = all(binary is not None for binary in binaries.values())
        print(f"[storage] {'all builds done' if built else 'a build FAILED'}", flush=True)
        return 0 if built else 1

    for name, seed in RUNS:
        label = f"{name} seed {seed}"
        binary = binaries[name]
        if binary is None:
            print(f"[storage] {label} FAILED, not built", flush=True)
            failed += 1
            continue
        coverage_file = out_dir / f"coverage_{name}_{seed}.dat" if args.coverage else None
        code, text = run(binary, seed, [], out_dir / f"{name}_{seed}.log", coverage_file)
        summary = [line for line in text.splitlines() if line.endswith(" failed")]
        if code == 0 and summary and summary[-1].endswith(" 0 failed"):
            print(f"[storage] {label} passed: {summary[-1].split('] ')[-1]}", flush=True)
            passed += 1
        else:
            print(f"[storage] {label} FAILED (exit {code}), log {out_dir}/{name}_{seed}.log",
                  flush=True)
            failed += 1

    # Every illegal action must stop the run through its own assertion
    for action, assertion in ILLEGAL:
        label = f"illegal {action}"
        binary = binaries["pool"]
        if binary is None:
            print(f"[storage] {label} FAILED, not built", flush=True)
            failed += 1
            continue
        log = out_dir / f"illegal_{action}.log"
        code, text = run(binary, 1, [f"+illegal={action}"], log, None)
        if code != 0 and assertion in text and "Assertion failed" in text:
            print(f"[storage] {label} passed: caught by {assertion}", flush=True)
            passed += 1
        else:
            print(f"[storage] {label} FAILED: {assertion} did not fire, log {log}", flush=True)
            failed += 1

    print(f"{passed} passed, {failed} failed", flush=True)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
