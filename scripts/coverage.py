#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import read_list  # noqa: E402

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
    chosen = [test for test in tests if test["group"] == "unit" and test["status"] == "pass"]
    for name in names:
        test = by_name[name]
        if test["status"] != "pass":
            raise SystemExit(f"coverage row {name} has status {test['status']}")
        if test not in chosen:
            chosen.append(test)
    return chosen


def split_args(extra):
    words = shlex.split(extra)
    params = sorted(word for word in words if word.startswith("-G"))
    plusargs = [word for word in words if not word.startswith("-G")]
    return params, plusargs


def build_key(test):
    params, _ = split_args(test["extra"])
    text = " ".join([test["top"], test["lists"]] + params)
    digest = hashlib.sha1(text.encode()).hexdigest()[:8]
    return f"{test['top']}_{digest}", test["top"], test["lists"].split(), params


def run_logged(command, log, timeout):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            return result.returncode
        except subprocess.TimeoutExpired:
            handle.write("wall-clock time-out\n")
            return -1


def build(key, top, lists, params, args):
    folder = os.path.join(args.build, "obj", key)
    os.makedirs(folder, exist_ok=True)
    command = shlex.split(args.verilator) + ["--top-module", top, "--Mdir", folder]
    for file_list in lists:
        command += ["-f", file_list]
    command += params
    start = time.time()
    code = run_logged(command, os.path.join(args.build, "obj", key + ".log"), args.build_timeout)
    return key, code == 0, time.time() - start


def run(test, binary, args):
    _, plusargs = split_args(test["extra"])
    plusargs = [word.replace("REGS_OFFSETS", args.regs_offsets) for word in plusargs]
    folder = os.path.join(args.build, "runs")
    data = os.path.join(folder, test["name"] + ".dat")
    log = os.path.join(folder, test["name"] + ".log")
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    # the simulator's random start maps to a random value in every register, from the row's seed
    if "+RANDOM_START" in plusargs:
        command.append("+verilator+rand+reset+2")
    command += plusargs
    start = time.time()
    code = run_logged(command, log, args.timeout)
    with open(log, "rb") as handle:
        handle.seek(max(0, os.path.getsize(log) - 200000))
        text = handle.read().decode(errors="replace")
    passed = (code == 0 and re.search(r"\bpass(ed)?\b", text, re.I) is not None
              and re.search(r"\bFAIL(ED)?\b", text) is None)
    problem = ""
    if not passed:
        problem = f"exit {code}"
    elif not os.path.exists(data):
        problem = "no coverage file"
    return test, problem, time.time() - start, text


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
    with open(os.path.join(args.build, "holes.txt"), "w") as handle:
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

    with open(os.path.join(args.build, "summary.txt"), "w") as handle:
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
    with open(os.path.join(args.build, "cover_points.txt"), "w") as handle:
        hit = sum(1 for count in covers.values() if count > 0)
        for (module, name), count in sorted(covers.items()):
            handle.write(f"{module:<20} {name:<40} {count}\n")
        handle.write(f"cover properties hit: {hit} of {len(covers)}\n")

    # annotated sources of the design only
    design = os.path.join(args.build, "design.dat")
    with open(design, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, point, count in rtl:
            if point["t"] in ("line", "branch"):
                handle.write(f"C '{key}' {count}\n")
    annotated = os.path.join(args.build, "annotated")
    code = subprocess.run([args.verilator_coverage, "--annotate", annotated, "--annotate-all",
                           design], capture_output=True, text=True)
    if code.returncode != 0:
        print(code.stdout + code.stderr)
        return False
    return not stale


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--rows", default="dv/coverage_rows.txt")
    parser.add_argument("--waivers", default="dv/coverage_waivers.tsv")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--regs-offsets", required=True)
    parser.add_argument("--summary-only", action="store_true")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.build, "runs"), exist_ok=True)
    merged = os.path.join(args.build, "merged.dat")
    if args.summary_only:
        return 0 if summarize(merged, args) else 1

    tests = select(read_list(args.list, None, ""), read_rows(args.rows))
    keys = {}
    for test in tests:
        key, top, lists, params = build_key(test)
        keys[key] = (top, lists, params)
        test["key"] = key

    # each row runs as soon as its build is done, the largest builds first
    failed = 0
    data = []
    order = sorted(keys, key=lambda key: (-len(keys[key][1]), key))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.build_jobs) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as runners:
        pending = {builders.submit(build, key, *keys[key], args) for key in order}
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if len(result) == 3:
                    key, ok, seconds = result
                    print(f"{'BUILT' if ok else 'FAIL':<5} {key:<32} {seconds:6.1f} s",
                          flush=True)
                    for test in tests:
                        if test["key"] != key:
                            continue
                        if not ok:
                            print(f"FAIL  {test['name']:<32} not built", flush=True)
                            failed += 1
                            continue
                        binary = os.path.join(args.build, "obj", key, "V" + test["top"])
                        pending.add(runners.submit(run, test, binary, args))
                    failed += 0 if ok else 1
                    continue
                test, problem, seconds, text = result
                print(f"{'FAIL' if problem else 'PASS':<5} {test['name']:<32} {seconds:6.1f} s "
                      f"{problem}", flush=True)
                if problem:
                    failed += 1
                    tail = [line for line in text.splitlines() if line.strip()][-12:]
                    for line in tail:
                        print("      | " + line[:200])
                else:
                    data.append(os.path.join(args.build, "runs", test["name"] + ".dat"))

    if failed:
        print(f"{failed} builds or runs failed, coverage not merged")
        return 1
    code = subprocess.run([args.verilator_coverage, "--write", merged] + sorted(data))
    if code.returncode != 0:
        return 1
    ok = summarize(merged, args)
    with open(os.path.join(args.build, "summary.txt")) as handle:
        print(handle.read(), end="")
    with open(os.path.join(args.build, "cover_points.txt")) as handle:
        print(handle.readlines()[-1], end="")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
