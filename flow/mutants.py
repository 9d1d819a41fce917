#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in flow/mutants.tsv."""

import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "flow/mutants.tsv"
WAIVERS = "flow/mutants_waivers.tsv"
RETIRED = "flow/mutants_retired.txt"
HEADER = [
    "# Deliberate test bugs. Every row is a one-line fault that is applied to a copy of the",
    "# RTL under the build folder, never to the product, and must make its test fail.",
    "# Rows are drawn by flow/mutants.py draw and only appended.",
    "# The rows of the update_engine test run it with +overlap_only, which ends the test after its",
    "# first section, the overlap cases, with and without the fault. Every one of them is caught",
    "# there, and the later sections take most of the test's cycles, so they are left to make test.",
]
COLUMNS = ["id", "unit", "class", "file", "line", "operator", "old", "new", "test"]

# unit: (RTL file pattern, its test) pairs, share of the 30, control rows of that share
UNITS = {
    "range_encoder": ([("rtl/ila_range_encoder.sv", "range_encoder")], 3, 1),
    "key_builder": ([("rtl/ila_key_builder.sv", "key_builder")], 3, 3),
    "search_arbiter": ([("rtl/ila_search_arbiter.sv", "search_arbiter"),
                        ("rtl/ila_write_slots.sv", "write_slots")], 3, 2),
    "match_resolver": ([("rtl/ila_match_resolver.sv", "match_resolver"),
                        ("rtl/ila_commit_convert.sv", "match_resolver")], 3, 1),
    "action_result": ([("rtl/ila_action_fetch.sv", "action_fetch"),
                       ("rtl/ila_result_queue.sv", "result_queue")], 3, 3),
    "rule_expander": ([("rtl/ila_rule_expander*.sv", "rule_expander")], 5, 1),
    "update_engine": ([("rtl/ila_update_engine*.sv", "update_engine")], 5, 2),
    "cmd_if": ([("rtl/ila_cmd_if.sv", "cmd_if")], 3, 1),
    "reg_block": ([("rtl/ila_reg_block.sv", "reg_block")], 2, 1),
}

CONTROL_RE = re.compile(
    r"\b(if|case|unique|priority)\b|\?|"
    r"(valid|ready|state|busy|full|empty|count|ptr|last|grant|ack|done|pending|inflight|"
    r"credit|stall|error|status|start|allow|accept|commit|reserve|req|fire|take|push|pop|"
    r"search|_we\b|\bwe\b|_en\b|enable|run|discard|refus|flush|up_q|down_q|beat|progress)",
    re.IGNORECASE,
)
SKIP_RE = re.compile(
    r"^\s*(//|`|import\b|package\b|endpackage\b|module\b|endmodule\b|input\b|output\b|"
    r"localparam\b|parameter\b|typedef\b|logic\b|function\b|endfunction\b|for\b|genvar\b|\)|"
    r"\.\w+\s*\()"
    r"|ILA_ASSERT|ILA_COVER|\bassert\b|\bcover\b|\$error|\$display|\$fatal|\|->|\|=>|:\s*g_\w+|if \(!rst_ni\)"
)

# fault operators, one picked per drawn line
OPERATORS = ["invert_condition", "swap_comparison", "off_by_one", "drop_term", "swap_mux"]


