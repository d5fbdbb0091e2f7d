#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time

# a failure under --fail-fast stops the runs still going
STOPPING = threading.Event()
RUNNING = set()
LOCK = threading.Lock()


def read_list(path, groups, prefix):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 6)
            name, group, status, seed, top, lists = fields[:6]
            extra = fields[6] if len(fields) > 6 else ""
            if groups and group not in groups:
                continue
            if prefix and not name.startswith(prefix):
                continue
            tests.append({
                "name": name, "group": group, "status": status, "seed": seed,
                "top": top, "lists": lists.replace(",", " "), "extra": extra,
            })
    return tests


def run_test(test, build, timeout, target):
    log = os.path.join(build, test["name"] + ".log")
    command = [
        "make", "-s", target,
        f"SIM_LISTS={test['lists']}",
        f"SIM_TOP={test['top']}",
        f"SEED={test['seed']}",
        f"SIM_ARGS={test['extra']}",
        f"SIM_LOG={log}",
    ]
    start = time.time()
    if STOPPING.is_set():
        return test, False, 0.0, [], "not run after an earlier failure\n"
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True)
    with LOCK:
        RUNNING.add(process)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        code, output = -1, "wall-clock time-out\n"
    with LOCK:
        RUNNING.discard(process)
    seconds = time.time() - start
    text = output
    if os.path.exists(log):
        with open(log, "rb") as handle:
            handle.seek(max(0, os.path.getsize(log) - 200000))
            text = handle.read().decode(errors="replace") + output
    # a run passes only with exit 0 and its own closing line
    if target != "sim":
        return test, code == 0, seconds, [], text
    passed = (code == 0 and re.search(r"\bpass(ed)?\b", text, re.I) is not None
              and re.search(r"\bFAIL(ED)?\b", text) is None)
    figures = [line.strip() for line in text.splitlines() if line.startswith("FIGURE ")]
    return test, passed, seconds, figures, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.txt")
    parser.add_argument("--group", action="append")
    parser.add_argument("--prefix", default="")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--compile-only", action="store_true")
    parser.add_argument("--fail-fast", action="store_true")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    tests = read_list(args.list, args.group, args.prefix)
    if not tests:
        print("no tests selected")
        return 1

    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        target = "sim-compile" if args.compile_only else "sim"
        futures = [pool.submit(run_test, test, args.build, args.timeout, target)
                   for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, ok, seconds, figures, text = future.result()
            if ok:
                verdict = "PASS"
                passed += 1
            elif test["status"] == "known":
                verdict = "KNOWN"
                known += 1
            else:
                verdict = "FAIL"
                failed += 1
            print(f"{verdict:<5} {test['name']:<32} {seconds:6.1f} s", flush=True)
            if verdict == "FAIL" and args.fail_fast and not STOPPING.is_set():
                STOPPING.set()
                with LOCK:
                    for process in RUNNING:
                        try:
                            os.killpg(process.pid, signal.SIGKILL)
                        except ProcessLookupError:
                            pass
            for figure in figures:
                print("      " + figure)
            if verdict != "PASS":
                tail = [line for line in text.splitlines() if line.strip()][-12:]
                for line in tail:
                    print("      | " + line[:200])
    if known:
        print(f"{known} known failures, listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
