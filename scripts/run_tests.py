#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import tempfile
import threading
import time

# a failure under --fail-fast stops the runs still going
STOPPING = threading.Event()
RUNNING = set()
LOCK = threading.Lock()

# CPU seconds of the last command that this thread ran, with all its children
CPU = threading.local()

# group column: GROUP runs in the event-driven simulator, GROUP:verilator in Verilator, GROUP:both in each
MARKERS = {"": ["event"], "verilator": ["verilator"], "both": ["event", "verilator"]}
SOURCES = ["rtl", "dv", "include"]


def read_list(path, groups, prefix):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 6)
            name, group, status, seed, top, lists = fields[:6]
            extra = fields[6] if len(fields) > 6 else ""
            group, _, marker = group.partition(":")
            if marker not in MARKERS:
                raise SystemExit(f"{path}:{number}: unknown simulator {marker}")
            if groups and group not in groups:
                continue
            if prefix and not name.startswith(prefix):
                continue
            tests.append({
                "name": name, "group": group, "status": status, "seed": seed,
                "top": top, "lists": lists.replace(",", " "), "extra": extra,
                "simulators": MARKERS[marker],
            })
    return tests


def split_args(extra):
    words = shlex.split(extra)
    params = sorted(word for word in words if word.startswith("-G"))
    plusargs = [word for word in words if not word.startswith("-G")]
    return params, plusargs


def build_key(test):
    params, _ = split_args(test["extra"])
    text = " ".join([test["top"], test["lists"]] + params)
    return f"{test['top']}_{hashlib.sha1(text.encode()).hexdigest()[:8]}"


def source_digest(extra=""):
    digest = hashlib.sha1(extra.encode())
    for folder in SOURCES:
        for root, dirs, files in os.walk(folder):
            dirs.sort()
            for file_name in sorted(files):
                path = os.path.join(root, file_name)
                digest.update(path.encode())
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def judge(code, text):
    # a run passes only with exit 0, its own closing line and no FAIL
    return (code == 0 and re.search(r"\bpass(ed)?\b", text, re.I) is not None
            and re.search(r"\bFAIL(ED)?\b", text) is None)


def tail(path):
    if not os.path.exists(path):
        return ""
    with open(path, "rb") as handle:
        handle.seek(max(0, os.path.getsize(path) - 200000))
        return handle.read().decode(errors="replace")


def start(command, timeout, log=None):
    CPU.seconds = 0.0
    if STOPPING.is_set():
        return -2, "not run after an earlier failure\n"
    output = open(log, "w") if log else subprocess.PIPE
    usage = tempfile.NamedTemporaryFile("r", suffix=".cpu")
    command = ["/usr/bin/time", "-q", "-f", "%U %S", "-o", usage.name] + list(command)
    process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    with LOCK:
        RUNNING.add(process)
    try:
        text, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        code, text = -1, "wall-clock time-out\n"
    with LOCK:
        RUNNING.discard(process)
    fields = usage.read().split()
    usage.close()
    if len(fields) == 2:
        CPU.seconds = float(fields[0]) + float(fields[1])
    if log:
        output.close()
        if code == -1:
            with open(log, "a") as handle:
                handle.write(text)
    return code, text or ""


def run_event(test, args, target="sim"):
    log = os.path.join(args.build, test["name"] + ".log")
    command = ["make", "-s", target, f"SIM_LISTS={test['lists']}", f"SIM_TOP={test['top']}",
               f"SEED={test['seed']}", f"SIM_ARGS={test['extra']}", f"SIM_LOG={log}"]
    code, output = start(command, args.timeout)
    if target != "sim":
        return code == 0, output, None
    text = tail(log) + output
    return judge(code, text), text, None