def balanced_end(text, start):
    """Index just past the parenthesized group that opens at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def operand_end(text, start):
    """Index just past one operand (unary prefix, group or name with selects)."""
    index = start
    while index < len(text) and text[index] in " !~":
        index += 1
    if index < len(text) and text[index] == "(":
        return balanced_end(text, index)
    match = re.match(r"[\w.$']+(::\w+)?", text[index:])
    if not match:
        return -1
    index += match.end()
    while index < len(text) and text[index] in "[.":
        if text[index] == "[":
            index = balanced_end(text, index)
            if index < 0:
                return -1
        else:
            match = re.match(r"\.\w+", text[index:])
            if not match:
                break
            index += match.end()
    return index


def code_part(line):
    cut = line.find("//")
    return line if cut < 0 else line[:cut]


def invert_condition(line):
    match = re.search(r"\b(if|while)\s*\(", line)
    if not match:
        return None
    open_at = match.end() - 1
    close_at = balanced_end(line, open_at)
    if close_at < 0:
        return None
    return line[: open_at + 1] + "!(" + line[open_at + 1 : close_at - 1] + "))" + line[close_at:]


def swap_comparison(line):
    code = code_part(line)
    swaps = [(" == ", " != "), (" != ", " == "), (" >= ", " > "), (" > ", " >= "), (" < ", " <= ")]
    for old, new in swaps:
        at = code.find(old)
        if at >= 0:
            return line[:at] + new + line[at + len(old) :]
    return None


def off_by_one(line):
    code = code_part(line)
    for match in re.finditer(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b", code):
        width = int(match.group(1))
        value = int(match.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(2)])
        bumped = (value + 1) % (1 << width)
        digits = {"b": format(bumped, "b"), "d": str(bumped), "h": format(bumped, "x")}[match.group(2)]
        return line[: match.start()] + f"{width}'{match.group(2)}{digits}" + line[match.end() :]
    for match in re.finditer(r"(?<![\w'\[:${])(\d+)(?![\w'\]:{])", code):
        if code.count("[", 0, match.start()) > code.count("]", 0, match.start()):
            continue
        return line[: match.start()] + str(int(match.group(1)) + 1) + line[match.end() :]
    return None


def drop_term(line):
    code = code_part(line)
    match = re.search(r"\s*(&&|\|\|)\s*", code)
    if not match:
        return None
    end = operand_end(code, match.end())
    if end < 0:
        return None
    if not code[: match.start()].strip():
        return line[: match.start(1)] + line[end:].lstrip()
    return line[: match.start()] + line[end:]


def swap_mux(line):
    code = code_part(line)
    question = code.find(" ? ")
    if question < 0:
        return None
    depth = 0
    colon = -1
    for index in range(question + 3, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == "?" and depth == 0:
            return None
        elif char == ":" and depth == 0:
            colon = index
            break
    if colon < 0:
        return None
    end = len(code)
    depth = 0
    for index in range(colon + 1, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif char in ";," and depth == 0:
            end = index
            break
    first = code[question + 3 : colon].strip()
    second = code[colon + 1 : end].strip()
    if not first or not second or first == second:
        return None
    return line[: question + 3] + second + " : " + first + line[end:]


def mutations(line):
    """Every operator that changes the line, with its result."""
    if "\t" in line or SKIP_RE.search(line) or not code_part(line).strip():
        return []
    found = []
    for name in OPERATORS:
        new = globals()[name](line)
        if new is not None and new != line:
            found.append((name, new))
    return found


def check_lines(lines):
    """Line numbers inside a check that spans several lines, which is not mutated."""
    inside = set()
    depth = 0
    for number, line in enumerate(lines, 1):
        code = code_part(line)
        if depth == 0 and re.search(r"ILA_ASSERT|ILA_COVER|\bassert\b|\bcover\b", code):
            depth = max(code.count("(") - code.count(")"), 0)
            inside.add(number)
            continue
        if depth > 0:
            inside.add(number)
            depth = max(depth + code.count("(") - code.count(")"), 0)
    return inside


def unit_files(unit):
    """RTL files of a unit, each with the test that its mutants run against."""
    files = {}
    for pattern, test in UNITS[unit][0]:
        for path in sorted(glob.glob(pattern)):
            files[path] = test
    return files


def read_table(path=TABLE):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("\n".join(HEADER) + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def locate(row, root="."):
    """Line number of the row's old text, or None when its line is gone."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


def random_source(path, seed):
    with open(path, "wb") as handle:
        handle.write(hashlib.shake_256(seed.encode()).digest(1 << 20))


def shuffled(items, seed, scratch):
    """items in the order that shuf gives with a random source fixed by seed."""
    os.makedirs(scratch, exist_ok=True)
    source = os.path.join(scratch, "random-source")
    random_source(source, seed)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return [item for item in result.stdout.split("\n") if item]


