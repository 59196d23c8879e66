#!/usr/bin/env python3
import argparse
import json
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from draw import read_table  # noqa: E402

MAX_WAIVERS = 2


def plant(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def known_failures(path):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def run_one(row, args):
    tree = os.path.abspath(os.path.join(args.out, row["id"]))
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(tree, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    # the register package generated from the C header
    if os.path.isdir("build/regs"):
        shutil.copytree("build/regs", os.path.join(tree, "build/regs"))
    if not plant(row, tree):
        return "line gone", f"{row['file']}:{row['line']} no longer reads '{row['old']}'"

    tests_list = os.path.join(tree, "dv/tests/tests.list")
    builds = set()
    with open(tests_list) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 3 and fields[0] == row["test"]:
                builds.add(fields[1])
    if not builds:
        return "no test", f"test {row['test']} is not in dv/tests/tests.list"
    if row["test"] in known_failures(os.path.join(tree, "dv/tests/known_failures.list")):
        return "no test", f"test {row['test']} is a known failure"

    for build in sorted(builds):
        files = args.files.replace("{build}", build)
        command = args.compile.format(files=files, top=args.top)
        result = subprocess.run(command, shell=True, cwd=tree, capture_output=True, text=True)
        with open(os.path.join(tree, f"compile_{build}.log"), "w") as handle:
            handle.write(command + "\n" + result.stdout + result.stderr)
        if result.returncode != 0:
            return "build error", f"the {build} build does not compile, see {tree}/compile_{build}.log"

    results_path = os.path.join(tree, "results.json")
    command = [sys.executable, os.path.join(HERE, "..", "scripts", "run_tests.py"),
               "--tests", "dv/tests/tests.list", "--known", os.devnull, "--out", "build/test",
               "--run", args.run, "--random-init", args.random_init, "--top", args.top,
               "--files-large", args.files.replace("{build}", "large"),
               "--files-small", args.files.replace("{build}", "small"),
               "--jobs", "2", "--timeout", str(args.timeout), "--only", row["test"],
               "--json", results_path]
    with open(os.path.join(tree, "test.log"), "w") as handle:
        subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT)
    if not os.path.exists(results_path):
        return "no result", f"the test runner wrote no results, see {tree}/test.log"
    with open(results_path) as handle:
        results = json.load(handle)
    failed = [test for test in results if test["reason"] and not test["timed_out"]]
    timed_out = [test for test in results if test["timed_out"]]
    if failed:
        return "killed", failed[0]["reason"]
    if timed_out:
        return "time-out", "wall-clock time-out, which is no kill"
    return "survived", f"{row['test']} passed with the fault in place"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, or none for every row with a test")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--run", required=True)
    parser.add_argument("--compile", required=True)
    parser.add_argument("--random-init", required=True)
    parser.add_argument("--files", required=True, help="file list options, with {build}")
    parser.add_argument("--top", default="rsy_tb")
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    if not os.path.exists(args.table):
        sys.exit(f"{args.table} is missing: draw it with dv/mutants/draw.py")
    rows = read_table(args.table)
    waivers = [row for row in rows if row.get("waiver")]
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{len(waivers)} waivers in {args.table}, at most {MAX_WAIVERS} are allowed")
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in chosen}
        if missing:
            sys.exit(f"no such mutant: {' '.join(sorted(missing))}")
    else:
        chosen = [row for row in rows if row.get("test")]
    unassigned = [row["id"] for row in rows if not row.get("test")]
    if not chosen:
        sys.exit(f"no mutant of {args.table} has a test assigned")

    os.makedirs(args.out, exist_ok=True)
    tally = {}
    bad = []
    with open(os.path.join(args.out, "results.tsv"), "w") as summary:
        for row in chosen:
            if not row.get("test"):
                outcome, detail = "no test", "no test assigned"
            else:
                outcome, detail = run_one(row, args)
            waived = outcome != "killed" and bool(row.get("waiver"))
            word = f"{outcome} (waived: {row['waiver']})" if waived else outcome
            print(f"{row['id']} {row['kind']:8} {row['file']}:{row['line']} {row['operator']} "
                  f"{row['test'] or '-'}: {word}. {detail}", flush=True)
            summary.write(f"{row['id']}\t{row['test']}\t{outcome}\t{detail}\n")
            tally[outcome] = tally.get(outcome, 0) + 1
            if outcome != "killed" and not waived:
                bad.append(row["id"])

    counts = ", ".join(f"{word} {count}" for word, count in sorted(tally.items()))
    print(f"{len(chosen)} mutants run: {counts}; waived {len(waivers)}; "
          f"without a test {len(unassigned)}")
    if bad:
        print(f"not killed and not waived: {' '.join(bad)}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
