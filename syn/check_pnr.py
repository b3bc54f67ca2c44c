#!/usr/bin/env python3
"""Layout sign-off check of one block"""

import json
import re
import sys
from pathlib import Path

CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"no metrics file {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise Missing(f"no {key} in {path}")
    value = data[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise Missing(f"{key} in {path} is not a number: {value!r}")
    return value


def read_signoff(path):
    """Return the net counts and the slack records of 6_signoff.rpt."""
    if not path.is_file():
        raise Missing(f"no sign-off report {path}")
    nets = None
    slack = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"nets (\d+) unrouted (\d+)", line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.fullmatch(r"(\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+) failing (\d+)", line)
        if match:
            slack[(match.group(1), match.group(2))] = (
                float(match.group(3)), float(match.group(4)), int(match.group(5)))
            continue
        raise Missing(f"unparsed line in {path}: {line}")
    if nets is None:
        raise Missing(f"no net count in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Missing(f"no {corner} {check} slack in {path}")
    return nets, slack


def read_usage(log_dir):
    """Sum the run time and take the peak memory over every step log."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    for log in sorted(log_dir.glob("[1-6]_*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = pattern.search(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        raise Missing(f"no step time in {log_dir}")
    return seconds, peak_kb, steps


def main():
    if len(sys.argv) != 3:
        print("usage: check_pnr.py <flow folder> <design>")
        return 2
    folder = Path(sys.argv[1])
    design = sys.argv[2]
    logs = folder / "logs/asap7" / design / "base"
    reports = folder / "reports/asap7" / design / "base"
    print(f"check: reading {folder} for {design}")

    try:
        # Size after the final report
        final = read_json(logs / "6_report.json")
        cells = metric(final, "finish__design__instance__count__stdcell", logs / "6_report.json")
        macros = metric(final, "finish__design__instance__count__macros", logs / "6_report.json")
        area = metric(final, "finish__design__instance__area", logs / "6_report.json")

        # Router violations
        route = read_json(logs / "5_2_route.json")
        drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")

        nets, slack = read_signoff(reports / "6_signoff.rpt")
        seconds, peak_kb, steps = read_usage(logs)
    except (Missing, ValueError) as error:
        print(f"check: FAIL {design}: {error}")
        return 1

    # Judge every figure
    faults = []
    if nets[0] == 0:
        faults.append("no signal nets")
    if nets[1] != 0:
        faults.append(f"{nets[1]} unrouted nets")
    if drc != 0:
        faults.append(f"{drc} router DRC violations")
    for (corner, check), (wns, tns, failing) in sorted(slack.items()):
        if wns < 0 or failing != 0:
            faults.append(f"{corner} {check} WNS {wns} ps on {failing} endpoints")

    timing = "  ".join(
        f"{corner} setup {slack[(corner, 'setup')][0]:.1f}/{slack[(corner, 'setup')][1]:.1f}"
        f" hold {slack[(corner, 'hold')][0]:.1f}/{slack[(corner, 'hold')][1]:.1f}"
        for corner in CORNERS)
    result = "PASS" if not faults else "FAIL"
    print(f"check: {result} {design} cells {cells} macros {macros} area {area:.1f} um^2"
          f" nets {nets[0]} routed {nets[0] - nets[1]} drc {drc}  WNS/TNS ps {timing}"
          f"  time {seconds / 60:.1f} min over {steps} steps  peak {peak_kb / 1048576:.2f} GB")
    for fault in faults:
        print(f"check:   {fault}")
    return 0 if not faults else 1


if __name__ == "__main__":
    sys.exit(main())
