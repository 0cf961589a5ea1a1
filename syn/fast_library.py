#!/usr/bin/env python3
"""Fast-corner cell library with the slow corner's arcs."""
import argparse
import gzip
import pathlib
import re
import sys

GROUP_START = re.compile(r"^\s*(\w+)\s*\(([^)]*)\)\s*\{\s*$")
GROUP_END = re.compile(r"^\s*\}\s*$")
ATTRIBUTE = re.compile(r'^\s*(\w+)\s*:\s*"?([^";]*)"?\s*;\s*$')
TABLES = ("cell_rise", "cell_fall", "rise_transition", "fall_transition")


class LibraryError(Exception):
    pass


class Group:
    def __init__(self, kind, name, first):
        self.kind = kind
        self.name = name.strip().strip('"')
        self.first = first
        self.last = None
        self.attributes = {}
        self.children = []

    def find(self, kind):
        return [child for child in self.children if child.kind == kind]


def read_lines(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as stream:
        return stream.read().splitlines()


def parse(path, lines):
    root = Group("root", "", 0)
    stack = [root]
    table = None
    for number, line in enumerate(lines):
        if match := GROUP_START.match(line):
            group = Group(match.group(1), match.group(2), number)
            stack[-1].children.append(group)
            stack.append(group)
        elif GROUP_END.match(line):
            if len(stack) == 1:
                raise LibraryError(f"{path}:{number + 1}: unbalanced closing brace")
            stack.pop().last = number
        elif match := ATTRIBUTE.match(line):
            stack[-1].attributes[match.group(1)] = match.group(2).strip()
    if len(stack) != 1:
        raise LibraryError(f"{path}: {len(stack) - 1} groups left open at the end")
    return root


def table_values(lines, table):
    text = " ".join(lines[table.first:table.last + 1])
    found = {}
    for key in ("index_1", "index_2", "values"):
        match = re.search(key + r"\s*\((.*?)\)\s*;", text)
        if not match:
            raise LibraryError(f"table {table.kind} at line {table.first + 1} has no {key}")
        found[key] = [float(value) for value in re.findall(r"-?\d+(?:\.\d*)?(?:[eE]-?\d+)?", match.group(1))]
    return found


def arc_key(timing):
    attributes = timing.attributes
    return (attributes.get("related_pin"), attributes.get("timing_sense"), attributes.get("timing_type"),
            attributes.get("when"))


def describe(pin, key):
    related, sense, kind, when = key
    condition = f" when {when}" if when else " unconditional"
    return f"{related} to {pin} {sense} {kind}{condition}"


def cells_of(root):
    libraries = root.find("library")
    if len(libraries) != 1:
        raise LibraryError(f"expected one library group, found {len(libraries)}")
    return {cell.name: cell for cell in libraries[0].find("cell")}


def check_bounded(lines, extra, kept, label):
    # Check that every point of the extra arc lies within the kept arcs of the same pins
    for kind in TABLES:
        extra_tables = extra.find(kind)
        kept_tables = [table for timing in kept for table in timing.find(kind)]
        if len(extra_tables) != 1 or not kept_tables:
            raise LibraryError(f"{label}: no {kind} table to compare")
        extra_values = table_values(lines, extra_tables[0])
        kept_values = [table_values(lines, table) for table in kept_tables]
        for values in kept_values:
            if values["index_1"] != extra_values["index_1"] or values["index_2"] != extra_values["index_2"]:
                raise LibraryError(f"{label}: {kind} tables have different indexes")
        for point, value in enumerate(extra_values["values"]):
            low = min(values["values"][point] for values in kept_values)
            high = max(values["values"][point] for values in kept_values)
            if not low <= value <= high:
                raise LibraryError(f"{label}: {kind} point {point} is {value}, outside {low} to {high}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--slow", required=True, type=pathlib.Path, help="library of the slow corner")
    parser.add_argument("--fast", required=True, type=pathlib.Path, help="library of the fast corner")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    try:
        slow_lines = read_lines(args.slow)
        fast_lines = read_lines(args.fast)
        slow_cells = cells_of(parse(args.slow, slow_lines))
        fast_cells = cells_of(parse(args.fast, fast_lines))
        print(f"[fast library] {len(fast_cells)} cells in {args.fast.name}, {len(slow_cells)} in {args.slow.name}")

        # Compare the arcs of every output pin cell by cell
        dropped = []
        if set(slow_cells) != set(fast_cells):
            raise LibraryError(f"cells differ: {sorted(set(slow_cells) ^ set(fast_cells))}")
        for name, fast_cell in fast_cells.items():
            slow_pins = {pin.name: pin for pin in slow_cells[name].find("pin")}
            for pin in fast_cell.find("pin"):
                slow_keys = {arc_key(timing) for timing in slow_pins[pin.name].find("timing")}
                fast_timings = pin.find("timing")
                fast_keys = {arc_key(timing) for timing in fast_timings}
                for key in slow_keys - fast_keys:
                    raise LibraryError(f"{name}: arc {describe(pin.name, key)} has no fast model")
                for timing in fast_timings:
                    key = arc_key(timing)
                    if key in slow_keys:
                        continue
                    label = f"{name} {describe(pin.name, key)}"
                    kept = [other for other in fast_timings
                            if arc_key(other) in slow_keys and arc_key(other)[0] == key[0]]
                    check_bounded(fast_lines, timing, kept, label)
                    dropped.append((timing.first, timing.last))
                    print(f"[fast library] dropped {label}, bounded by {len(kept)} kept arcs")
    except (LibraryError, OSError, KeyError, ValueError) as error:
        print(f"[fast library] FAIL: {error}")
        return 1

    # Write the library without the dropped arcs
    skip = set()
    for first, last in dropped:
        skip.update(range(first, last + 1))
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("".join(line + "\n" for number, line in enumerate(fast_lines) if number not in skip))
    print(f"[fast library] {len(dropped)} arcs dropped, written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
