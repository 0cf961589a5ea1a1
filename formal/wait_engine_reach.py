#!/usr/bin/env python3
# Reachable states of the engine lemma

import argparse
from collections import deque

# Small build and the field order of the state key, most significant first
ROWS, COLS, ROW_PARITY, COL_PARITY = 24, 20, 4, 6
FIELDS = (
    ("running", 1), ("kes_busy", 1), ("kes_iteration", 3), ("kes_first", 1), ("kes_kind", 1),
    ("kes_out", 1), ("kes_out_first", 1), ("kes_first_pending", 2), ("kes_later_pending", 2),
    ("first_place", 1), ("later_place", 2), ("chien_busy", 1), ("chien_group", 3),
    ("chien_first", 1), ("chien_kind", 1), ("eval", 1), ("eval_last", 1), ("eval_first", 1),
    ("invert", 1), ("invert_last", 1), ("invert_first", 1), ("value", 1), ("value_last", 1),
    ("value_first", 1), ("collect", 1), ("collect_first", 1), ("chien_out", 1),
    ("chien_out_first", 1), ("chien_later_pending", 2), ("result_place", 2), ("pass", 1),
    ("row_pass", 1), ("read_pending", 1), ("job_valid", 1), ("issued", 5), ("window_left", 4),
    ("accepted", 5), ("offered", 1), ("since_offer", 5), ("solver_wait", 4), ("chien_wait", 4),
)
NAMES = [name for name, _ in FIELDS]
INDEX = {name: position for position, name in enumerate(NAMES)}

# Fields that hold no meaning while their stage is empty, with the flag that qualifies them
QUALIFIED = {
    "kes_busy": ("kes_iteration", "kes_first", "kes_kind"),
    "kes_out": ("kes_out_first",),
    "chien_busy": ("chien_group", "chien_first", "chien_kind"),
    "eval": ("eval_last", "eval_first"),
    "invert": ("invert_last", "invert_first"),
    "value": ("value_last", "value_first"),
    "collect": ("collect_first",),
    "chien_out": ("chien_out_first",),
}


class Geometry:
    def __init__(self, lanes, first_pass):
        self.lanes = lanes
        self.first_pass = first_pass

    def codewords(self, row):
        return ROWS if row else COLS

    def parity(self, row):
        return ROW_PARITY if row else COL_PARITY

    def groups(self, row):
        length = COLS if row else ROWS
        return (length + self.lanes - 1) // self.lanes

    def window(self, row):
        return 2 * self.parity(row)


def canonical(state):
    state = dict(state)
    for flag, fields in QUALIFIED.items():
        if not state[flag]:
            for field in fields:
                state[field] = 0
    return state


