#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import time

BUILDS = ("large", "small")


def read_rows(path, min_fields):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) < min_fields:
                sys.exit(f"{path}:{number}: expected at least {min_fields} fields: {text}")
            rows.append((number, fields))
    return rows


def read_tests(path):
    tests = []
    for number, fields in read_rows(path, 3):
        name, build, seed = fields[:3]
        if build not in BUILDS:
            sys.exit(f"{path}:{number}: unknown build '{build}'")
        if not seed.isdigit():
            sys.exit(f"{path}:{number}: seed '{seed}' is not a number")
        plusargs = []
        random_init = False
        for word in fields[3:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif word == "random-init":
                random_init = True
            else:
                sys.exit(f"{path}:{number}: option '{word}' is not understood "
                         "(use +plusargs or random-init)")
        tests.append({"name": name, "build": build, "seed": int(seed),
                      "plusargs": plusargs, "random_init": random_init})
    return tests


# name build [seed=N] "pattern" reason
KNOWN_ENTRY = re.compile(r'^(\S+)\s+(\S+)\s+(?:seed=(\d+)\s+)?"((?:[^"\\]|\\.)*)"\s*(.*)$')


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = KNOWN_ENTRY.match(text)
            if not match:
                sys.exit(f'{path}:{number}: expected name build [seed=N] "pattern" reason: {text}')
            name, build, seed, pattern, reason = match.groups()
            if build not in BUILDS:
                sys.exit(f"{path}:{number}: unknown build '{build}'")
            if not reason:
                sys.exit(f"{path}:{number}: the entry gives no reason")
            try:
                expected = re.compile(pattern)
            except re.error as error:
                sys.exit(f"{path}:{number}: pattern {pattern!r}: {error}")
            key = (name, build, seed) if seed else (name, build)
            if key in known:
                sys.exit(f"{path}:{number}: a second entry for {' '.join(key)}")
            known[key] = {"pattern": expected, "reason": reason, "where": f"{path}:{number}"}
    return known


def known_entry(known, test):
    return (known.get((test["name"], test["build"], str(test["seed"])))
            or known.get((test["name"], test["build"])))


# An error report opens with a severity word and a colon, as in "ERROR: file:12: text",
# "[40] %Error: file:12: Assertion failed in scope: text" or "file:12: error: text". Warnings
# and continuation lines are not errors.
ERROR_LINE = re.compile(r"^(?:\[\s*\d+\]\s*)?(?:%|\*\*\s*)?(?:error|fatal)(?:-[\w-]+)?:"
                        r"\s*(?P<first>.*)$"
                        r"|^(?:[^\s:]+:)+\s*(?:error|fatal):\s*(?P<second>.*)$", re.I)
SOURCE = re.compile(r"^[^\s:]+:\d+:\s*")
ASSERTION = re.compile(r"^Assertion failed in [^\s:]+:\s*")


def reported_errors(text):
    errors = []
    for line in text.splitlines():
        match = ERROR_LINE.match(line)
        if match:
            message = match.group("first")
            if message is None:
                message = match.group("second")
            message = SOURCE.sub("", message, count=1)
            errors.append(ASSERTION.sub("", message, count=1).strip())
    return errors


def known_verdict(test, entry):
    """Why a failing run is not the failure its entry names, or an empty string."""
    if test["timed_out"]:
        return "it timed out"
    if test["code"] not in (0, 1):
        return f"the simulator exited with {test['code']}"
    if test["summary"] is None:
        return f"it has no 'TEST {test['name']} FAIL with N errors' line"
    if test["float_problems"]:
        return "; ".join(test["float_problems"])
    if not test["errors"]:
        return "it reported no error"
    for message in test["errors"]:
        if not entry["pattern"].fullmatch(message):
            return f"'{message}' is not the listed failure"
    if len(test["errors"]) != test["summary"]:
        return f"it printed {len(test['errors'])} errors and counted {test['summary']}"
    return ""


def expand(template, **values):
    return template.format(**values)


# "FLOATCHECK <file>" runs the default model on the file, "FLOATCHECK <file> <model.py>" the
# model named
def float_checks(log_text, default_model, log_handle):
    problems = []
    for path, named in re.findall(r"^FLOATCHECK[ \t]+(\S+)(?:[ \t]+(\S+))?", log_text, re.M):
        model = named or default_model
        if not os.path.isfile(path):
            problems.append(f"float check file {path} is missing")
            continue
        if not os.path.isfile(model):
            problems.append(f"float check model {model} is missing")
            continue
        result = subprocess.run([sys.executable, model, path], capture_output=True, text=True)
        log_handle.write(f"\n== float model on {path} (exit {result.returncode})\n")
        log_handle.write(result.stdout + result.stderr)
        if result.returncode != 0:
            problems.append(f"float check of {path} failed")
    return problems


def run_test(test, args):
    tag = f"{test['name']}_{test['build']}_{test['seed']}"
    run_dir = os.path.join(args.out, tag)
    os.makedirs(run_dir, exist_ok=True)
    log_path = os.path.join(run_dir, "sim.log")
    test["timed_out"] = False
    options = expand(args.random_init, seed=test["seed"]) if test["random_init"] else ""
    plusargs = [f"+TEST={test['name']}", f"+SEED={test['seed']}", f"+OUTDIR={run_dir}"]
    if test["random_init"]:
        plusargs.append("+RANDOM_INIT")
    plusargs += test["plusargs"]
    command = expand(args.run, files=args.files[test["build"]], top=args.top,
                     seed=test["seed"], cache=os.path.join(args.out, "cache_" + test["build"]),
                     build=test["build"], run_dir=run_dir, options=options,
                     build_dir=os.path.join(args.out, "build_" + test["build"]),
                     plusargs=" ".join(shlex.quote(word) for word in plusargs))
    start = time.time()
    reason = ""
    with open(log_path, "w") as log_handle:
        log_handle.write(command + "\n")
        log_handle.flush()
        process = subprocess.Popen(command, shell=True, stdout=log_handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            # the shell's children are killed with it, or they would run on
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            test["timed_out"] = True
            reason = f"wall-clock time-out after {args.timeout} s"
    with open(log_path) as handle:
        text = handle.read()
    passed_line = re.search(rf"^TEST {re.escape(test['name'])} PASS\b", text, re.M)
    summary_line = re.compile(rf"TEST {re.escape(test['name'])} FAIL with (\d+) errors")
    errors = []
    summaries = []
    for message in reported_errors(text):
        match = summary_line.fullmatch(message)
        if match:
            summaries.append(int(match.group(1)))
        else:
            errors.append(message)
    test["code"] = code
    test["errors"] = errors
    test["summary"] = summaries[0] if len(summaries) == 1 else None
    test["float_problems"] = []
    if code is not None and (passed_line or summaries):
        with open(log_path, "a") as log_handle:
            test["float_problems"] = float_checks(text, args.float_model, log_handle)
    if code is not None and code != 0:
        reason = f"simulator exited with {code}"
    elif code is not None and not passed_line:
        reason = f"no 'TEST {test['name']} PASS' line"
    elif code is not None and errors:
        reason = f"{len(errors)} errors reported beside the PASS line"
    elif test["float_problems"]:
        reason = "; ".join(test["float_problems"])
    test["log"] = log_path
    test["reason"] = reason
    test["seconds"] = time.time() - start
    return test


def compile_build(build, args):
    build_dir = os.path.join(args.out, "build_" + build)
    os.makedirs(build_dir, exist_ok=True)
    command = expand(args.compile, files=args.files[build], top=args.top,
                     build=build, build_dir=build_dir)
    log_path = os.path.join(build_dir, "compile.log")
    with open(log_path, "w") as log_handle:
        result = subprocess.run(command, shell=True, stdout=log_handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        return f"compile of the {build} build failed, see {log_path}"
    return ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True, action="append")
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--run", required=True, help="command template of one test")
    parser.add_argument("--compile", default="", help="command template run once per build")
    parser.add_argument("--random-init", required=True)
    parser.add_argument("--files-large", required=True)
    parser.add_argument("--files-small", required=True)
    parser.add_argument("--top", default="rsy_tb")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--float-model", default="dv/models/rsy_float_model.py")
    parser.add_argument("--only", default="", help="run only this test name")
    parser.add_argument("--json", default="", help="write the results here")
    args = parser.parse_args()
    args.files = {"large": args.files_large, "small": args.files_small}

    tests = []
    for path in args.tests:
        if not os.path.isfile(path):
            sys.exit(f"test list {path} is missing")
        tests += read_tests(path)
    if args.only:
        tests = [test for test in tests if test["name"] == args.only]
    if not tests:
        sys.exit(f"no tests to run from {args.tests}")
    known = read_known(args.known)
    os.makedirs(args.out, exist_ok=True)

    builds = sorted({test["build"] for test in tests})
    if args.compile:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
            messages = pool.map(lambda build: compile_build(build, args), builds)
        failures = [message for message in messages if message]
        if failures:
            sys.exit("\n".join(failures))

    # the first test of each build fills the compile cache before the rest start
    first = {}
    for test in tests:
        first.setdefault(test["build"], test)
    ordered = [first[build] for build in builds]
    rest = [test for test in tests if all(test is not lead for lead in ordered)]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for batch in (ordered, rest):
            futures = [pool.submit(run_test, test, args) for test in batch]
            for future in concurrent.futures.as_completed(futures):
                test = future.result()
                entry = known_entry(known, test)
                if entry:
                    entry["used"] = True
                if not test["reason"]:
                    word = "PASS"
                    detail = f"listed in {entry['where']} but passed" if entry else ""
                    test["listed"] = bool(entry)
                elif not entry:
                    word = "FAIL"
                    detail = test["reason"]
                else:
                    why_not = known_verdict(test, entry)
                    if why_not:
                        word = "FAIL"
                        detail = f"listed in {entry['where']}, but {why_not}; {test['reason']}"
                    else:
                        word = "KNOWN"
                        count = len(test["errors"])
                        detail = (f"{count} {'error' if count == 1 else 'errors'} as listed in "
                                  f"{entry['where']}")
                test["word"] = word
                print(f"{word:5} {test['name']} {test['build']} seed {test['seed']} "
                      f"{test['seconds']:.1f} s {detail} ({test['log']})".rstrip(), flush=True)
                results.append(test)

    passed = sum(test["word"] == "PASS" for test in results)
    failed = sum(test["word"] == "FAIL" for test in results)
    known_count = sum(test["word"] == "KNOWN" for test in results)
    listed_passed = sum(bool(test.get("listed")) for test in results)

    # an entry of a test that ran but that matched none of its runs names no run any more
    names = {test["name"] for test in tests}
    for key, entry in known.items():
        if key[0] in names and not entry.get("used"):
            print(f"STALE {entry['where']}: no run of {' '.join(key)} in the test lists")
            listed_passed += 1
    print(f"{passed} passed, {failed} failed, known: {known_count}"
          + (f", listed but not failing: {listed_passed}" if listed_passed else ""))
    if args.json:
        with open(args.json, "w") as handle:
            json.dump(results, handle, indent=1)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