class Verilator:
    def __init__(self, args):
        self.args = args
        self.command = shlex.split(args.verilator)
        self.optimize = shlex.split(args.verilator_optimize)
        self.optimized_tops = args.optimized_tops.split()
        self.digest = source_digest(args.verilator)
        self.built = {}

    def warm(self):
        # every build compiles the same runtime library, so one small build fills the compiler
        # cache before the parallel builds would each miss it
        folder = os.path.join(self.args.build, "verilator", "warm")
        os.makedirs(folder, exist_ok=True)
        source = os.path.join(folder, "warm.sv")
        with open(source, "w") as handle:
            handle.write("module warm;\n  initial begin\n    #1 $finish;\n  end\nendmodule\n")
        command = self.command + ["--top-module", "warm", "--Mdir", folder, source]
        code, _ = start(command, self.args.build_timeout, folder + ".log")
        return code == 0

    def build(self, test):
        key = build_key(test)
        folder = os.path.join(self.args.build, "verilator", key)
        stamp = os.path.join(folder, "built")
        params, _ = split_args(test["extra"])
        command = list(self.command)
        if test["top"] in self.optimized_tops:
            command += self.optimize
        command += ["--top-module", test["top"], "--Mdir", folder]
        for file_list in test["lists"].split():
            command += ["-f", file_list]
        command += params
        # a build is reused while the sources and the command are unchanged
        digest = self.digest + " ".join(command)
        if os.path.exists(stamp) and open(stamp).read() == digest:
            return True, ""
        os.makedirs(folder, exist_ok=True)
        if os.path.exists(stamp):
            os.remove(stamp)
        log = folder + ".log"
        code, _ = start(command, self.args.build_timeout, log)
        if code != 0:
            return False, tail(log)
        with open(stamp, "w") as handle:
            handle.write(digest)
        return True, ""

    def run(self, test):
        key = build_key(test)
        if not self.built.get(key):
            return False, "not built\n", None
        _, plusargs = split_args(test["extra"])
        plusargs = [word.replace("REGS_OFFSETS", self.args.regs_offsets) for word in plusargs]
        folder = os.path.join(self.args.build, "verilator", "runs")
        os.makedirs(folder, exist_ok=True)
        data = os.path.join(folder, test["name"] + ".dat")
        log = os.path.join(folder, test["name"] + ".log")
        if os.path.exists(data):
            os.remove(data)
        binary = os.path.join(self.args.build, "verilator", key, "V" + test["top"])
        command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
        # the random start of a row is a random value in every register, from the row's seed
        if "+RANDOM_START" in plusargs:
            command.append("+verilator+rand+reset+2")
        code, _ = start(command + plusargs, self.args.timeout, log)
        text = tail(log)
        passed = judge(code, text)
        if passed and not os.path.exists(data):
            return False, text + "no coverage file\n", None
        return passed, text, data if passed else None


def report(test, name, passed, seconds, text, args, cpu=0.0):
    verdict = "PASS" if passed else "KNOWN" if test["status"] == "known" else "FAIL"
    print(f"{verdict:<5} {test['name']:<32} {name:<9} {seconds:6.1f} s {cpu:7.1f} s CPU",
          flush=True)
    if verdict == "FAIL" and args.fail_fast and not STOPPING.is_set():
        STOPPING.set()
        with LOCK:
            for process in RUNNING:
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass
    for line in text.splitlines():
        if line.startswith("FIGURE ") and passed:
            print("      " + line.strip())
    if not passed:
        for line in [line for line in text.splitlines() if line.strip()][-12:]:
            print("      | " + line[:200])


