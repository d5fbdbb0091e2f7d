#!/usr/bin/env python3
import argparse
import collections
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import add_arguments, read_list, run_rows, source_digest  # noqa: E402

# the least share of the design's lines and of its branches that the runs must reach
TARGET = 90.0

KEY_FIELD = re.compile("\x01([^\x02]*)\x02([^\x01]*)")


def read_rows(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                names.append(line)
    return names


def select(tests, names):
    by_name = {test["name"]: test for test in tests}
    missing = [name for name in names if name not in by_name]
    if missing:
        raise SystemExit("coverage rows not in the test list: " + ", ".join(missing))
    chosen, left_out = [], []
    for test in tests:
        if test["group"] == "unit" and test["status"] == "pass":
            (chosen if "verilator" in test["simulators"] else left_out).append(test)
        elif test["group"] in ("top", "perf") and "verilator" in test["simulators"]:
            chosen.append(test)
    for name in names:
        test = by_name[name]
        if test["status"] != "pass":
            raise SystemExit(f"coverage row {name} has status {test['status']}")
        if test not in chosen:
            chosen.append(test)
    return chosen, left_out


def earlier_runs(path, digest):
    # coverage files of the last test pass, if it ran on the same sources
    runs = {}
    if not os.path.exists(path):
        return runs
    with open(path) as handle:
        if handle.readline().strip() != f"# {digest}":
            return runs
        for line in handle:
            name, simulator, verdict, _, data = line.rstrip("\n").split("\t")
            if simulator == "verilator" and verdict == "pass" and os.path.exists(data):
                runs[name] = data
    return runs


def parse_point(key):
    return dict(KEY_FIELD.findall(key))


def read_points(path):
    points = []
    with open(path) as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            points.append((key, parse_point(key), int(count)))
    return points


def read_waivers(path):
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 4 or not fields[3].strip():
                raise SystemExit(f"{path}:{number}: needs file, lines, kind and a reason")
            file_name, lines, kind, reason = fields
            if kind not in ("line", "branch", "all"):
                raise SystemExit(f"{path}:{number}: kind must be line, branch or all")
            first, _, last = lines.partition("-")
            waivers.append({"file": file_name, "first": int(first), "last": int(last or first),
                            "kind": kind, "reason": reason, "used": 0, "where": number})
    return waivers


def waived(point, waivers):
    line = int(point["l"])
    kind = point["t"]
    for waiver in waivers:
        if (waiver["file"] == point["f"] and waiver["first"] <= line <= waiver["last"]
                and waiver["kind"] in (kind, "all")):
            waiver["used"] += 1
            return True
    return False


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first:
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def summarize(merged, args):
    points = read_points(merged)
    waivers = read_waivers(args.waivers)
    rtl = [(key, point, count) for key, point, count in points
           if point.get("f", "").startswith("rtl/")]

    # one entry per source position, hit if any instance in any build hit it
    positions = {}
    for key, point, count in rtl:
        if point["t"] not in ("line", "branch"):
            continue
        if waived(point, waivers):
            continue
        where = (point["f"], int(point["l"]), point.get("n", ""), point["t"], point.get("o", ""))
        entry = positions.setdefault(where, {"point": point, "count": 0})
        entry["count"] += count

    stale = [waiver for waiver in waivers if waiver["used"] == 0]
    for waiver in stale:
        print(f"{args.waivers}:{waiver['where']}: exclusion matches no point")

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for (file_name, _, _, kind, _), entry in positions.items():
        hit = entry["count"] > 0
        if kind == "line":
            for number in span_lines(entry["point"].get("S", entry["point"]["l"])):
                lines[file_name][number] = lines[file_name].get(number, False) or hit
        else:
            branches[file_name][1] += 1
            branches[file_name][0] += int(hit)

    files = sorted(set(lines) | set(branches))

    # every module of the design list must have been measured, the top-level wrappers included
    unmeasured = [name for name in design_modules(args.design_list) if name not in files]
    for name in unmeasured:
        print(f"{name}: no coverage points in the merged data")
    rows = []
    totals = [0, 0, 0, 0]
    for file_name in files:
        line_hit = sum(lines[file_name].values())
        line_total = len(lines[file_name])
        branch_hit, branch_total = branches[file_name]
        module = os.path.splitext(os.path.basename(file_name))[0]
        rows.append((module, line_hit, line_total, branch_hit, branch_total))
        for index, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            totals[index] += value

    # holes by file, as runs of missed lines
    with open(os.path.join(args.out, "holes.txt"), "w") as handle:
        for file_name in files:
            missed = sorted(number for number, hit in lines[file_name].items() if not hit)
            missed_branches = sorted((point["point"]["l"], point["point"].get("o", ""))
                                     for where, point in positions.items()
                                     if where[0] == file_name and where[3] == "branch"
                                     and point["count"] == 0)
            if not missed and not missed_branches:
                continue
            runs = []
            for number in missed:
                if runs and number == runs[-1][1] + 1:
                    runs[-1][1] = number
                else:
                    runs.append([number, number])
            text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in runs)
            if missed:
                handle.write(f"{file_name}: {len(missed)} lines missed: {text}\n")
            if missed_branches:
                text = ", ".join(f"{line} {kind}" for line, kind in missed_branches)
                handle.write(f"{file_name}: {len(missed_branches)} branches missed: {text}\n")

    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write(f"{'module':<20} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}\n")
        for module, line_hit, line_total, branch_hit, branch_total in rows:
            handle.write(f"{module:<20} {line_hit:>6}/{line_total:<6} "
                         f"{percent(line_hit, line_total):6.1f} "
                         f"{branch_hit:>6}/{branch_total:<6} "
                         f"{percent(branch_hit, branch_total):6.1f}\n")
        handle.write(f"{'total':<20} {totals[0]:>6}/{totals[1]:<6} "
                     f"{percent(totals[0], totals[1]):6.1f} "
                     f"{totals[2]:>6}/{totals[3]:<6} {percent(totals[2], totals[3]):6.1f}\n")

    # cover properties, hit if any instance hit them
    covers = {}
    for key, point, count in rtl:
        if point["t"] != "user":
            continue
        name = (os.path.splitext(os.path.basename(point["f"]))[0], point.get("o", ""))
        covers[name] = covers.get(name, 0) + count
    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        hit = sum(1 for count in covers.values() if count > 0)
        for (module, name), count in sorted(covers.items()):
            handle.write(f"{module:<20} {name:<40} {count}\n")
        handle.write(f"cover properties hit: {hit} of {len(covers)}\n")

    # annotated sources of the design only
    design = os.path.join(args.out, "design.dat")
    with open(design, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, point, count in rtl:
            if point["t"] in ("line", "branch"):
                handle.write(f"C '{key}' {count}\n")
    annotated = os.path.join(args.out, "annotated")
    code = subprocess.run([args.verilator_coverage, "--annotate", annotated, "--annotate-all",
                           design], capture_output=True, text=True)
    if code.returncode != 0:
        print(code.stdout + code.stderr)
        return False
    return not stale and not unmeasured


def design_modules(path):
    names = []
    with open(path) as handle:
        for line in handle:
            name = line.split("//", 1)[0].strip()
            if name.endswith(".sv") and os.path.exists(name):
                with open(name) as source:
                    if re.search(r"^\s*module\b", source.read(), re.M):
                        names.append(name)
    return names


def main():
    parser = argparse.ArgumentParser()
    add_arguments(parser)
    parser.add_argument("--rows", default="")
    parser.add_argument("--waivers", default="dv/coverage_waivers.tsv")
    parser.add_argument("--design-list", default="rtl/bhm.f")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--summary-only", action="store_true")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    if args.summary_only:
        return 0 if summarize(merged, args) else 1

    tests, left_out = select(read_list(args.list, None, ""), read_rows(args.rows) if args.rows else [])
    for test in left_out:
        print(f"not in coverage: {test['name']} runs in the event-driven simulator only")
    data = earlier_runs(os.path.join(args.build, "results.tsv"), source_digest(args.verilator))
    missing = [test for test in tests if test["name"] not in data]
    print(f"coverage of {len(tests)} rows, {len(tests) - len(missing)} from the test pass")
    failed = 0
    for test, _, passed, _, path in run_rows(missing, args, "verilator"):
        if passed:
            data[test["name"]] = path
        else:
            failed += 1
    if failed:
        print(f"{failed} builds or runs failed, coverage not merged")
        return 1

    files = sorted(data[test["name"]] for test in tests)
    code = subprocess.run([args.verilator_coverage, "--write", merged] + files)
    if code.returncode != 0:
        return 1
    ok = summarize(merged, args)
    with open(os.path.join(args.out, "summary.txt")) as handle:
        lines = handle.readlines()
    print("".join(lines), end="")
    with open(os.path.join(args.out, "cover_points.txt")) as handle:
        print(handle.readlines()[-1], end="")

    # the totals of lines and branches against the target
    words = lines[-1].split()
    for kind, ratio in (("lines", words[1]), ("branches", words[3])):
        hit, total = (int(number) for number in ratio.split("/"))
        if not total or percent(hit, total) < TARGET:
            print(f"{kind}: {ratio} is below the target of {TARGET:.0f} %")
            ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