def draw(args):
    rows = read_table()
    # ids of rows that left the table are never given out again
    retired = []
    if os.path.exists(RETIRED):
        with open(RETIRED) as handle:
            retired = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    next_id = max([int(row["id"][1:]) for row in rows] + [int(name[1:]) for name in retired],
                  default=0) + 1
    added = 0
    for unit, (_, share, control_share) in UNITS.items():
        files = unit_files(unit)
        if not files:
            print(f"{unit}: no RTL yet, nothing drawn")
            continue
        live = [row for row in rows if row["unit"] == unit and locate(row) is not None]
        used = {(row["file"], row["old"]) for row in rows if row["unit"] == unit}
        for kind, wanted in (("control", control_share), ("data", share - control_share)):
            have = sum(1 for row in live if row["class"] == kind)
            if have >= wanted:
                continue
            pool = []
            for path in files:
                with open(path) as handle:
                    lines = handle.read().split("\n")
                checks = check_lines(lines)
                for number, line in enumerate(lines, 1):
                    if number in checks or not mutations(line):
                        continue
                    is_control = bool(CONTROL_RE.search(code_part(line)))
                    if is_control == (kind == "control"):
                        pool.append(f"{path}:{number}")
            order = shuffled(pool, f"ila-mutants/{unit}/{kind}", os.path.join(args.build, "draw"))
            for item in order:
                if have >= wanted:
                    break
                path, number = item.rsplit(":", 1)
                with open(path) as handle:
                    line = handle.read().split("\n")[int(number) - 1]
                if (path, line) in used:
                    continue
                options = mutations(line)
                operator, new = options[(next_id - 1) % len(options)]
                rows.append({"id": f"m{next_id:03d}", "unit": unit, "class": kind, "file": path,
                             "line": number, "operator": operator, "old": line, "new": new,
                             "test": files[path]})
                used.add((path, line))
                next_id += 1
                have += 1
                added += 1
            if have < wanted:
                print(f"{unit}: only {have} {kind} lines to draw from, {wanted} wanted")
    write_table(rows)
    print(f"{added} rows added, {len(rows)} in the table")


def file_unit(path):
    for unit, (patterns, _, _) in UNITS.items():
        if any(fnmatch.fnmatch(path, pattern) for pattern, _ in patterns):
            return unit
    return None


def draw_file(args):
    """Add rows drawn from one RTL file, run against the test given, which may be a top test."""
    unit = file_unit(args.file)
    if unit is None:
        sys.exit(f"{args.file} belongs to no unit")
    rows = read_table()
    retired = []
    if os.path.exists(RETIRED):
        with open(RETIRED) as handle:
            retired = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    next_id = max([int(row["id"][1:]) for row in rows] + [int(name[1:]) for name in retired],
                  default=0) + 1
    used = {(row["file"], row["old"], row["test"]) for row in rows}
    with open(args.file) as handle:
        lines = handle.read().split("\n")
    checks = check_lines(lines)
    pool = [f"{args.file}:{number}" for number, line in enumerate(lines, 1)
            if number not in checks and mutations(line)]
    order = shuffled(pool, f"ila-mutants/file/{args.file}/{args.test}",
                     os.path.join(args.build, "draw"))
    added = 0
    for item in order:
        if added >= args.count:
            break
        number = int(item.rsplit(":", 1)[1])
        line = lines[number - 1]
        if (args.file, line, args.test) in used:
            continue
        options = mutations(line)
        operator, new = options[(next_id - 1) % len(options)]
        kind = "control" if CONTROL_RE.search(code_part(line)) else "data"
        rows.append({"id": f"m{next_id:03d}", "unit": unit, "class": kind, "file": args.file,
                     "line": number, "operator": operator, "old": line, "new": new,
                     "test": args.test})
        used.add((args.file, line, args.test))
        next_id += 1
        added += 1
    write_table(rows)
    print(f"{added} rows added from {args.file}, {len(rows)} in the table")


def run_test(tree, tests, log, timeout, jobs, env):
    """Status, wall seconds and processor seconds of one make run of the tests in a tree."""
    command = ["make", "--no-print-directory", f"JOBS={jobs}", "BUILD=build", "MUTANT_BUILD=1"]
    command += [f"test-{test}" for test in tests]
    start = time.time()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        # the make runs in its own process group, so a time-out also ends its simulator
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                return "timeout", time.time() - start, usage.ru_utime + usage.ru_stime
            time.sleep(0.5)
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.time() - start
    processor = usage.ru_utime + usage.ru_stime
    if process.returncode == 0:
        return "pass", seconds, processor
    # a test that failed before any simulator binary existed did not build, which is no kill
    built = any(os.access(os.path.join(folder, name), os.X_OK)
                for folder, _, names in os.walk(os.path.join(tree, "build")) for name in names)
    with open(log, errors="replace") as handle:
        compile_error = "%Error: Exiting due to" in handle.read()
    if not built or compile_error:
        return "nobuild", seconds, processor
    return "fail", seconds, processor


