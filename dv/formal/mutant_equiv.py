#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys


def load_row(table, number):
    with open(table) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(lines, delimiter="\t"):
        if row["id"] == number:
            return row
    sys.exit(f"mutant {number} is not in {table}")


def file_list(path):
    names = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("#", "+", "-")):
                names.append(line)
    return names


def submodules(path, top):
    text = open(path).read()
    found = set(re.findall(r"^\s+(bhm_\w+|fake\w+)\s+(?:#|u_)", text, re.M))
    found.discard(top)
    return sorted(found)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--id", required=True)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--build", default="build/formal/mutant_equiv")
    parser.add_argument("--seq", type=int, default=4)
    args = parser.parse_args()

    row = load_row(args.table, args.id)
    source = row["file"]
    top = os.path.splitext(os.path.basename(source))[0]
    work = os.path.join(args.build, args.id)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # mutant copy
    lines = open(source).read().split("\n")
    number = int(row["line"]) - 1
    if row["old"].strip() not in lines[number] or row["old"] == row["new"]:
        sys.exit(f"mutant {args.id}: line {row['line']} of {source} does not hold the old text")
    lines[number] = lines[number].replace(row["old"].strip(), row["new"].strip(), 1)
    copy = os.path.join(work, os.path.basename(source))
    with open(copy, "w") as handle:
        handle.write("\n".join(lines))

    sources = file_list("rtl/bhm.f") + file_list("rtl/macros.f")
    if source not in sources:
        sys.exit(f"{source} is not in the file lists")
    # every module the mutated one instantiates is a black box in both reads, so only its own
    # logic is compared
    boxes = " ".join(f"--blackboxed-module {name}" for name in submodules(source, top))

    def read(files, name):
        return "\n".join([
            f"read_slang -I include {' '.join(files)} --top {top} {boxes}",
            f"hierarchy -top {top}",
            "proc",
            "opt_clean",
            f"rename {top} {name}",
        ])

    gate_files = [copy if name == source else name for name in sources]
    script = "\n".join([
        read(sources, "gold"),
        "design -stash gold",
        read(gate_files, "gate"),
        "design -copy-from gold -as gold gold",
        "equiv_make gold gate equiv",
        "hierarchy -top equiv",
        f"equiv_simple -seq {args.seq}",
        "equiv_induct",
        "equiv_status -assert",
    ]) + "\n"
    script_path = os.path.join(work, "equiv.ys")
    with open(script_path, "w") as handle:
        handle.write(script)

    log_path = os.path.join(work, "equiv.log")
    with open(log_path, "w") as log:
        result = subprocess.run(["yosys", "-s", script_path], stdout=log, stderr=subprocess.STDOUT)
    text = open(log_path).read()
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", text)
    if result.returncode != 0 or "Equivalence successfully proven!" not in text or not counts:
        print(f"mutant {args.id}: not proved equivalent, see {log_path}")
        return 1
    proven, unproven = counts[-1]
    if int(proven) == 0 or int(unproven) != 0:
        print(f"mutant {args.id}: {proven} proven, {unproven} unproven, see {log_path}")
        return 1
    print(f"mutant {args.id}: {top} proved equivalent to the original ({proven} equivalence points)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
