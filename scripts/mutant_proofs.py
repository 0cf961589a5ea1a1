#!/usr/bin/env python3
"""Equivalence proofs of surviving planted faults"""
import argparse
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

from mutants import ROOT, locate, read_table


def stage(row, tree):
    # Copy the sources the proofs read
    if tree.exists():
        shutil.rmtree(tree)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, tree / folder)

    # Apply the fault to a renamed copy of the module
    # The copy exists only in the staged tree, so the product RTL is never changed.
    source = ROOT / row["file"]
    lines = source.read_text().splitlines()
    number = locate(lines, int(row["line"]), row["old"])
    if number is None:
        raise RuntimeError(f"line of {row['id']} not found in {row['file']}")
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    module = source.stem
    renamed = [re.sub(rf"^module {module}\b", f"module {module}_mutant", text) for text in lines]
    if renamed == lines:
        raise RuntimeError(f"module {module} not found in {row['file']}")
    target = tree / "rtl" / f"{module}_mutant.sv"
    target.write_text("\n".join(renamed) + "\n")
    return number


def prove(row, build, timeout):
    name = f"mutant_{row['id'].lower()}"
    proof = ROOT / "formal" / f"{name}.sby"
    if not proof.exists():
        return "no proof", 0.0
    # Stage the tree and run the miter there
    tree = build / "tree"
    number = stage(row, tree)
    print(f"[mutant-proof] {row['id']} {row['file']}:{number}: {row['old']} -> {row['new']}", flush=True)
    start = time.monotonic()
    # Run the proof in a process group of its own, so a time-out also stops the solvers it started
    process = subprocess.Popen(["sby", "-f", f"{name}.sby", "-d", str(build / "run")], cwd=tree / "formal",
                               stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "timed out", time.monotonic() - start
    elapsed = time.monotonic() - start
    # Accept only a finished proof
    (build / "sby.log").write_text(stdout + stderr)
    status = stdout.strip().splitlines()[-1] if stdout.strip() else "no output"
    if process.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", status):
        return "proved equivalent", elapsed
    return f"not proved: {status}", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    # Prove each listed fault in turn
    rows = {row["id"]: row for row in read_table()}
    passed = failed = 0
    for mutant in [name for item in args.ids for name in item.split(",") if name]:
        if mutant not in rows:
            verdict, elapsed = "not in the mutant table", 0.0
        else:
            verdict, elapsed = prove(rows[mutant], pathlib.Path(args.build) / f"mutant_{mutant.lower()}",
                                     args.timeout)
        print(f"[mutant-proof] {mutant} {verdict} ({elapsed:.0f} s)", flush=True)
        if verdict == "proved equivalent":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
