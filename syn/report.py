#!/usr/bin/env python3
"""Synthesis and timing summary of gq_ptp_top"""

import json
import re
import sys
from pathlib import Path

UNITS = ["tod", "rx", "tx", "match", "fup", "servo", "regs", "io", "unnamed", "clk"]
GROUP_NOTE = {
    "io": "output ports",
    "unnamed": "flops renamed by FSM recoding",
    "clk": "anything else",
}
RAM_LIMIT_BITS = 4096


def read_stat(path):
    """Return cell count, area and macro counts from the yosys stat report."""
    cells = area = None
    macros = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*(\d+)\s+\S+\s+cells$", line)
        if match:
            cells = int(match.group(1))
        match = re.match(r"\s*(\d+)\s+\S+\s+(fakeregfile_\w+)$", line)
        if match:
            macros[match.group(2)] = int(match.group(1))
        match = re.search(r"Chip area for module .*: ([\d.]+)", line)
        if match:
            area = float(match.group(1))
    return cells, area, macros


def stat_flops(path):
    """Count the flops in the yosys stat report."""
    flops = 0
    for line in path.read_text().splitlines():
        match = re.match(r"\s*(\d+)\s+\S+\s+(?:ASYNC_)?DFF\w+$", line)
        if match:
            flops += int(match.group(1))
    return flops


def read_instances(netlist):
    """Count macros and flops per unit from the netlist."""
    macros = {}
    flops = {}
    macro_line = re.compile(r"^\s*(fakeregfile_\w+)\s+\\u_(\w+)\.")
    flop_line = re.compile(r"^\s*DFF\w+\s+(?:\\u_(\w+)\.|_)")
    with netlist.open() as handle:
        for line in handle:
            match = macro_line.match(line)
            if match:
                key = (match.group(2), match.group(1))
                macros[key] = macros.get(key, 0) + 1
            match = flop_line.match(line)
            if match:
                unit = match.group(1) or "unnamed"
                flops[unit] = flops.get(unit, 0) + 1
    return macros, flops


def flop_rams(mem_json):
    """List RAM wrapper arrays that yosys kept as memories above the limit."""
    data = json.loads(mem_json.read_text())
    found = []
    for module in data["modules"].values():
        for name, cell in module["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            bits = int(cell["parameters"]["SIZE"], 2) * int(cell["parameters"]["WIDTH"], 2)
            source = cell.get("attributes", {}).get("src", "")
            if "gq_ram_1r1w" in source and bits > RAM_LIMIT_BITS:
                found.append((name, bits))
    return found


def read_paths(path):
    """Parse a full report_checks file into one record per path."""
    records = []
    if not path.exists():
        return records
    text = path.read_text()
    focus = None
    for block in re.split(r"\n(?=Startpoint: |Focus: )", text):
        if block.startswith("Focus: "):
            focus = block.split()[1]
            continue
        if not block.startswith("Startpoint: "):
            continue
        start = re.search(r"Startpoint: (\S+)", block).group(1)
        end = re.search(r"Endpoint: (\S+)", block).group(1)
        group = re.search(r"Path Group: (\S+)", block).group(1)
        slack = re.search(r"(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block)
        arrival = re.search(r"([\d.]+)\s+data arrival time", block)
        # Count the cells of the path: every line with an instance pin and a cell
        instances = {pin for pin, _ in re.findall(r"[v^] (\S+)/\S+ \((\S+)\)", block)}
        depth = len(instances - {start, end})
        records.append({
            "focus": focus,
            "group": group,
            "start": start,
            "end": end,
            "slack": float(slack.group(1)) if slack else None,
            "arrival": float(arrival.group(1)) if arrival else None,
            "depth": depth,
        })
    return records


def worst_by(records, key):
    worst = {}
    for record in records:
        name = record[key]
        if record["slack"] is None:
            continue
        if name not in worst or record["slack"] < worst[name]["slack"]:
            worst[name] = record
    return worst


def unit_table(build, units):
    """Print size and macros of every unit synthesized alone through its block."""
    ok = True
    print("\nunit         cells    flops   area um^2   macros")
    for unit in units:
        stat = build / "reports/asap7" / f"{unit}_blk/base/synth_stat.txt"
        if not stat.is_file():
            print(f"  {unit:10s} ERROR no {stat}")
            ok = False
            continue
        cells, area, macros = read_stat(stat)
        if cells is None or area is None:
            print(f"  {unit:10s} ERROR no cell count or area in {stat}")
            ok = False
            continue
        macro_text = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) or "none"
        print(f"  {unit:10s} {cells:7d} {stat_flops(stat):8d} {area:11.0f}   {macro_text}")
    return ok


def main():
    build = Path(sys.argv[1] if len(sys.argv) > 1 else "build/syn")
    units = sys.argv[2:]
    reports = build / "reports/asap7/gq_ptp_top/base"
    results = build / "results/asap7/gq_ptp_top/base"
    timing = build / "timing"
    ok = True

    # Size and macros
    print("report: reading", build)
    cells, area, macros = read_stat(reports / "synth_stat.txt")
    print(f"cells {cells}  area {area:.0f} um^2")
    print("macros " + ", ".join(f"{count} x {name}" for name, count in sorted(macros.items())))
    unit_macros, unit_flops = read_instances(results / "1_2_yosys.v")
    for (unit, name), count in sorted(unit_macros.items()):
        print(f"  {unit:6s} {count} x {name}")
    print("flops " + ", ".join(f"{unit} {count}" for unit, count in sorted(unit_flops.items())))
    for name, bits in flop_rams(results / "mem.json"):
        print(f"ERROR RAM {name} of {bits} bits was not mapped to macros")
        ok = False

    # Each unit alone
    if units and not unit_table(build, units):
        ok = False

    # Worst setup and hold slack per group and corner
    for corner in ["wc", "bc"]:
        setup = worst_by(read_paths(timing / f"{corner}_setup_worst.rpt"), "group")
        hold = worst_by(read_paths(timing / f"{corner}_hold_worst.rpt"), "group")
        print(f"\n{corner.upper()} corner   setup ps  depth  hold ps   worst setup path")
        for group in UNITS:
            if group not in setup:
                continue
            record = setup[group]
            hold_slack = hold[group]["slack"] if group in hold else float("nan")
            label = group if group not in GROUP_NOTE else f"{group}*"
            print(f"  {label:8s} {record['slack']:9.1f} {record['depth']:6d} {hold_slack:8.1f}   "
                  f"{record['start']} -> {record['end']}")
            if record["slack"] < 0:
                ok = False
        print("  * " + "; ".join(f"{group}: {note}" for group, note in GROUP_NOTE.items()))

    # Endpoints close to the limit, where wires after placement can tip them
    margin_file = timing / "wc_margin.rpt"
    if margin_file.exists():
        counts = dict(line.split() for line in margin_file.read_text().splitlines() if line)
        print("\nWC endpoints with setup slack under 333 ps (a fifth of the period): "
              + ", ".join(f"{group} {count}" for group, count in counts.items()))

    # Named structures at the slow corner
    print("\nWC structures   setup ps  depth  arrival  worst path")
    focus = worst_by(read_paths(timing / "wc_focus.rpt"), "focus")
    for name, record in focus.items():
        print(f"  {name:12s} {record['slack']:9.1f} {record['depth']:6d} {record['arrival']:8.1f}  "
              f"{record['start']} -> {record['end']}")

    print("\nreport: " + ("every setup path meets 1667 ps" if ok else "setup misses, unmapped RAMs or missing units above"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
