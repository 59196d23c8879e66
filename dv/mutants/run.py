#!/usr/bin/env python3
import argparse
import concurrent.futures
import difflib
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import threading

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from draw import read_table  # noqa: E402

MAX_WAIVERS = 2

# unit benches: test list, top, file list options with {build} or {BUILD}, random-start module
SUITES = {
    "sched": ("dv/unit/sched/sched.list", "rsy_sched_tb",
              "+define+RSY_{BUILD} -f dv/unit/sched/files.f", "rsy_sched"),
    "cand": ("dv/unit/cand/tests.list", "tb_cand",
             "+define+RSY_{BUILD} -f dv/unit/cand/files.f", "rsy_cand"),
    "pref": ("dv/unit/pref/tests.list", "rsy_pref_tb", "-f dv/unit/pref/{build}.f", "rsy_pref"),
    "sum": ("dv/unit/datapath/sum.list", "rsy_datapath_sum_tb",
            "+define+RSY_{BUILD} -f dv/unit/datapath/files_sum.f", "rsy_peak"),
    "lookup": ("dv/unit/datapath/lookup.list", "rsy_datapath_lookup_tb",
               "+define+RSY_{BUILD} -f dv/unit/datapath/files_lookup.f", "rsy_lookup"),
    # the dedispersion engine's top-level tests and unit benches
    "dd": ("dv/dd/tests/tests.list", "rsy_dd_tb",
           "-f rtl/rsy_dd_{build}.f -f rtl/macros.f -f dv/dd/tb.f", "rsy_dd_top"),
}
for _unit in ("job", "fetch", "rtn", "tree", "out", "regs"):
    SUITES[f"dd-{_unit}"] = (f"dv/dd/unit/{_unit}/tests.list", f"rsy_dd_{_unit}_tb",
                             f"-f dv/dd/unit/{_unit}/{{build}}.f", f"rsy_dd_{_unit}")
TOP_LISTS = ("dv/tests/tests.list", "dv/tests/queue_tests.list", "dv/tests/mutant_tests.list")
PROOF = "proof:"
PROOF_TIMEOUT = 1800
# neighbouring lines on either side that must move with a drawn line into another file
CONTEXT = 2


def git(*words):
    result = subprocess.run(["git", *words], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"git {' '.join(words)} failed: {result.stderr.strip()}")
    return result.stdout


def show(commit, path):
    """The lines of PATH at COMMIT, or None where the commit has no such file."""
    shown = subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True)
    return shown.stdout.split("\n") if shown.returncode == 0 else None


def drawn_version(row):
    """(commit, lines) of the file as it read when ROW was drawn: at the commit that added the
    row, or at the first later commit of the file, whichever first reads the row's text at its
    line, else (None, lines) from the work tree when it does. None when none of them does."""
    key = "\t".join(row[column] for column in ("id", "kind", "file", "line"))
    commits = git("log", "--reverse", "--format=%H", "-S", key, "--",
                  os.path.join(HERE, "mutants.tsv")).split()
    versions = []
    if commits:
        versions = [commits[0]] + git("log", "--reverse", "--format=%H", f"{commits[0]}..HEAD",
                                      "--", row["file"]).split()
    number = int(row["line"])
    for version in versions:
        lines = show(version, row["file"]) or []
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return version, lines
    if os.path.exists(row["file"]):
        with open(row["file"]) as handle:
            lines = handle.read().split("\n")
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            return None, lines
    return None


def map_line(old, number, new):
    """Line NUMBER of OLD in NEW when a diff keeps it unchanged, else 0."""
    matcher = difflib.SequenceMatcher(None, old, new, autojunk=False)
    for old_start, new_start, size in matcher.get_matching_blocks():
        if old_start < number <= old_start + size:
            return new_start + number - old_start
    return 0


def moved_line(commit, lines, number):
    """The places (path, lines, number) in the files that COMMIT added where line NUMBER of LINES
    stands with its CONTEXT neighbours on either side, all unchanged but for their indentation."""
    low = max(0, number - 1 - CONTEXT)
    window = [line.strip() for line in lines[low:number + CONTEXT]]
    offset = number - low
    added = git("diff", "--name-only", "--diff-filter=A", f"{commit}^", commit).split()
    places = []
    for path in added:
        text = show(commit, path) or []
        stripped = [line.strip() for line in text]
        for start in range(len(stripped) - len(window) + 1):
            if stripped[start:start + len(window)] == window:
                places.append((path, text, start + offset))
    return places