def run_rows(tests, args, simulator=None):
    verilator = Verilator(args) if args.verilator else None
    runs = [(test, name) for test in tests
            for name in ([simulator] if simulator else test["simulators"])]
    if verilator is None and any(name == "verilator" for _, name in runs):
        raise SystemExit("rows for Verilator need --verilator")

    # builds first, then the top-level runs, and a build's runs once it is done
    waiting = {}
    ready = []
    for test, name in runs:
        if name == "verilator":
            key = build_key(test)
            if key not in waiting:
                waiting[key] = []
                ready.append((0 if test["top"] == "tb_top" else 1, "build", test))
            waiting[key].append(test)
        else:
            ready.append((2 if test["top"] == "tb_top" else 3, "event", test))
    ready.sort(key=lambda task: task[0])
    if waiting:
        begin = time.time()
        warmed = verilator.warm()
        print(f"{'WARM' if warmed else 'MISS':<5} {'runtime library':<32} {'verilator':<9} "
              f"{time.time() - begin:6.1f} s {CPU.seconds:7.1f} s CPU", flush=True)
        usage_warm = [("build", CPU.seconds)]
    else:
        usage_warm = []
    if args.first:
        ready.sort(key=lambda task: task[2]["name"] != args.first)
    condition = threading.Condition()
    busy = [0]
    results = []
    usage = list(usage_warm)

    def work():
        while True:
            with condition:
                while not ready and busy[0]:
                    condition.wait()
                if not ready:
                    condition.notify_all()
                    return
                _, kind, test = ready.pop(0)
                busy[0] += 1
            try:
                new = task(kind, test)
            except Exception as error:  # a crash of the runner fails the row, never passes it
                new = []
                with condition:
                    report(test, kind, False, 0.0, repr(error), args)
                    results.append((test, kind, False, 0.0, None))
            with condition:
                ready.extend(new)
                ready.sort(key=lambda task: task[0])
                busy[0] -= 1
                condition.notify_all()

    def task(kind, test):
        begin = time.time()
        CPU.seconds = 0.0
        new = []
        if kind == "build":
            key = build_key(test)
            ok, text = verilator.build(test)
            verilator.built[key] = ok
            cpu = CPU.seconds
            print(f"{'BUILT' if ok else 'FAIL':<5} {key:<32} {'verilator':<9} "
                  f"{time.time() - begin:6.1f} s {cpu:7.1f} s CPU", flush=True)
            with condition:
                usage.append(("build", cpu))
            if not ok:
                for line in [line for line in text.splitlines() if line.strip()][-12:]:
                    print("      | " + line[:200])
            new = [(2 if test["top"] == "tb_top" else 3, "verilator", row)
                   for row in waiting[key]]
        else:
            if kind == "verilator":
                passed, text, data = verilator.run(test)
            else:
                target = "sim-compile" if args.compile_only else "sim"
                passed, text, data = run_event(test, args, target)
            cpu = CPU.seconds
            with condition:
                report(test, kind, passed, time.time() - begin, text, args, cpu)
                results.append((test, kind, passed, time.time() - begin, data))
                usage.append((kind, cpu))
        return new

    jobs = 1 if args.first else args.jobs
    workers = [threading.Thread(target=work) for _ in range(jobs)]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    totals = {}
    for kind, cpu in usage:
        totals[kind] = totals.get(kind, 0.0) + cpu
    if totals:
        print("CPU time: " + ", ".join(f"{kind} {seconds / 60:.1f} min"
                                       for kind, seconds in sorted(totals.items())), flush=True)
    return results


def write_results(results, args):
    path = os.path.join(args.build, "results.tsv")
    with open(path, "w") as handle:
        handle.write(f"# {source_digest(args.verilator)}\n")
        for test, name, passed, seconds, data in results:
            handle.write(f"{test['name']}\t{name}\t{'pass' if passed else 'fail'}\t"
                         f"{seconds:.1f}\t{data or '-'}\n")


def add_arguments(parser):
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--build-timeout", type=int, default=7200)
    parser.add_argument("--verilator", default="")
    parser.add_argument("--verilator-optimize", default="")
    parser.add_argument("--optimized-tops", default="")
    parser.add_argument("--regs-offsets", default="build/regs/header_offsets.txt")
    parser.add_argument("--first", default="")
    parser.add_argument("--fail-fast", action="store_true")
    parser.add_argument("--compile-only", action="store_true")


def main():
    parser = argparse.ArgumentParser()
    add_arguments(parser)
    parser.add_argument("--group", action="append")
    parser.add_argument("--prefix", default="")
    parser.add_argument("--simulator", choices=["event", "verilator"])
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    tests = read_list(args.list, args.group, args.prefix)
    if not tests:
        print("no tests selected")
        return 1
    simulator = "event" if args.compile_only else args.simulator
    results = run_rows(tests, args, simulator)
    if not args.compile_only:
        write_results(results, args)

    # a row passes when every run it needs passed, so a missing result fails it
    needed = {test["name"]: 1 if simulator else len(test["simulators"]) for test in tests}
    for test, _, passed, _, _ in results:
        needed[test["name"]] -= int(passed)
    verdicts = {name: count == 0 for name, count in needed.items()}
    statuses = {test["name"]: test["status"] for test in tests}
    passed = sum(verdicts.values())
    known = sum(1 for name, ok in verdicts.items() if not ok and statuses[name] == "known")
    failed = len(verdicts) - passed - known
    if known:
        print(f"{known} known failures, listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
