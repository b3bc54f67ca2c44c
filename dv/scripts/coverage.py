#!/usr/bin/env python3
"""Sum merged Verilator coverage of the RTL per unit and check the sign-off figures."""

import argparse
import collections
import re
import sys


def read_points(path):
    """Yield the fields and count of every point in a Verilator coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(match.group(2))


def source_lines(spec):
    """Expand a list of lines such as 7,14-16."""
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def ranges(numbers):
    """Compress sorted numbers into ranges such as 3-5,9."""
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def is_rtl(path):
    return (path.startswith("rtl/") and not path.endswith("_chk.sv")
            and not path.endswith("_bind.sv"))


def unit_of(path):
    return path.split("/")[1]


def read_exclusions(path):
    """Read the exclusion table: file, line range and a written reason."""
    exclusions = []
    errors = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
            if len(parts) < 3 or not match or not parts[2].strip():
                errors.append(f"{path}:{number}: needs a file, a line range and a reason")
                continue
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append({"file": parts[0], "first": first, "last": last,
                               "where": f"{path}:{number}", "used": False, "hit": []})
    return exclusions, errors


def excluded(exclusions, path, line):
    for entry in exclusions:
        if entry["file"] == path and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    # Sum every point over module specializations
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(int)
    cover_points = collections.defaultdict(int)
    for fields, count in read_points(args.data):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if path == args.cover and kind in ("user", "covergroup"):
            if kind == "user":
                name = fields.get("o", "")
            else:
                name = fields.get("page", "").split("/")[-1] + "." + fields.get("h", "").split(".", 1)[-1]
            cover_points[(name, int(fields.get("l", 0)))] += count
            continue
        if not is_rtl(path) or kind not in ("line", "branch"):
            continue
        for line in source_lines(fields.get("S", "")):
            line_hits[path][line] = max(line_hits[path].get(line, 0), count)
        if kind == "branch":
            key = (path, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count

    exclusions, errors = read_exclusions(args.exclusions)

    # Apply the exclusions and count per unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered_lines = collections.defaultdict(set)
    uncovered_branches = collections.defaultdict(list)
    excluded_count = [0, 0]
    for path, lines in line_hits.items():
        for line, count in lines.items():
            entry = excluded(exclusions, path, line)
            if entry:
                entry["used"] = True
                excluded_count[0] += 1
                if count:
                    entry["hit"].append(line)
                continue
            unit = totals[unit_of(path)]
            unit[1] += 1
            if count:
                unit[0] += 1
            else:
                uncovered_lines[path].add(line)
    for (path, line, _, label), count in branches.items():
        entry = excluded(exclusions, path, line)
        if entry:
            entry["used"] = True
            excluded_count[1] += 1
            if count:
                entry["hit"].append(line)
            continue
        unit = totals[unit_of(path)]
        unit[3] += 1
        if count:
            unit[2] += 1
        else:
            uncovered_branches[path].append(f"{line}:{label}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':10} {'lines':>17} {'branches':>17}")
    all_hit = [0, 0, 0, 0]
    for unit in sorted(totals):
        line_hit, line_total, branch_hit, branch_total = totals[unit]
        for i in range(4):
            all_hit[i] += totals[unit][i]
        print(f"{unit:10} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")
    line_pct = percent(all_hit[0], all_hit[1])
    branch_pct = percent(all_hit[2], all_hit[3])
    print(f"{'total':10} {all_hit[0]:5}/{all_hit[1]:<5} {line_pct:5.1f}% "
          f"{all_hit[2]:5}/{all_hit[3]:<5} {branch_pct:5.1f}%")
    print(f"excluded: {excluded_count[0]} lines and {excluded_count[1]} branches "
          f"by {len(exclusions)} entries of {args.exclusions}")

    # Check the cover points of the test plan
    with open(args.cover, encoding="utf-8") as source:
        text = source.read()
    labels = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M)
    groups = re.findall(r"^\s*covergroup\s+(\w+)", text, re.M)
    missed = []
    seen_labels = {name for name, _ in cover_points}
    for label in labels:
        if label not in seen_labels:
            missed.append(f"{label} (not in the coverage data)")
    for group in groups:
        if not any(name.startswith(group + ".") for name, _ in cover_points):
            missed.append(f"{group} (not in the coverage data)")
    for (name, line), count in sorted(cover_points.items(), key=lambda item: item[0][1]):
        if count == 0:
            missed.append(f"{name} ({args.cover}:{line})")
    total_points = len(cover_points)
    print(f"cover points: {total_points - sum(1 for c in cover_points.values() if c == 0)} "
          f"of {total_points} hit")
    for name in missed:
        print(f"  never hit: {name}")

    # Write the uncovered lines and branches per file
    with open(args.report, "w", encoding="utf-8") as report:
        report.write(f"line coverage {line_pct:.1f}%, branch coverage {branch_pct:.1f}%\n\n")
        for path in sorted(set(uncovered_lines) | set(uncovered_branches)):
            report.write(f"{path}\n")
            if uncovered_lines[path]:
                report.write(f"  lines: {ranges(uncovered_lines[path])}\n")
            if uncovered_branches[path]:
                report.write(f"  branches: {' '.join(uncovered_branches[path])}\n")
        report.write("\ncover points never hit\n")
        for name in missed:
            report.write(f"  {name}\n")
    print(f"uncovered lines and branches per file: {args.report}")

    # Fail on a stale exclusion, so that the table follows the RTL
    for entry in exclusions:
        if not entry["used"]:
            errors.append(f"{entry['where']}: stale exclusion, {entry['file']} "
                          f"{entry['first']}-{entry['last']} matches no coverage point")
        if entry["hit"]:
            errors.append(f"{entry['where']}: stale exclusion, the tests hit its lines "
                          f"{ranges(set(entry['hit']))} of {entry['file']}")
    for error in errors:
        print(f"error: {error}")
    if errors:
        print(f"coverage: correct or remove the entries of {args.exclusions} named above")

    ok = not errors and not missed and line_pct >= args.target and branch_pct >= args.target
    if line_pct < args.target or branch_pct < args.target:
        print(f"coverage: below the {args.target:g}% target")
    print("coverage: PASS" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
