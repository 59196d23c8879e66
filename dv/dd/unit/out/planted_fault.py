#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

BUILDS = ("large", "small")
UNIT_LIST = "dv/dd/unit/out/files.f"
RTL_LIST = "rtl/dd/out/files.f"


def fail(message):
    print(f"FAIL  {message}")
    sys.exit(1)


def plant(patch, copy):
    """Copies rtl/dd/out under COPY and applies PATCH there. The patch must apply whole."""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree("rtl/dd/out", os.path.join(copy, "rtl/dd/out"))
    with open(patch) as handle:
        result = subprocess.run(["patch", "-p1", "--batch", "--forward", "-d", copy],
                                stdin=handle, capture_output=True, text=True)
    if result.returncode != 0 or "FAILED" in result.stdout or "fuzz" in result.stdout:
        fail(f"{patch} does not apply cleanly to rtl/dd/out:\n{result.stdout}{result.stderr}")


def file_lists(copy):
    """Writes one file list per build, the unit bench's with the copy in place of rtl/dd/out."""
    with open(RTL_LIST) as handle:
        rtl = [line.strip() for line in handle if line.strip()]
    copied = os.path.join(copy, "rtl_files.f")
    with open(copied, "w") as handle:
        for path in rtl:
            handle.write(os.path.join(copy, path) + "\n")
    with open(UNIT_LIST) as handle:
        unit = handle.read().replace(f"-f {RTL_LIST}", f"-f {copied}")
    if copied not in unit:
        fail(f"{UNIT_LIST} no longer reads {RTL_LIST}")
    lists = {}
    for build in BUILDS:
        lists[build] = os.path.join(copy, f"{build}.f")
        with open(lists[build], "w") as handle:
            handle.write(f"+define+RSY_{build.upper()}\n{unit}")
    return lists


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="simulator command template")
    parser.add_argument("--out", required=True)
    parser.add_argument("--patch", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--assertion", required=True, help="assertion that must report the fault")
    args = parser.parse_args()

    copy = os.path.join(args.out, "copy")
    plant(args.patch, copy)
    lists = file_lists(copy)
    failed = 0
    for build in BUILDS:
        log_path = os.path.join(args.out, f"{args.test}_{build}.log")
        command = args.run.format(files=f"-f {lists[build]}", top="rsy_dd_out_tb",
                                  seed=args.seed, cache=os.path.join(args.out, f"cache_{build}"),
                                  options="", plusargs=f"+TEST={args.test} +SEED={args.seed}")
        result = subprocess.run(command, shell=True, capture_output=True, text=True)
        log = result.stdout + result.stderr
        with open(log_path, "w") as handle:
            handle.write(command + "\n" + log)
        fired = re.findall(rf"\.{re.escape(args.assertion)}\b", log)
        # a run that does not build or never reaches the test is no catch
        started = re.search(r"^job \d+:", log, re.M) is not None
        caught = result.returncode != 0 and started and len(fired) > 0
        print(f"{'PASS' if caught else 'FAIL':5} {args.test} {build} with {args.patch}: "
              f"{args.assertion} fired {len(fired)} times, exit {result.returncode} ({log_path})")
        failed += not caught
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