def current_place(row, tree):
    """(file, line, detail) of the drawn line of ROW followed through the later commits and into
    TREE. The line is 0 once the line was edited or removed, and detail then says why."""
    drawn = drawn_version(row)
    if drawn is None:
        return row["file"], 0, f"{row['file']}:{row['line']} never read as drawn"
    commit, lines = drawn
    path, number = row["file"], int(row["line"])
    while commit:
        later = git("log", "--reverse", "--format=%H", f"{commit}..HEAD", "--", path).split()
        for version in later:
            text = show(version, path)
            following = map_line(lines, number, text) if text is not None else 0
            if following:
                lines, number = text, following
                continue
            # a line that left its file unchanged is looked for in the files the commit added
            places = moved_line(version, lines, number)
            if len(places) != 1:
                return path, 0, (f"{path}:{number} was edited or removed in {version[:7]}, and the "
                                 f"commit added it, with {CONTEXT} lines either side, in "
                                 f"{len(places)} places")
            path, lines, number = places[0]
            commit = version
            break
        else:
            commit = None

    tree_path = os.path.join(tree, path)
    if not os.path.exists(tree_path):
        return path, 0, f"{path} is not in the work tree"
    with open(tree_path) as handle:
        number = map_line(lines, number, handle.read().split("\n"))
    if not number:
        return path, 0, f"{row['file']}:{row['line']} as drawn has been edited or removed"
    return path, number, ""


def plant(row, tree):
    """Plants ROW's fault in TREE: (file, line), or (None, why) when the line is gone."""
    path, number, detail = current_place(row, tree)
    if not number:
        return None, detail
    full = os.path.join(tree, path)
    with open(full) as handle:
        lines = handle.read().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(full, "w") as handle:
        handle.write("\n".join(lines))
    return path, number


