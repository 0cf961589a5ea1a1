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

    # Write the table as one function over the packed state key
    width = sum(width for _, width in FIELDS)
    lines = [
        "// Reachable states of the engine lemma, written by wait_engine_reach.py",
        "",
        f"localparam int unsigned REACH_W = {width};",
        "",
        "function automatic logic reachable(input logic [REACH_W-1:0] key, input logic [9:0] waited);",
        "  case (key)",
    ]
    for key in sorted(most_waited, key=pack):
        lines.append(f"    {width}'h{pack(key):x}: return waited <= 10'd{most_waited[key]};")
    lines += ["    default: return 1'b0;", "  endcase", "endfunction", ""]
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
    print(f"[wait-reach] wrote {len(most_waited)} states of {width} bits to {args.out}")


if __name__ == "__main__":
    main()
