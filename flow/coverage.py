#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it against the targets."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY_RE = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def run(arguments):
    result = subprocess.run(arguments, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"{' '.join(arguments)} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def read_points(path):
    """Points of a coverage data file as (fields, count, raw key) tuples."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT_RE.match(line)
            if not match:
                fail(f"unparsed line in {path}: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2)), match.group(1)))
    return points


def read_exclusions(path):
    """Rows of file, point name, source text and reason."""
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if not line.strip() or line.startswith("#"):
                continue
            columns = line.rstrip("\n").split("\t")
            if len(columns) != 4 or not columns[3].strip():
                fail(f"{path}:{number}: expected file, point, source text and a reason")
            rows.append({"file": columns[0], "point": columns[1], "text": columns[2].strip(),
                         "reason": columns[3], "where": f"{path}:{number}", "used": 0})
    return rows


def source_line(cache, path, number):
    if path not in cache:
        with open(path, encoding="utf-8") as source:
            cache[path] = source.read().split("\n")
    lines = cache[path]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--no-rtl", default="")
    args = parser.parse_args()

    # every passed test that runs RTL must have left data
    results = os.path.join(args.build, "results")
    tests = sorted(name for name in os.listdir(results) if "." not in name) \
        if os.path.isdir(results) else []
    if not tests:
        fail(f"no test results in {results}")
    data_files = sorted(glob.glob(os.path.join(args.build, "data", "*.dat")))
    with_data = {os.path.basename(path).split(".")[0] for path in data_files}
    no_rtl = set(args.no_rtl.split())
    missing = []
    for name in tests:
        with open(os.path.join(results, name), encoding="utf-8") as mark:
            passed = mark.read().strip() == "pass"
        if passed and name not in no_rtl and f"test-{name}" not in with_data:
            missing.append(name)
    if missing:
        fail("no coverage data from " + " ".join(missing))

    # merge, then keep the RTL alone with the exclusions applied
    merged = os.path.join(args.build, "merged.dat")
    run(["verilator_coverage", "--write", merged] + data_files)
    exclusions = read_exclusions(args.exclusions)
    cache = {}
    kept = {}
    kinds = {}
    dropped = set()
    files = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    covers = collections.OrderedDict()
    for fields, count, raw in read_points(merged):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if (path.startswith("dv/cover/") and kind in ("user", "covergroup")) or \
                (path.startswith("rtl/") and kind == "user"):
            name = fields.get("h", "") if kind == "covergroup" else \
                f"{fields.get('page', '').split('/')[-1].split('__')[0]}.{fields.get('o', '')}"
            covers.setdefault((path, name), 0)
            covers[(path, name)] += count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        # a point counts once, whatever instance, parameter values or test ran it
        items = []
        for item in raw.split("\x01"):
            if item.startswith("h\x02"):
                continue
            if item.startswith("page\x02"):
                item = item.split("__")[0]
            items.append(item)
        key = "\x01".join(items)

        text = source_line(cache, path, int(fields.get("l", "0")))
        excluded = False
        for row in exclusions:
            if row["file"] == path and row["text"] == text and row["point"] in ("*", fields.get("o")):
                row["used"] += 1
                excluded = True
        if excluded:
            dropped.add(key)
            continue
        kept[key] = kept.get(key, 0) + count
        kinds[key] = (path, kind)

    for key, count in kept.items():
        path, kind = kinds[key]
        files[path][kind][1] += 1
        files[path][kind][0] += count > 0

    print(f"excluded points: {len(dropped)}, by the {len(exclusions)} rows of {args.exclusions}")
    stale = [row["where"] for row in exclusions if row["used"] == 0]
    if stale:
        fail("exclusions that match no point: " + " ".join(stale))

    rtl = os.path.join(args.build, "rtl.dat")
    with open(rtl, "w", encoding="utf-8") as out:
        out.write("# SystemC::Coverage-3\n")
        for key, count in kept.items():
            out.write(f"C '{key}' {count}\n")

    # the tool's own summary is the figure that is checked
    annotate = os.path.join(args.build, "annotate")
    summary = run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", rtl])
    totals = {}
    for line in summary.splitlines():
        match = SUMMARY_RE.match(line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if set(totals) != {"line", "branch"}:
        fail("verilator_coverage gave no line and branch summary:\n" + summary)
    run(["verilator_coverage", "--write-info", os.path.join(args.build, "rtl.info"), rtl])

    print(f"{'file':40} {'lines':>17} {'branches':>17}")
    for path in sorted(files):
        row = files[path]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            cells.append(f"{hit:5}/{total:<5} {100.0 * hit / total:5.1f}%" if total else f"{'-':>17}")
        print(f"{path:40} {cells[0]:>17} {cells[1]:>17}")
    for kind in ("line", "branch"):
        hit = sum(row[kind][0] for row in files.values())
        total = sum(row[kind][1] for row in files.values())
        if (hit, total) != totals[kind]:
            fail(f"{kind} points {hit}/{total} differ from verilator_coverage {totals[kind]}")

    status = 0
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "ok" if total and percent >= args.min else "BELOW TARGET"
        print(f"{kind} coverage of rtl/: {hit}/{total} = {percent:.1f}% (target {args.min:g}%) {verdict}")
        status |= verdict != "ok"

    if not covers:
        fail("no cover points in the data")
    for path in sorted(glob.glob("dv/cover/*.sv") + glob.glob("rtl/*.sv")):
        with open(path, encoding="utf-8") as source:
            declares = re.search(r"\b(cover property|covergroup)\b|`ILA_COVER\(", source.read())
        if declares and not any(key[0] == path for key in covers):
            print(f"cover file never instantiated: {path}")
            status = 1
    missed = [f"{path}: {name}" for (path, name), count in covers.items() if count == 0]
    print(f"cover points hit: {len(covers) - len(missed)}/{len(covers)}")
    for item in missed:
        print(f"cover point never hit: {item}")
    status |= bool(missed)
    print(f"annotated sources in {annotate}, lcov data in {os.path.join(args.build, 'rtl.info')}")
    return status


if __name__ == "__main__":
    sys.exit(main())