def copy_tree(tree, files=""):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(tree, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    # the register package generated from the C header
    if os.path.isdir("build/regs"):
        shutil.copytree("build/regs", os.path.join(tree, "build/regs"))
    # generated files that the file list names in another build folder
    for word in files.split():
        if os.path.isfile(word) and not os.path.isabs(word) and not word.startswith(("rtl/", "dv/")):
            os.makedirs(os.path.dirname(os.path.join(tree, word)) or tree, exist_ok=True)
            shutil.copy(word, os.path.join(tree, word))


def known_failures(path):
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not fields[0].startswith("#"):
                    names.add(fields[0])
    return names


def test_setup(name, args):
    """Lists, known failures, top, files and random start of a test named NAME or SUITE:NAME."""
    suite, _, test = name.rpartition(":")
    if not suite:
        return test, list(TOP_LISTS), "dv/tests/known_failures.list", args.top, args.files, \
            args.random_init
    if suite not in SUITES:
        return test, [], "", "", "", ""
    test_list, top, files, module = SUITES[suite]
    known = os.path.join(os.path.dirname(test_list), "known_failures.list")
    return test, [test_list], known, top, files, args.random_init.replace("rsy_top", module)


def run_test(tree, name, args):
    """Runs test NAME in TREE: (state, detail), where state is pass, fail, time-out, or why
    it could not run (no test, build error, no result)."""
    test, lists, known, top, files, random_init = test_setup(name, args)
    lists = [path for path in lists if os.path.exists(os.path.join(tree, path))]
    builds = set()
    for path in lists:
        with open(os.path.join(tree, path)) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 3 and fields[0] == test:
                    builds.add(fields[1])
    if not builds:
        return "no test", f"test {name} is in none of {', '.join(lists) or 'the suites'}"
    if test in known_failures(os.path.join(tree, known)):
        return "no test", f"test {name} is a known failure"

    def build_files(build):
        return files.replace("{build}", build).replace("{BUILD}", build.upper())

    for build in sorted(builds):
        command = args.compile.format(files=build_files(build), top=top)
        result = subprocess.run(command, shell=True, cwd=tree, capture_output=True, text=True)
        log = os.path.join(tree, f"compile_{build}.log")
        with open(log, "w") as handle:
            handle.write(command + "\n" + result.stdout + result.stderr)
        if result.returncode != 0:
            return "build error", f"the {build} build does not compile, see {log}"

    results_path = os.path.join(tree, "results.json")
    command = [sys.executable, os.path.join(HERE, "..", "scripts", "run_tests.py"),
               "--known", os.devnull, "--out", "build/test",
               "--run", args.run, "--random-init", random_init, "--top", top,
               "--files-large", build_files("large"), "--files-small", build_files("small"),
               "--jobs", "2", "--timeout", str(args.timeout), "--only", test,
               "--json", results_path]
    for path in lists:
        command += ["--tests", path]
    with open(os.path.join(tree, "test.log"), "w") as handle:
        subprocess.run(command, cwd=tree, stdout=handle, stderr=subprocess.STDOUT)
    if not os.path.exists(results_path):
        return "no result", f"the test runner wrote no results, see {tree}/test.log"
    with open(results_path) as handle:
        results = json.load(handle)
    failed = [result for result in results if result["reason"] and not result["timed_out"]]
    if failed:
        return "fail", f"{failed[0]['build']}: {failed[0]['reason']}"
    if any(result["timed_out"] for result in results):
        return "time-out", "wall-clock time-out"
    return "pass", f"{name} passed"


def run_proof(tree, name, path):
    """Runs dv/mutants/proofs/NAME.sby, or every NAME_*.sby, in TREE. Each proof may read gold.v
    (the file under test as it stands) and gate.v (the same file with the fault), their modules
    renamed with those suffixes."""
    folder = os.path.join(tree, "dv/mutants/proofs")
    scripts = sorted(glob.glob(os.path.join(folder, name + ".sby"))
                     + glob.glob(os.path.join(folder, name + "_*.sby")))
    if not scripts:
        return None, f"no proof {name}.sby or {name}_*.sby in dv/mutants/proofs"
    for suffix, source in (("gold", path), ("gate", os.path.join(tree, path))):
        with open(source) as handle:
            text = handle.read()
        text = re.sub(r"^(\s*module\s+)(\w+)", rf"\1\2_{suffix}", text, flags=re.M)
        with open(os.path.join(folder, suffix + ".v"), "w") as handle:
            handle.write(text)
    for script in scripts:
        proof = os.path.basename(script)[:-len(".sby")]
        work = os.path.join(tree, "proof_" + proof)
        log = os.path.join(tree, f"proof_{proof}.log")
        command = ["timeout", str(PROOF_TIMEOUT), "sby", "-f", "-d", work, proof + ".sby"]
        with open(log, "w") as handle:
            subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT)
        status_path = os.path.join(work, "status")
        status = open(status_path).read().split() if os.path.exists(status_path) else []
        if status[:1] != ["PASS"]:
            return False, f"{proof}.sby ended {' '.join(status) or 'without a status'}, see {log}"
    return True, " and ".join(os.path.basename(script) for script in scripts) + " passed"


class Baseline:
    """Each test once on a clean copy, so that a test that fails without any fault kills
    nothing."""

    def __init__(self, args):
        self.args = args
        self.lock = threading.Lock()
        self.results = {}

    def result(self, name):
        with self.lock:
            if name not in self.results:
                tree = os.path.abspath(os.path.join(self.args.out, "clean", name.replace(":", "_")))
                copy_tree(tree, self.args.files)
                self.results[name] = run_test(tree, name, self.args)
            return self.results[name]


