#!/usr/bin/env python3
import argparse
import collections
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--under", default="rtl/")
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(args.info) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if text.startswith("SF:"):
                path = text[3:]
                skip = any(path.startswith(prefix) for prefix in args.exclude)
                current = path if path.startswith(args.under) and not skip else None
            elif text == "end_of_record":
                current = None
            elif current is None or ":" not in text:
                continue
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                lines[current][line] = lines[current].get(line, 0) + int(count)
            elif text.startswith("BRDA:"):
                line, block, branch, count = text[5:].split(",")
                key = (line, block, branch)
                hits = 0 if count == "-" else int(count)
                branches[current][key] = branches[current].get(key, 0) + hits

    if not lines:
        sys.exit(f"no coverage records under {args.under} in {args.info}")

    def ratio(table):
        total = sum(len(points) for points in table.values())
        hit = sum(sum(1 for count in points.values() if count) for points in table.values())
        return hit, total

    print(f"{'file':48} {'lines':>14} {'branches':>14}")
    for path in sorted(lines):
        line_hit, line_total = ratio({path: lines[path]})
        branch_hit, branch_total = ratio({path: branches.get(path, {})})
        print(f"{path:48} {line_hit:6}/{line_total:<7} {branch_hit:6}/{branch_total:<7}")

    line_hit, line_total = ratio(lines)
    branch_hit, branch_total = ratio(branches)
    line_share = 100.0 * line_hit / line_total if line_total else 0.0
    branch_share = 100.0 * branch_hit / branch_total if branch_total else 0.0
    met = line_share >= args.target and branch_share >= args.target
    print(f"coverage of {args.under}: lines {line_share:.1f}% ({line_hit}/{line_total}), "
          f"branches {branch_share:.1f}% ({branch_hit}/{branch_total}), "
          f"target {args.target:.0f}% {'met' if met else 'not met'}")


if __name__ == "__main__":
    main()
