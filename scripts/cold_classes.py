#!/usr/bin/env python3
"""Move generated classes that hold little but initial-block coroutines to the slow compile list."""
import argparse
import pathlib
import re
import sys

COROUTINE = re.compile(r"^VlCoroutine \S+___eval_initial__")


def coroutine_share(path):
    # Count the lines inside initial-block coroutines against the whole file
    total = inside = 0
    within = False
    for line in path.read_text(errors="replace").splitlines():
        total += 1
        if COROUTINE.match(line):
            within = True
        if within:
            inside += 1
            if line == "}":
                within = False
    return inside / total if total else 0.0


def class_list(text, name):
    match = re.search(rf"^{name} \+= \\\n((?:  \S+ \\\n)*)", text, re.M)
    if not match:
        sys.exit(f"no {name} list in the class list")
    return match, match.group(1).split()[::2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("classes_mk", help="the class list that Verilator wrote, rewritten in place")
    parser.add_argument("--share", type=float, default=0.5, help="coroutine share that makes a class cold")
    args = parser.parse_args()
    path = pathlib.Path(args.classes_mk)
    text = path.read_text()

    # Keep the design's evaluation at full optimization and compile the test sequences as start-up code
    _, fast = class_list(text, "VM_CLASSES_FAST")
    _, slow = class_list(text, "VM_CLASSES_SLOW")
    cold = [name for name in fast if coroutine_share(path.parent / f"{name}.cpp") > args.share]
    lists = {"VM_CLASSES_FAST": [name for name in fast if name not in cold], "VM_CLASSES_SLOW": slow + cold}

    # Rewrite both lists in place
    for name, items in lists.items():
        match, _ = class_list(text, name)
        block = f"{name} += \\\n" + "".join(f"  {item} \\\n" for item in items)
        text = text[:match.start()] + block + text[match.end():]
    path.write_text(text)
    print(f"[build] {len(cold)} of {len(fast)} fast classes compiled as start-up code")


if __name__ == "__main__":
    main()
