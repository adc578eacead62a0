#!/usr/bin/env python3
"""Layout sign-off check from the ORFS reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
ENDPOINT = re.compile(r"^\S.*\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)$")
HEADERS = (
    re.compile(r"^\S+ group \S+$"),
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)


def route_violations(log_file, problems):
    """Router DRC count after the last detailed-route iteration."""
    if not log_file.is_file():
        problems.append(f"missing {log_file}")
        return None
    counts = VIOLATIONS.findall(log_file.read_text(errors="replace"))
    if not counts:
        problems.append(f"no violation count in {log_file}")
        return None
    return int(counts[-1])


def signoff(report_file, problems):
    """Routed flag and worst slack per corner and check."""
    if not report_file.is_file():
        problems.append(f"missing {report_file}")
        return None, {}
    routed = None
    slack = {}
    section = None
    for number, line in enumerate(report_file.read_text(errors="replace").splitlines(), 1):
        text = line.strip()
        if not text:
            continue
        fields = text.split()
        if fields[0] == "routed" and len(fields) == 2 and fields[1] in ("0", "1"):
            routed = fields[1] == "1"
        elif fields[0] == "section" and len(fields) == 3:
            section = (fields[1], fields[2])
            slack.setdefault(section, None)
        elif section and ENDPOINT.match(text):
            match = ENDPOINT.match(text)
            value = float(match.group(1))

            # OpenSTA prints a slack of -0.004 as 0.00 and still flags it
            if match.group(2) == "VIOLATED":
                problems.append(f"violated endpoint on line {number} of {report_file}: {text}")
                value = min(value, -0.001)
            worst = slack[section]
            slack[section] = value if worst is None else min(worst, value)
        elif section and any(header.match(text) for header in HEADERS):
            continue
        else:
            problems.append(f"unparsed line {number} of {report_file}: {text}")
    if routed is None:
        problems.append(f"no routed flag in {report_file}")
    return routed, slack


def stale(files, netlist, problems):
    """Refuse a log or report left by an earlier run of the same top."""
    if not netlist.is_file():
        problems.append(f"missing {netlist}")
        return

    # Each file must be newer than the netlist and the stage before it
    earlier = netlist
    for path in files:
        if not path.is_file():
            continue
        if path.stat().st_mtime < earlier.stat().st_mtime:
            problems.append(f"{path} is older than {earlier}, from an earlier run")
        earlier = path


def check_top(pnr_dir, build, top):
    problems = []
    logs = pnr_dir / "logs" / "asap7" / top / build
    reports = pnr_dir / "reports" / "asap7" / top / build
    results = pnr_dir / "results" / "asap7" / top / build
    stale((logs / "5_2_route.log", reports / "6_signoff.rpt"), results / "1_2_yosys.v", problems)
    violations = route_violations(logs / "5_2_route.log", problems)
    routed, slack = signoff(reports / "6_signoff.rpt", problems)

    # Judge each figure on its own line
    figures = [
        ("routed", {True: "yes", False: "no", None: "unknown"}[routed], routed is True),
        ("router DRC", "unknown" if violations is None else str(violations), violations == 0),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            value = slack.get((corner, check))
            text = "none" if value is None else f"{value:+.1f} ps"
            figures.append((f"{corner} {check} slack", text, value is not None and value >= 0.0))

    print(f"pnr-check: {top} {build}")
    for name, text, passed in figures:
        print(f"pnr-check:   {name:<16} {text:>12}  {'PASS' if passed else 'FAIL'}")
    for problem in problems:
        print(f"pnr-check:   {problem}")
    verdict = all(passed for _, _, passed in figures) and not problems
    print(f"pnr-check: {top} {build}: {'PASS' if verdict else 'FAIL'}")
    return verdict


def glue_cells(stat_file, units):
    """Cells of the top's own logic, outside every layout top."""
    problems = []
    counts = {}
    if not stat_file.is_file():
        problems.append(f"missing {stat_file}")
    else:
        # The cell list follows the cell count of the module
        section = False
        listing = False
        for line in stat_file.read_text(errors="replace").splitlines():
            fields = line.split()
            if fields[:1] == ["==="]:
                section = fields[1:2] == ["cz_acl_top"]
                listing = False
            elif section and len(fields) == 3 and fields[0].isdigit():
                if fields[2] == "cells":
                    listing = True
                elif listing:
                    counts[fields[2]] = counts.get(fields[2], 0) + int(fields[0])
            elif listing:
                listing = False
        if not counts:
            problems.append(f"no cell list of cz_acl_top in {stat_file}")

    # Tie cells only strap unit inputs, which are ports of the unit layouts
    missing = [unit for unit in units if unit not in counts]
    problems += [f"no instance of {unit} in {stat_file}" for unit in missing]
    logic = {cell: count for cell, count in counts.items() if cell not in units and not cell.startswith("TIE")}
    total = sum(logic.values())
    flops = sum(count for cell, count in logic.items() if cell.startswith("DFF"))
    print(f"pnr-check: top's own logic outside the layout tops: {total} cells, {flops} flops")
    for cell, count in sorted(logic.items(), key=lambda item: -item[1])[:10]:
        print(f"pnr-check:   {count:>8} {cell}")
    for problem in problems:
        print(f"pnr-check:   {problem}")
    verdict = total == 0 and not problems
    print(f"pnr-check: coverage: {'PASS' if verdict else 'FAIL'}")
    return 0 if verdict else 1


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "--glue":
        return glue_cells(Path(sys.argv[2]), sys.argv[3:])
    if len(sys.argv) < 4:
        print("usage: pnr_check.py <pnr dir> <build> <top>... | --glue <synth_stat.txt> <unit>...")
        return 2
    pnr_dir = Path(sys.argv[1])
    build = sys.argv[2]
    tops = sys.argv[3:]
    print(f"pnr-check: {len(tops)} tops in {pnr_dir}, build {build}")
    results = [check_top(pnr_dir, build, top) for top in tops]
    failed = results.count(False)
    print(f"pnr-check: {len(tops) - failed} of {len(tops)} tops pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
