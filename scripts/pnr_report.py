#!/usr/bin/env python3
"""Layout sign-off summary."""
import argparse
import filecmp
import pathlib
import re
import sys

SLACK = re.compile(r"^slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
RESET = re.compile(r"^reset (\w+) (setup|hold) (?:worst (-?[\d.]+)|untimed)$")
CLOCK = re.compile(r"^clock (\S+) period ([\d.]+)$")
CELLS = re.compile(r"^cells (\d+) macros (\d+)$")
AREA = re.compile(r"^area cells ([\d.]+) macros ([\d.]+) die ([\d.]+) by ([\d.]+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
PORTS = re.compile(r"^ports without delays (\d+) warnings (\d+)$")
DRC_START = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox = |comment:|cell:|layer:)")

# The timer gives a slack of 1e42 ps where no path is timed
UNTIMED_SLACK = 1e30


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def parse_signoff(path, corners):
    figures = {"slack": {}, "reset": {}, "clocks": {}}
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        if match := SLACK.match(line):
            corner, check, worst, total = match.groups()
            figures["slack"][(corner, check)] = (worst, float(total))
        elif match := RESET.match(line):
            corner, check, worst = match.groups()
            figures["reset"][(corner, check)] = worst
        elif match := CLOCK.match(line):
            figures["clocks"][match.group(1)] = float(match.group(2))
        elif match := CELLS.match(line):
            figures["cells"], figures["macros"] = (int(value) for value in match.groups())
        elif match := AREA.match(line):
            figures["cell_area"], figures["macro_area"], figures["die_width"], figures["die_height"] = (
                float(value) for value in match.groups())
        elif match := NETS.match(line):
            figures["nets"], figures["unrouted"] = (int(value) for value in match.groups())
        elif match := PORTS.match(line):
            figures["ports"], figures["port_warnings"] = (int(value) for value in match.groups())
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")

    # Check that every figure was there
    for key in ("cells", "cell_area", "nets", "ports"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
            if (corner, check) not in figures["reset"]:
                raise ReportError(f"{path}: no reset release {check} line at corner {corner}")
    return figures


def judge_slack(text):
    # Take the sign from the text, because a slack a few fs below zero is written as -0.00
    if text is None or float(text) >= UNTIMED_SLACK:
        return "untimed", False
    return f"{float(text):.1f} ps", not text.startswith("-")


def parse_clocks(text):
    clocks = {}
    for word in text.split():
        name, _, period = word.partition("=")
        try:
            clocks[name] = float(period)
        except ValueError:
            name = ""
        if not name:
            raise ReportError(f"stated clock {word!r} is not of the form NAME=PERIOD")
    if not clocks:
        raise ReportError("no stated clock")
    return clocks


def count_drc(path):
    violations = {}
    for number, line in enumerate(read_report(path), 1):
        if not line.strip():
            continue
        if match := DRC_START.match(line):
            kind = match.group(1).strip()
            violations[kind] = violations.get(kind, 0) + 1
        elif not DRC_DETAIL.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return violations


def scan_logs(folder, pattern):
    logs = sorted(folder.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {folder}")
    expression = re.compile(pattern)
    hits = {}
    for log in logs:
        count = sum(1 for line in log.read_text(errors="replace").splitlines() if expression.search(line))
        if count:
            hits[log.name] = count
    return len(logs), hits


def read_exit_status(path):
    lines = [line.strip() for line in read_report(path) if line.strip()]
    if len(lines) != 1 or not lines[0].isdigit():
        raise ReportError(f"{path}: expected one exit status, found {lines!r}")
    return int(lines[0])


def check_final_report(signoff, result_folder):
    # The final step writes the database first and signoff.txt last, and its log even when it stops, so
    # a later run of the flow takes the step as done and keeps the signoff.txt of an earlier layout.
    database = result_folder / "6_final.odb"
    if not database.is_file():
        raise ReportError(f"missing database {database}")
    if signoff.stat().st_mtime_ns < database.stat().st_mtime_ns:
        raise ReportError(f"{signoff} is older than {database}, "
                          "so the final report of this layout did not finish")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--layout", required=True, help="file holding the exit status of the layout flow")
    parser.add_argument("--reports", required=True, help="the flow's report folder")
    parser.add_argument("--results", required=True, help="the flow's result folder")
    parser.add_argument("--recheck-drc", required=True,
                        help="DRC report of the final layout against the platform's own abstracts")
    parser.add_argument("--corners", default="WC BC")
    parser.add_argument("--clocks", required=True, help="the stated clocks, as NAME=PERIOD in ps")
    parser.add_argument("--equivalence", required=True,
                        help="file holding the exit status of the equivalence check")
    parser.add_argument("--proved-netlist", required=True, help="the netlist that the equivalence check read")
    parser.add_argument("--logs", help="the flow's log folder")
    parser.add_argument("--skipped-arcs", help="pattern of the log line that reports a timing arc left out")
    args = parser.parse_args()
    reports = pathlib.Path(args.reports)
    result_folder = pathlib.Path(args.results)
    corners = args.corners.split()

    # Read the reports
    print(f"[pnr] reading {reports}")
    try:
        stated_clocks = parse_clocks(args.clocks)
        layout = read_exit_status(pathlib.Path(args.layout))
        if layout != 0:
            raise ReportError(f"the layout flow ended with exit status {layout}, "
                              "so its reports may be of an earlier layout")
        figures = parse_signoff(reports / "signoff.txt", corners)
        check_final_report(reports / "signoff.txt", result_folder)
        violations = count_drc(reports / "5_route_drc.rpt")
        recheck = pathlib.Path(args.recheck_drc)
        recheck_violations = count_drc(recheck)
        final_def = result_folder / "6_final.def"
        if not final_def.is_file():
            raise ReportError(f"missing layout {final_def}")
        if recheck.stat().st_mtime_ns < final_def.stat().st_mtime_ns:
            raise ReportError(f"{recheck} is older than {final_def}, so it checked an earlier layout")
        equivalence = read_exit_status(pathlib.Path(args.equivalence))
        routed = result_folder / "6_final.v"
        proved = pathlib.Path(args.proved_netlist)
        for netlist in (routed, proved):
            if not netlist.is_file():
                raise ReportError(f"missing netlist {netlist}")
        proved_routed = filecmp.cmp(routed, proved, shallow=False)
        if args.logs or args.skipped_arcs:
            if not (args.logs and args.skipped_arcs):
                raise ReportError("--logs and --skipped-arcs go together")
            log_count, skipped = scan_logs(pathlib.Path(args.logs), args.skipped_arcs)
    except ReportError as error:
        print(f"[pnr] {error}")
        print("0 passed, 1 failed")
        return 1

    # Judge each figure
    results = []
    drc_count = sum(violations.values())
    drc_kinds = ", ".join(f"{kind} {count}" for kind, count in sorted(violations.items()))
    results.append((f"routed nets {figures['nets'] - figures['unrouted']} of {figures['nets']}",
                    figures["unrouted"] == 0))
    results.append((f"router DRC violations {drc_count}" + (f" ({drc_kinds})" if drc_kinds else ""),
                    drc_count == 0))
    recheck_count = sum(recheck_violations.values())
    recheck_kinds = ", ".join(f"{kind} {count}" for kind, count in sorted(recheck_violations.items()))
    results.append((f"router DRC violations against the platform's abstracts {recheck_count}"
                    + (f" ({recheck_kinds})" if recheck_kinds else ""), recheck_count == 0))
    clocks_met = set(figures["clocks"]) == set(stated_clocks) and all(
        abs(figures["clocks"][name] - period) < 0.005 for name, period in stated_clocks.items())
    found = ", ".join(f"{name} {period:.1f} ps" for name, period in sorted(figures["clocks"].items()))
    stated = ", ".join(f"{name} {period:.1f} ps" for name, period in sorted(stated_clocks.items()))
    results.append((f"clocks {found or 'none'}, stated {stated}", clocks_met))
    for corner in corners:
        for check in ("setup", "hold"):
            worst, total = figures["slack"][(corner, check)]
            text, met = judge_slack(worst)
            results.append((f"{corner} {check} worst slack {text}, total negative {total:.1f} ps", met))
    results.append((f"ports without a min or max delay {figures['ports']}, other constraint warnings "
                    f"{figures['port_warnings']}", figures["ports"] == 0 and figures["port_warnings"] == 0))
    if args.logs:
        listed = ", ".join(f"{name} {count}" for name, count in sorted(skipped.items()))
        results.append((f"timing arcs left out, in {log_count} logs: {sum(skipped.values())}"
                        + (f" ({listed})" if listed else ""), not skipped))
    for corner in corners:
        for check in ("setup", "hold"):
            text, met = judge_slack(figures["reset"][(corner, check)])
            if text != "untimed":
                text = f"worst slack {text}"
            results.append((f"{corner} {check} of the reset release {text}", met))

    proved_text = "" if proved_routed else f", but on a netlist other than {routed.name}"
    results.append((f"routed netlist equal to the RTL (checker exit {equivalence}{proved_text})",
                    equivalence == 0 and proved_routed))

    # Print the summary
    print(f"[pnr] cells {figures['cells']} and {figures['macros']} macros")
    print(f"[pnr] area {figures['cell_area']:.0f} um2 of cells and {figures['macro_area']:.0f} um2 of macros,"
          f" die {figures['die_width']:.1f} by {figures['die_height']:.1f} um")
    for text, passed in results:
        print(f"[pnr] {'pass' if passed else 'FAIL'}  {text}")
    failed = sum(1 for _, passed in results if not passed)
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
