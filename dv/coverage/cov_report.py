#!/usr/bin/env python3
# Coverage summary per unit

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_points(path):
    """Yield (fields, count) for every record of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = RECORD.match(line)
            if not match:
                raise ValueError("%s:%d: unparsed line" % (path, number))
            yield dict(FIELD.findall(match.group(1))), int(match.group(2))


def source_lines(fields):
    """Lines of a point: its S ranges, or its own line when it has none."""
    spans = fields.get("S", "")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        low, _, high = span.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def load_exclusions(path):
    rules = []
    if not path:
        return rules
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ValueError("%s:%d: expected FILE | TEXT | REASON" % (path, number))
            rules.append({"file": parts[0], "text": parts[1], "reason": parts[2],
                          "where": "%s:%d" % (path, number), "points": 0})
    return rules


def relative(path):
    path = os.path.normpath(path)
    return os.path.relpath(path, ROOT) if path.startswith(ROOT + os.sep) else path


def in_scope(path):
    return path.startswith("rtl/") and not path.endswith("_checker.sv")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and report per unit")
    parser.add_argument("inputs", nargs="+", help="coverage.dat files or folders to search")
    parser.add_argument("--out", required=True, help="folder for the merged data and report")
    parser.add_argument("--exclude", help="exclusion file")
    parser.add_argument("--min", type=float, default=90.0, help="line and branch target in %%")
    parser.add_argument("--uncovered", action="store_true", help="list every missed point")
    parser.add_argument("--binary", help="simulation binary; sources newer than it fail the report")
    args = parser.parse_args()

    # Collect the data files
    files = []
    for item in args.inputs:
        if os.path.isdir(item):
            found = sorted(glob.glob(os.path.join(item, "**", "coverage.dat"), recursive=True))
            print("cov: %d data files under %s" % (len(found), item))
            folders = sorted(d for d in glob.glob(os.path.join(item, "*")) if os.path.isdir(d))
            missing = [os.path.basename(d) for d in folders
                       if not os.path.exists(os.path.join(d, "coverage.dat"))]
            if missing:
                print("cov: no coverage data from %s" % ", ".join(missing))
            files += found
        elif os.path.exists(item):
            files.append(item)
        else:
            print("cov: FAIL, %s does not exist" % item)
            return 1
    if not files:
        print("cov: FAIL, no coverage data found")
        return 1

    # Merge with the coverage tool, then annotate
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    print("cov: merging %d files into %s" % (len(files), merged), flush=True)
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-points", merged], check=True, stdout=subprocess.DEVNULL)

    # Fold instances together: a point is hit when any instance hit it
    points = collections.defaultdict(int)
    spans = {}
    user = collections.defaultdict(int)
    for fields, count in parse_points(merged):
        kind = fields.get("t")
        path = relative(fields.get("f", ""))
        if kind in ("user", "covergroup"):
            name = fields.get("h", "") if kind == "covergroup" else "%s:%s" % (path, fields["l"])
            user[(kind, name)] += count
            continue
        if kind not in ("line", "branch") or not in_scope(path):
            continue
        key = (path, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        points[key] += count
        spans[key] = source_lines(fields)

    # Apply the exclusions by the text of the point's line
    rules = load_exclusions(args.exclude)
    texts = {}
    excluded = set()
    for key in points:
        path, line = key[0], key[1]
        if path not in texts:
            with open(os.path.join(ROOT, path), errors="replace") as handle:
                texts[path] = handle.read().splitlines()
        text = texts[path][line - 1] if line <= len(texts[path]) else ""
        for rule in rules:
            if path == rule["file"] and rule["text"] in text:
                rule["points"] += 1
                excluded.add(key)
    # Line numbers of the data must match the sources the exclusions are read from
    changed = []
    if args.binary:
        built = os.path.getmtime(args.binary)
        changed = sorted(path for path in texts
                         if os.path.getmtime(os.path.join(ROOT, path)) > built)
    for path in changed:
        print("cov: FAIL, %s changed after the simulation was built" % path)
    stale = [rule for rule in rules if rule["points"] == 0]
    for rule in stale:
        print("cov: FAIL, exclusion at %s matches no point (%s | %s)" % (
            rule["where"], rule["file"], rule["text"]))

    # Count lines and branches per unit
    lines = collections.defaultdict(int)
    for key, count in points.items():
        if key in excluded:
            continue
        for line in spans[key]:
            lines[(key[0], line)] = max(lines[(key[0], line)], count)
    excluded_lines = {(key[0], line) for key in excluded for line in spans[key]} - set(lines)
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        row = table[unit_of(path)]
        row[0] += count > 0
        row[1] += 1
    for key, count in points.items():
        if key[3] == "branch" and key not in excluded:
            row = table[unit_of(key[0])]
            row[2] += count > 0
            row[3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = ["%-8s %8s %8s %7s %8s %8s %7s" % ("unit", "lines", "of", "line %",
                                                 "branches", "of", "branch %")]
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [a + b for a, b in zip(totals, row)]
        report.append("%-8s %8d %8d %7.1f %8d %8d %7.1f" % (
            unit, row[0], row[1], percent(row[0], row[1]), row[2], row[3],
            percent(row[2], row[3])))
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    report.append("%-8s %8d %8d %7.1f %8d %8d %7.1f" % (
        "total", totals[0], totals[1], line_pct, totals[2], totals[3], branch_pct))
    report.append("")
    report.append("excluded: %d points (%d lines) by %d rules" % (
        len(excluded), len(excluded_lines), len(rules)))
    for rule in rules:
        report.append("  %s | %s: %d points, %s" % (rule["file"], rule["text"], rule["points"],
                                                    rule["reason"]))
    report.append("")
    report.append("testbench cover points and bins: %d of %d hit" % (
        sum(1 for count in user.values() if count), len(user)))
    for (kind, name), count in sorted(user.items()):
        if not count:
            report.append("  missed %s %s" % (kind, name))
    if args.uncovered:
        report.append("")
        report.append("missed points (file:line kind comment)")
        for key in sorted(points):
            if points[key] == 0 and key not in excluded:
                report.append("  %s:%d %s %s" % (key[0], key[1], key[3], key[4]))
    text = "\n".join(report)
    print(text)
    with open(os.path.join(args.out, "coverage.txt"), "w") as handle:
        handle.write(text + "\n")

    failed = bool(stale or changed)
    for name, value in (("line", line_pct), ("branch", branch_pct)):
        if value < args.min:
            print("cov: FAIL, %s coverage %.1f%% is below the %.0f%% target" % (name, value,
                                                                             args.min))
            failed = True
    if not failed:
        print("cov: PASS, line %.1f%% and branch %.1f%% meet the %.0f%% target" % (
            line_pct, branch_pct, args.min))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
