#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "first"]

# ordered operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" <= ", " < "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"\(!", "("),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|grant|gnt|req|full|empty|ok|hit|busy|last|stall|hold)\b|_valid|_ready|_ok|_gnt|_req"
)
# assertions, resets and generate structure are not mutated
NOT_LOGIC = re.compile(r"\|->|\|=>|rst_ni|: g_|\$")
ASSIGN_NB = re.compile(r"^\s*(if \(.*\) )?[\w\[\]\.:' ]+\s<=\s")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|end|begin|else\s*$|\)|\(|function|endfunction|assign\s+\w+\s*=\s*'0;)")


def unit_files(units):
    out = {}
    for unit, pattern in units:
        files = sorted(
            os.path.join("rtl", f)
            for f in os.listdir("rtl")
            if re.fullmatch(pattern, f)
        )
        out[unit] = files
    return out


def read_units(path):
    units = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            # an optional fifth field limits the draw to lines that match it
            name, pattern, test, count, *match = line.split(None, 4)
            units.append((name, pattern, test, int(count), match[0] if match else ""))
    return units


def line_text(entry):
    path, number = entry.rsplit(":", 1)
    with open(path) as handle:
        return handle.read().splitlines()[int(number) - 1]


def mutate(text):
    # a nonblocking assignment keeps its arrow; only the right-hand side is mutated
    head, body = "", text
    match = ASSIGN_NB.match(text)
    if match:
        head, body = text[: match.end()], text[match.end():]
    for pattern, replacement in OPERATORS:
        if re.search(pattern, body):
            return head + re.sub(pattern, replacement, body, count=1)
    return None


def candidates(files):
    control, data = [], []
    for path in files:
        with open(path) as handle:
            simulation_only = 0
            in_reset = False
            macro_depth = 0
            for number, text in enumerate(handle, 1):
                body = text.split("//")[0].rstrip()
                # the continuation lines of an assertion or cover macro are checking code too
                if macro_depth or "`BHM_" in body:
                    macro_depth = max(0, macro_depth + body.count("(") - body.count(")"))
                    continue
                # checking code under ifndef SYNTHESIS is not design logic
                directive = body.strip()
                if directive.startswith("`ifndef SYNTHESIS") or (
                        simulation_only and directive.startswith(("`ifdef", "`ifndef"))):
                    simulation_only += 1
                elif directive.startswith("`endif") and simulation_only:
                    simulation_only -= 1
                if simulation_only:
                    continue
                # the reset branch of a register block holds reset values only
                if "if (!rst_ni)" in body:
                    in_reset = True
                elif in_reset and body.strip().startswith("end else"):
                    in_reset = False
                if in_reset:
                    continue
                if not body.strip() or SKIP.match(body) or "BHM_" in body or NOT_LOGIC.search(body):
                    continue
                if mutate(body) is None:
                    continue
                entry = f"{path}:{number}"
                if CONTROL_WORDS.search(body):
                    control.append(entry)
                else:
                    data.append(entry)
    return control, data


def shuf(entries, count, seed):
    if not entries or count <= 0:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write((str(seed) * 4096).encode())
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(entries) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [line for line in result.stdout.splitlines() if line]


def load_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]


def write_table(rows):
    header = (
        "# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n"
    )
    with open(TABLE, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    units = read_units(args.units)
    rows = load_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for name, pattern, test, count, match in units:
        if args.unit and name not in args.unit:
            continue
        if any(row["unit"] == name for row in rows):
            continue
        files = unit_files([(name, pattern)])[name]
        control, data = candidates(files)
        if match:
            control, data = (
                [entry for entry in group if re.search(match, line_text(entry))]
                for group in (control, data))
        half = (count + 1) // 2
        chosen = [("control", e) for e in shuf(control, half, args.seed)]
        chosen += [("data", e) for e in shuf(data, count - len(chosen), args.seed)]
        for kind, entry in chosen:
            path, number = entry.rsplit(":", 1)
            if (path, number) in taken:
                continue
            with open(path) as handle:
                text = handle.read().splitlines()[int(number) - 1]
            old = text.strip()
            new = mutate(old)
            rows.append({
                "id": str(next_id), "unit": name, "file": path, "line": number,
                "kind": kind, "old": old, "new": new, "test": test,
            })
            taken.add((path, number))
            next_id += 1
    write_table(rows)


def apply_row(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line moved: take the occurrence of the old text nearest to where it was drawn
        hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not hits:
            return False
        index = min(hits, key=lambda hit: abs(hit - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row, build):
    root = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for item in ["Makefile", "tools", "rtl", "include", "dv", "lint", "scripts", "pnr"]:
        source = item
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(root, item))
        else:
            shutil.copy(source, os.path.join(root, item))
    if not apply_row(row, root):
        return row, "gone", ""
    build_log = subprocess.run(
        ["make", "-s", "-C", root, f"build-{row['test']}"],
        capture_output=True, text=True)
    if build_log.returncode != 0:
        return row, "nobuild", build_log.stdout[-400:] + build_log.stderr[-400:]

    # one row at a time in the event-driven simulator, the row that killed it last time first,
    # each run ending at its first error
    flags = "--fail-fast --simulator event"
    if row.get("first"):
        flags += f" --first {row['first']}"
    try:
        result = subprocess.run(
            ["make", "-s", "-C", root, row["test"], f"RUN_FLAGS={flags}", "JOBS=1",
             "SIM_FIRST_ERROR=1"],
            capture_output=True, text=True, timeout=2400)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    text = result.stdout + result.stderr
    if result.returncode != 0:
        killer = re.search(r"^FAIL\s+(\S+)", text, re.M)
        return row, "killed", killer.group(1) if killer else ""
    return row, "survived", text[-300:]


def run(args):
    units = {unit[0] for unit in read_units(args.units)}
    enabled = set(args.enable.split(",")) if args.enable else units
    rows = [row for row in load_table() if row["unit"] in enabled]
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    number, reason = line.rstrip("\n").split("\t", 1)
                    waived[number] = reason
    if not rows:
        print("no mutants enabled")
        return 1
    failures = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.build), rows))
    if args.record:
        first = {row["id"]: detail for row, verdict, detail in results if verdict == "killed"}
        table = load_table()
        for row in table:
            row["first"] = first.get(row["id"], row.get("first") or "")
        write_table(table)
    for row, verdict, detail in sorted(results, key=lambda item: int(item[0]["id"])):
        note = ""
        if verdict == "survived" and row["id"] in waived:
            note = " (waived: " + waived[row["id"]] + ")"
        elif verdict in ("survived", "timeout", "nobuild", "gone"):
            failures += 1
        elif verdict == "killed":
            note = f" by {detail}"
        print(f"mutant {row['id']:>3} {row['unit']:<10} {verdict:<8} {row['file']}:{row['line']}{note}")
        if verdict in ("survived", "nobuild") and detail:
            print("    " + detail.strip().replace("\n", "\n    "))
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    skipped = len(results) - killed - failures
    print(f"{killed} passed, {failures} failed, {skipped} skipped")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--units", default="dv/mutant_units.txt")
    parser.add_argument("--unit", action="append")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--enable", default="")
    parser.add_argument("--waivers", default="dv/mutant_waivers.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--record", action="store_true")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