def run_one(row, args, baseline):
    tree = os.path.abspath(os.path.join(args.out, row["id"]))
    copy_tree(tree, args.files)
    path, number = plant(row, tree)
    if path is None:
        return "line gone", number
    place = f"at {path}:{number}"

    if row["test"].startswith(PROOF):
        proved, detail = run_proof(tree, row["test"][len(PROOF):], path)
        if proved is None:
            return "no test", f"{place}, {detail}"
        return ("equivalent" if proved else "unproved"), f"{place}, {detail}"

    state, detail = baseline.result(row["test"])
    if state != "pass":
        return "no test", f"{row['test']} does not pass without the fault ({detail})"
    state, detail = run_test(tree, row["test"], args)
    if state == "fail":
        return "killed", f"{place}, {detail}"
    if state == "time-out":
        return "time-out", f"{place}, wall-clock time-out, which is no kill"
    if state == "pass":
        return "survived", f"{place}, {row['test']} passed with the fault in place"
    return state, f"{place}, {detail}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids, or none for every row")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--run", required=True)
    parser.add_argument("--compile", required=True)
    parser.add_argument("--random-init", required=True)
    parser.add_argument("--files", required=True, help="file list options, with {build}")
    parser.add_argument("--top", default="rsy_tb")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--parallel", type=int, default=2, help="mutants run at once")
    parser.add_argument("--test", default="", help="run the chosen rows against this test instead")
    parser.add_argument("--results", default="results.tsv", help="summary file in --out")
    args = parser.parse_args()

    if not os.path.exists(args.table):
        sys.exit(f"{args.table} is missing: draw it with dv/mutants/draw.py")
    rows = read_table(args.table)
    # survivors not yet resolved, each listed with its reason as a known issue
    known = {}
    known_path = os.path.join(os.path.dirname(args.table), "known_survivors.list")
    if os.path.exists(known_path):
        with open(known_path) as handle:
            for line in handle:
                fields = line.split(None, 1)
                if fields and not fields[0].startswith("#"):
                    known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    waivers = [row for row in rows if row.get("waiver")]
    # each block has its own draw of 30 and its own two waivers
    for block in ("rtl/dd/", ""):
        count = sum(1 for row in waivers if row["file"].startswith(block)
                    and (block or not row["file"].startswith("rtl/dd/")))
        if count > MAX_WAIVERS:
            sys.exit(f"{count} waivers for {block or 'rtl/'} in {args.table}, "
                     f"at most {MAX_WAIVERS} are allowed")
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in chosen}
        if missing:
            sys.exit(f"no such mutant: {' '.join(sorted(missing))}")
    else:
        chosen = rows
    if not chosen:
        sys.exit(f"{args.table} has no rows")
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]

    os.makedirs(args.out, exist_ok=True)
    baseline = Baseline(args)

    def outcome_of(row):
        if not row.get("test"):
            return "no test", "no test assigned"
        return run_one(row, args, baseline)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.parallel)) as pool:
        outcomes = list(pool.map(outcome_of, chosen))

    tally = {}
    bad = []
    lines = {}
    for row, (outcome, detail) in zip(chosen, outcomes):
        # only a survivor can be waived: a build error or a lost line takes the row out
        waived = outcome in ("survived", "time-out") and bool(row.get("waiver"))
        listed = outcome == "survived" and row["id"] in known and not waived
        word = f"{outcome} (waived: {row['waiver']})" if waived else outcome
        if listed:
            word = f"{outcome} (known issue: {known[row['id']]})"
        print(f"{row['id']} {row['kind']:8} {row['file']}:{row['line']} {row['operator']} "
              f"{row['test'] or '-'}: {word}. {detail}", flush=True)
        lines[row["id"]] = f"{row['id']}\t{row['test']}\t{outcome}\t{detail}\n"
        tally[outcome] = tally.get(outcome, 0) + 1
        if outcome not in ("killed", "equivalent") and not waived and not listed:
            bad.append(row["id"])
        if listed:
            tally["known survivor"] = tally.get("known survivor", 0) + 1

    # a run of some rows keeps the other rows' last results
    results_path = os.path.join(args.out, args.results)
    if args.ids and os.path.exists(results_path):
        with open(results_path) as handle:
            for line in handle:
                lines.setdefault(line.split("\t", 1)[0], line)
    with open(results_path, "w") as summary:
        for row in rows:
            if row["id"] in lines:
                summary.write(lines[row["id"]])

    counts = ", ".join(f"{word} {count}" for word, count in sorted(tally.items()))
    print(f"mutants: {len(chosen)} run, {counts}; {len(waivers)} waived; "
          f"{len(bad)} not killed and not waived{': ' + ' '.join(bad) if bad else ''}")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