def step(geometry, state, pass_in, offer_in, row_pass_in):
    s = state
    nxt = dict(s)
    row = row_pass_in
    codewords = geometry.codewords(row)
    running = s["running"]

    # Solver input, pass-1 rows first
    first_room = s["first_place"] + s["kes_first_pending"] < 1
    later_room = s["later_place"] + s["kes_later_pending"] < 2
    last_iteration = s["kes_busy"] and s["kes_iteration"] == geometry.parity(s["kes_kind"] == 0) - 1
    kes_ready = running and (not s["kes_busy"] or last_iteration)
    take_first = offer_in and first_room
    take_later = s["job_valid"] and not offer_in and later_room
    first_ready = kes_ready and first_room
    job_ready = kes_ready and later_room and not offer_in
    kes_accept = (take_first or take_later) and kes_ready

    # Chien input, pass-1 rows first, later words only with a result place reserved
    result_room = s["result_place"] + s["chien_later_pending"] < 2
    final_group = s["chien_busy"] and s["chien_group"] == geometry.groups(s["chien_kind"] == 0) - 1
    chien_ready = running and (not s["chien_busy"] or final_group)
    first_pop = chien_ready and s["first_place"] > 0
    later_pop = chien_ready and s["first_place"] == 0 and s["later_place"] > 0 and result_room
    later_result = s["chien_out"] and not s["chien_out_first"]

    # Corrector contract and the model's counts
    issue = pass_in and s["issued"] < codewords and not s["read_pending"] and (
        not s["job_valid"] or job_ready)
    accept = running and s["window_left"] == 0 and s["result_place"] > 0
    waiting = pass_in and s["window_left"] == 0 and not accept and s["accepted"] < codewords

    # Step the solver
    if kes_accept:
        nxt.update(kes_busy=1, kes_iteration=0, kes_first=int(take_first),
                   kes_kind=0 if take_first or row else 1)
    elif last_iteration:
        nxt["kes_busy"] = 0
    elif s["kes_busy"]:
        nxt["kes_iteration"] = s["kes_iteration"] + 1
    nxt["kes_out"] = int(last_iteration)
    if last_iteration:
        nxt["kes_out_first"] = s["kes_first"]
    out_first = s["kes_out"] and s["kes_out_first"]
    out_later = s["kes_out"] and not s["kes_out_first"]
    nxt["kes_first_pending"] = s["kes_first_pending"] + (kes_accept and take_first) - out_first
    nxt["kes_later_pending"] = s["kes_later_pending"] + (kes_accept and not take_first) - out_later
    nxt["first_place"] = s["first_place"] + out_first - first_pop
    nxt["later_place"] = s["later_place"] + out_later - later_pop

    # Step the Chien search and its pipeline
    if first_pop or later_pop:
        nxt.update(chien_busy=1, chien_group=0, chien_first=int(first_pop),
                   chien_kind=0 if first_pop or row else 1)
    elif final_group:
        nxt["chien_busy"] = 0
    elif s["chien_busy"]:
        nxt["chien_group"] = s["chien_group"] + 1
    nxt.update(eval=s["chien_busy"], eval_last=int(final_group), eval_first=s["chien_first"])
    nxt.update(invert=s["eval"], invert_last=s["eval_last"], invert_first=s["eval_first"])
    nxt.update(value=s["invert"], value_last=s["invert_last"], value_first=s["invert_first"])
    nxt["collect"] = int(s["value"] and s["value_last"])
    if s["value"] and s["value_last"]:
        nxt["collect_first"] = s["value_first"]
    nxt["chien_out"] = s["collect"]
    if s["collect"]:
        nxt["chien_out_first"] = s["collect_first"]
    nxt["chien_later_pending"] = s["chien_later_pending"] + later_pop - later_result
    nxt["result_place"] = s["result_place"] + later_result - accept

    # Step the environment
    nxt["running"] = 1
    nxt["pass"] = int(pass_in)
    nxt["row_pass"] = int(row)
    nxt["read_pending"] = int(issue)
    if s["read_pending"]:
        nxt["job_valid"] = 1
    elif job_ready:
        nxt["job_valid"] = 0
    nxt["issued"] = s["issued"] + issue if pass_in else 0
    if accept:
        nxt["window_left"] = geometry.window(row) - 1
    elif s["window_left"]:
        nxt["window_left"] = s["window_left"] - 1
    nxt["accepted"] = s["accepted"] + accept if pass_in else 0
    nxt["offered"] = int(offer_in and not first_ready)
    if offer_in and not s["offered"]:
        nxt["since_offer"] = 1
    elif s["since_offer"] < COLS:
        nxt["since_offer"] = s["since_offer"] + 1
    nxt["solver_wait"] = s["solver_wait"] + 1 if offer_in and first_room and not first_ready else 0
    nxt["chien_wait"] = s["chien_wait"] + 1 if s["first_place"] and not first_pop else 0
    waits = int(waiting) if pass_in else None
    return canonical(nxt), waits


def inputs(geometry, state):
    codewords = geometry.codewords(state["row_pass"])
    for pass_in in (0, 1):
        # Open a pass only with the window run out and no job, close it once every result is taken
        if not state["pass"] and pass_in and (
                state["window_left"] or state["read_pending"] or state["job_valid"]):
            continue
        if state["pass"] and not pass_in and state["accepted"] != codewords:
            continue
        for row in ((state["row_pass"],) if state["pass"] else (0, 1)):
            # Engine 1 has no pass-1 port and is offered no rows
            for offer in ((0, 1) if geometry.first_pass else (0,)):
                # Hold an offered row until taken, and offer at most one per row time
                if state["offered"] and not offer:
                    continue
                if offer and not state["offered"] and state["since_offer"] != COLS:
                    continue
                yield pass_in, offer, row


def explore(geometry):
    reset = canonical({name: 0 for name in NAMES} | {"since_offer": COLS})
    key = tuple(reset[name] for name in NAMES)
    most_waited = {key: 0}
    pending = deque([key])

    # Keep the largest wait count per state, and revisit a state whenever it grows
    while pending:
        key = pending.popleft()
        state = dict(zip(NAMES, key))
        waited = most_waited[key]
        for pass_in, offer, row in inputs(geometry, state):
            nxt, waits = step(geometry, state, pass_in, offer, row)
            nxt_key = tuple(nxt[name] for name in NAMES)
            nxt_waited = waited + waits if waits is not None else 0
            if most_waited.get(nxt_key, -1) < nxt_waited:
                most_waited[nxt_key] = nxt_waited
                pending.append(nxt_key)
    return most_waited


def pack(key):
    value = 0
    for (name, width), field in zip(FIELDS, key):
        assert 0 <= field < 1 << width, f"{name} = {field} does not fit {width} bits"
        value = value << width | field
    return value


