#!/usr/bin/env python3
import json
import sys

if len(sys.argv) < 2:
    sys.exit("test_summary: no result files")

counts = {"PASS": 0, "FAIL": 0, "KNOWN": 0}
for path in sys.argv[1:]:
    try:
        with open(path) as handle:
            results = json.load(handle)
    except (OSError, ValueError) as error:
        sys.exit(f"test_summary: {path}: {error}")
    if not results:
        sys.exit(f"test_summary: {path} holds no results")
    for result in results:
        counts[result["word"]] += 1

for result_file in sys.argv[1:]:
    print(f"results: {result_file}")
print(f"known failures, run and listed in the known-failures lists: {counts['KNOWN']}")
print(f"{counts['PASS']} passed, {counts['FAIL']} failed")
sys.exit(1 if counts["FAIL"] else 0)