def first_failure(log):
    """The first error line of a test log, which names the check that failed."""
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as handle:
        for line in handle:
            if re.match(r"\s*\d+\s*\|", line):
                continue
            if re.search(r"^FAIL |%Fatal|%Error|Assertion failed|watchdog", line, re.I):
                return line.strip().replace("\t", " ")[:200]
    return ""


def make_tree(destination):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(os.path.join(destination, "build"))
    for entry in sorted(os.listdir(".")):
        # every build folder stays out, whatever BUILD names it
        if entry == ".git" or entry.startswith("build"):
            continue
        if os.path.isdir(entry):
            shutil.copytree(entry, os.path.join(destination, entry),
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        elif os.path.exists(entry):
            shutil.copy2(entry, destination)


def build_group(test):
    """Tests that share one simulator build, which their baseline makes once."""
    return "top" if test.startswith("top_") else test


def run_one(job, args, env, baselines):
    kind, row = job
    if kind == "baseline":
        try:
            return run_tree(job, f"baseline-{row['group']}", row["tests"], args, env)
        finally:
            baselines[row["group"]].set()
    # the baseline of the same build fills the object cache first
    baselines[build_group(row["test"])].wait()
    return run_tree(job, row["id"], [row["test"]], args, env)


def run_tree(job, name, tests, args, env):
    kind, row = job
    tree = os.path.join(args.build, name)
    make_tree(tree)
    if kind == "mutant":
        number = locate(row)
        if number is None:
            return job, "gone", 0.0, 0.0
        path = os.path.join(tree, row["file"])
        with open(path) as handle:
            lines = handle.read().split("\n")
        lines[number - 1] = row["new"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
    status, seconds, processor = run_test(tree, tests, os.path.join(args.build, f"{name}.log"),
                                          args.timeout, args.test_jobs, env)
    if status in ("pass", "fail", "timeout"):
        shutil.rmtree(tree, ignore_errors=True)
    return job, status, seconds, processor


def cache_env(build):
    """Environment of the test runs, with ccache for the Verilator objects when it is installed."""
    env = dict(os.environ)
    if shutil.which("ccache") is None:
        print("ccache is not installed, so every mutant compiles its whole model")
        return env
    env["OBJCACHE"] = "ccache"
    env["CCACHE_DIR"] = os.path.abspath(os.path.join(build, "ccache"))
    env["CCACHE_BASEDIR"] = os.path.abspath(build)
    env["CCACHE_NOHASHDIR"] = "1"
    return env


def run(args):
    units = args.units.split()
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        sys.exit(f"unknown units: {' '.join(unknown)}")
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split()]
    if not units:
        print("no units listed, no mutant run")
        return 0
    if not rows:
        print(f"{args.table} has no rows to run")
        return 1
    # a table of hand-planted faults has no shares to fill
    short = [unit for unit in units if not args.ids and args.table == TABLE and
             sum(row["unit"] == unit for row in rows) < UNITS[unit][1]]
    if short:
        print(f"the table lacks rows for {' '.join(short)}, run the draw first")
        return 1
    os.makedirs(args.build, exist_ok=True)
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, reason = line.rstrip("\n").split("\t", 1)
                    waived[mutant] = reason
    tests = sorted({row["test"] for row in rows} if args.ids or args.table != TABLE else
                   {test for unit in units for test in unit_files(unit).values()}
                   | {row["test"] for row in rows})
    groups = {}
    for test in tests:
        groups.setdefault(build_group(test), []).append(test)
    load = {group: sum(build_group(row["test"]) == group for row in rows) for group in groups}

    # Baselines start first, the most used build first, and every mutant waits for the baseline
    # of its build. The mutants of the least used builds come first, so that the workers have
    # work while the large builds fill the object cache.
    order = sorted(groups, key=lambda group: -load[group])
    jobs = [("baseline", {"group": group, "tests": groups[group]}) for group in order]
    jobs += [("mutant", row) for row in sorted(rows, key=lambda row: load[build_group(row["test"])])]
    baselines = {group: threading.Event() for group in groups}
    env = cache_env(args.build)
    results = {}
    processor = {}
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_one, job, args, env, baselines) for job in jobs]
        for future in concurrent.futures.as_completed(futures):
            (kind, row), status, seconds, used = future.result()
            key = row["id"] if kind == "mutant" else f"baseline-{row['group']}"
            results[key] = status
            processor[key] = used
            print(f"{key:24} {status:8} {seconds:6.0f} s {used:6.0f} s processor", flush=True)
    wall = time.time() - start

    failed = False
    for group in order:
        if results[f"baseline-{group}"] != "pass":
            print(f"{' '.join(groups[group])} fails without a mutant "
                  f"({results[f'baseline-{group}']}), so its mutants prove nothing")
            failed = True
    outcome = {"fail": "killed", "pass": "survived", "timeout": "timeout", "nobuild": "nobuild",
               "gone": "gone", "unchecked": "unchecked"}
    for row in rows:
        if (results[f"baseline-{build_group(row['test'])}"] != "pass"
                and results[row["id"]] != "gone"):
            results[row["id"]] = "unchecked"
    with open(os.path.join(args.build, "results.tsv"), "w") as handle:
        handle.write("id\tunit\tresult\tprocessor s\tfirst failure\n")
        for row in rows:
            handle.write(f"{row['id']}\t{row['unit']}\t{outcome[results[row['id']]]}\t"
                         f"{processor[row['id']]:.0f}\t"
                         f"{first_failure(os.path.join(args.build, row['id'] + '.log'))}\n")
    counts = {}
    for row in rows:
        result = outcome[results[row["id"]]]
        if result == "survived" and row["id"] in waived:
            result = "waived"
            print(f"{row['id']} survived, waived: {waived[row['id']]}")
        elif result != "killed":
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}: {result}")
        counts[result] = counts.get(result, 0) + 1
        if result in ("survived", "timeout", "nobuild", "gone", "unchecked"):
            failed = True
    if len(waived) > 2:
        print(f"{len(waived)} waived mutants, at most 2 are allowed")
        failed = True
    summary = ", ".join(f"{counts.get(name, 0)} {name}" for name in
                        ("killed", "survived", "waived", "timeout", "nobuild", "gone", "unchecked"))
    named = units if args.table == TABLE else sorted({row["unit"] for row in rows})
    print(f"mutants of {' '.join(named)}: {summary}")
    print(f"mutant run took {wall:.0f} s and {sum(processor.values()):.0f} s of processor time "
          f"on {args.jobs} jobs")
    return 1 if failed else 0