class Diagram:
    """Reduced decision diagram over the bits of the packed key, most significant bit on top.

    A leaf holds the largest wait count of a state, and None stands for an unreachable key.
    """

    def __init__(self, width, table):
        self.width = width
        self.nodes = []
        self.unique = {}
        self.root = self.build(sorted(table.items()), width - 1)

    def build(self, items, bit):
        if not items:
            return None
        if bit < 0:
            return ("leaf", items[0][1])
        low = [item for item in items if not item[0] >> bit & 1]
        high = [item for item in items if item[0] >> bit & 1]
        low_child = self.build(low, bit - 1)
        high_child = self.build(high, bit - 1)
        if low_child == high_child:
            return low_child
        node = (bit, low_child, high_child)
        if node not in self.unique:
            self.unique[node] = ("node", len(self.nodes))
            self.nodes.append(node)
        return self.unique[node]

    def bound(self, value):
        reference = self.root
        while reference is not None and reference[0] == "node":
            bit, low_child, high_child = self.nodes[reference[1]]
            reference = high_child if value >> bit & 1 else low_child
        return None if reference is None else reference[1]


def check_diagram(diagram, table, width):
    # Compare every state and a sample of keys one bit away from a state
    for value, waited in table.items():
        assert diagram.bound(value) == waited, f"state {value:x} reads {diagram.bound(value)}"
    neighbours = 0
    for value in list(table)[::7]:
        for bit in range(width):
            other = value ^ 1 << bit
            if other not in table:
                assert diagram.bound(other) is None, f"key {other:x} reads as reachable"
                neighbours += 1
    print(f"[wait-reach] diagram agrees with the table on {len(table)} states "
          f"and {neighbours} unreachable keys", flush=True)


def write_diagram(diagram, most, width, path):
    # Number the nodes bit by bit from the bottom, so each bit drives one slice
    by_bit = {}
    for node in diagram.nodes:
        by_bit.setdefault(node[0], []).append(node)
    position = {}
    for bit in sorted(by_bit):
        for node in by_bit[bit]:
            position[diagram.unique[node]] = len(position)

    def signal(reference):
        if reference is None:
            return "1'b0"
        if reference[0] == "leaf":
            return f"reach_allowed[{reference[1]}]"
        return f"reach_node[{position[reference]}]"

    lines = [
        "// Reachable states of the engine lemma, written by wait_engine_reach.py",
        "",
        "// The harness drives reach_key and reach_waited and reads reach_ok. The states form a",
        "// decision diagram over the key bits, which the solvers take far faster than one case per",
        "// state.",
        f"localparam int unsigned REACH_W = {width};",
        "",
        "logic [REACH_W-1:0] reach_key;",
        "logic [9:0] reach_waited;",
        f"logic [{most}:0] reach_allowed;",
        f"logic [{len(diagram.nodes) - 1}:0] reach_node;",
        "",
        f"for (genvar count = 0; count <= {most}; count++) begin : g_reach_allowed",
        "  assign reach_allowed[count] = reach_waited <= 10'(count);",
        "end",
        "",
    ]
    for bit in sorted(by_bit):
        nodes = by_bit[bit]
        first = position[diagram.unique[nodes[0]]]
        last = position[diagram.unique[nodes[-1]]]
        high = ", ".join(signal(node[2]) for node in reversed(nodes))
        low = ", ".join(signal(node[1]) for node in reversed(nodes))
        lines.append(f"assign reach_node[{last}:{first}] = reach_key[{bit}] ? {{{high}}} : {{{low}}};")
    lines += ["", f"assign reach_ok = {signal(diagram.root)};", ""]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=4)
    parser.add_argument("--engine", type=int, choices=(0, 1), default=0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    geometry = Geometry(args.lanes, args.engine == 0)

    print(f"[wait-reach] exploring engine {args.engine} with {args.lanes} Chien lanes", flush=True)
    most_waited = explore(geometry)
    for row, kind in ((1, "row"), (0, "column")):
        largest = max(waited for key, waited in most_waited.items()
                      if key[INDEX["pass"]] and key[INDEX["row_pass"]] == row)
        print(f"[wait-reach] {kind} pass: at most {largest} waits")

    # Write the table as a decision diagram over the packed state key
    width = sum(width for _, width in FIELDS)
    table = {pack(key): waited for key, waited in most_waited.items()}
    diagram = Diagram(width, table)
    check_diagram(diagram, table, width)
    write_diagram(diagram, max(table.values()), width, args.out)
    print(f"[wait-reach] wrote {len(table)} states of {width} bits as {len(diagram.nodes)} nodes "
          f"to {args.out}")


if __name__ == "__main__":
    main()