def prune(args):
    rows = read_table()
    results = {}
    path = os.path.join(args.build, "results.tsv")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle.read().split("\n")[1:]:
                if line:
                    mutant, _, result = line.split("\t")[:3]
                    results[mutant] = result
    kept = []
    with open(RETIRED, "a") as retired:
        for row in rows:
            if locate(row) is None or results.get(row["id"]) == "nobuild":
                reason = "no build" if locate(row) else "line gone"
                print(f"{row['id']} leaves the table: {reason}")
                retired.write(f"{row['id']}\t{reason}\t{row['file']}:{row['line']}\n")
            else:
                kept.append(row)
    write_table(kept)


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("action", choices=["draw", "draw-file", "run", "prune"])
    parser.add_argument("--file", default="", help="with draw-file, the RTL file to draw from")
    parser.add_argument("--count", type=int, default=1, help="with draw-file, rows to add")
    parser.add_argument("--test", default="", help="with draw-file, the test of the new rows")
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--table", default=TABLE, help="with run, the table of faults to apply")
    parser.add_argument("--waivers", default=WAIVERS, help="with run, the waivers of that table")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--test-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    if args.action == "draw":
        draw(args)
    elif args.action == "draw-file":
        draw_file(args)
    elif args.action == "prune":
        prune(args)
    else:
        sys.exit(run(args))


if __name__ == "__main__":
    main()
