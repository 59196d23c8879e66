#!/usr/bin/env python3
import argparse
import collections
import os
import re
import sys

BUILDS = ("large", "small")


def read_waivers(path):
    """Lines of rtl/ left out of the figures: 'file:line reason', each with its reason."""
    waivers = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+):(\d+)\s+(\S.*)", text)
            if not match:
                sys.exit(f"{path}:{number}: expected 'file:line reason': {text}")
            waivers[(match.group(1), match.group(2))] = match.group(3)
    if not waivers:
        sys.exit(f"{path}: no waivers, so the file should not be named")
    return waivers


def read_info(path, under, exclude):
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    current = None
    with open(path) as handle:
        for raw in handle:
            text = raw.strip()
            if text.startswith("SF:"):
                source = text[3:]
                skip = any(source.startswith(prefix) for prefix in exclude)
                current = source if source.startswith(under) and not skip else None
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
    return lines, branches


def ratio(table):
    total = sum(len(points) for points in table.values())
    hit = sum(sum(1 for count in points.values() if count) for points in table.values())
    return hit, total


def apply_waivers(lines, branches, waivers):
    """Drop waived lines and their branches. A waiver on a line that is hit or has no
    coverage point is stale and fails the report."""
    ok = True
    print("waived:")
    for (path, line), reason in sorted(waivers.items()):
        points = [count for key, count in branches.get(path, {}).items() if key[0] == line]
        if line in lines.get(path, {}):
            points.append(lines[path][line])
        if not points:
            print(f"  {path}:{line} has no coverage point, so the waiver is stale")
            ok = False
        elif all(points):
            print(f"  {path}:{line} is hit, so the waiver is stale")
            ok = False
        else:
            print(f"  {path}:{line} {reason}")
        lines.get(path, {}).pop(line, None)
        for key in [key for key in branches.get(path, {}) if key[0] == line]:
            del branches[path][key]
    return ok


def line_branch_report(args):
    lines, branches = read_info(args.info, args.under, args.exclude)
    if not lines:
        print(f"no coverage records under {args.under} in {args.info}")
        return False, ""
    waivers_ok = True
    if args.waivers:
        waivers_ok = apply_waivers(lines, branches, read_waivers(args.waivers))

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
    figure = (f"lines {line_share:.1f}% ({line_hit}/{line_total}), "
              f"branches {branch_share:.1f}% ({branch_hit}/{branch_total})")
    print(f"coverage of {args.under}: {figure}, "
          f"target {args.target:.0f}% {'met' if met else 'not met'}")
    return met and waivers_ok, figure


def read_plan(path):
    """Rows of the list-table under the heading 'Cover points': name and builds."""
    with open(path) as handle:
        text = handle.read().splitlines()
    start = None
    for number, line in enumerate(text[:-1]):
        if line.strip() == "Cover points" and re.fullmatch(r"[=\-~^]+", text[number + 1].strip()):
            start = number + 2
            underline = text[number + 1].strip()[0]
            break
    if start is None:
        sys.exit(f"{path}: no 'Cover points' section")

    rows = []
    cells = None
    for number in range(start, len(text)):
        line = text[number]
        following = text[number + 1].strip() if number + 1 < len(text) else ""
        if following and re.fullmatch(re.escape(underline) + "+", following) and line.strip():
            break
        if rows and line.strip() and not line.startswith(" "):
            break
        row = re.match(r"\s*\* - (.*)", line)
        cell = re.match(r"\s+- (.*)", line)
        if row:
            cells = [row.group(1).strip()]
            rows.append(cells)
        elif cell and cells is not None:
            cells.append(cell.group(1).strip())
        elif cells is not None and line.strip():
            cells[-1] += " " + line.strip()

    points = []
    for cells in rows[1:]:
        name = re.fullmatch(r"``([\w.\[\]]+)``", cells[0])
        if not name:
            sys.exit(f"{path}: cover point '{cells[0]}' is not written as ``name``")
        if len(cells) < 4:
            sys.exit(f"{path}: cover point {name.group(1)} has {len(cells)} cells, expected 4")
        builds = cells[2].split()
        if not builds or any(build not in BUILDS for build in builds):
            sys.exit(f"{path}: cover point {name.group(1)} lists builds '{cells[2]}'")
        points.append((name.group(1), builds))
    if not points:
        sys.exit(f"{path}: the cover point table is empty")
    return points


def read_data(path):
    """User and covergroup points of one Verilator coverage data file."""
    points = {}
    with open(path, encoding="latin-1") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                sys.exit(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            page = fields.get("page", "")
            name = fields.get("h", "")
            if page.startswith("v_user/"):
                if ".u_cover." not in name:
                    continue
                name = name.split(".u_cover.", 1)[1]
            elif not page.startswith("v_covergroup/"):
                continue
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


def cover_report(args):
    plan = read_plan(args.plan)
    counts = {build: collections.defaultdict(int) for build in BUILDS}
    tests = collections.defaultdict(list)
    runs = collections.Counter()
    for path in args.data:
        run = os.path.basename(os.path.dirname(os.path.abspath(path)))
        build = re.search(r"_(large|small)_\d+$", run)
        if not build:
            sys.exit(f"{path}: the run folder does not name a build")
        if not os.path.isfile(path):
            sys.exit(f"{path}: coverage data file is missing")
        runs[build.group(1)] += 1
        for name, count in read_data(path).items():
            counts[build.group(1)][name] += count
            if count:
                tests[name].append(run)

    ok = True
    for build in BUILDS:
        if runs[build] == 0:
            print(f"no coverage data from the {build} build")
            ok = False

    print(f"\n{'cover point':52} {'large':>9} {'small':>9}  tests")
    matched = set()
    missed_keys = set()
    missing = []
    zero = []
    for name, builds in plan:
        keys = sorted({key for build in BUILDS for key in counts[build]
                       if key == name or key.startswith(name + ".")})
        if not keys:
            print(f"{name:52} {'-':>9} {'-':>9}  missing from the coverage data")
            zero.append(name)
            missing.append(name)
            continue
        # a bin may exist in one build only, but every listed build must have some of the row
        absent = [build for build in builds if not any(key in counts[build] for key in keys)]
        if absent:
            print(f"{name:52} missing from the {' and '.join(absent)} build's coverage data")
            zero.append(f"{name} ({' and '.join(absent)})")
            missing.append(name)
        for key in keys:
            matched.add(key)
            cells = []
            missed = []
            for build in BUILDS:
                if key not in counts[build]:
                    cells.append("-")
                    continue
                cells.append(str(counts[build][key]))
                if build in builds and counts[build][key] == 0:
                    missed.append(build)
            hit_by = sorted(set(run.rsplit("_", 2)[0] for run in tests[key]))
            note = ", ".join(hit_by[:3]) + (f" and {len(hit_by) - 3} more" if len(hit_by) > 3 else "")
            if missed:
                note = f"ZERO in {' and '.join(missed)}"
                zero.append(f"{key} ({' and '.join(missed)})")
                missed_keys.add(key)
            print(f"{key:52} {cells[0]:>9} {cells[1]:>9}  {note}")

    unplanned = sorted({key for build in BUILDS for key in counts[build]} - matched)
    for key in unplanned:
        print(f"{key:52} not in the test plan")
    if unplanned:
        ok = False

    print(f"cover points: {len(plan)} rows of the plan with {len(matched)} points, "
          f"{len(zero)} at zero or missing" + (": " + ", ".join(zero) if zero else ""))
    figure = f"cover points {len(matched) - len(missed_keys)} of {len(matched) + len(missing)} hit " \
             f"({len(plan)} rows of the plan)"
    return ok and not zero, figure


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--name", default="rtl", help="block named in the figure line")
    parser.add_argument("--under", default="rtl/")
    parser.add_argument("--exclude", action="append", default=[])
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--data", nargs="+", required=True, help="coverage.dat of every run")
    parser.add_argument("--waivers", default="", help="file of waived lines with their reasons")
    parser.add_argument("--figure", default="", help="write the block's figure line here")
    args = parser.parse_args()

    lines_met, line_figure = line_branch_report(args)
    points_met, point_figure = cover_report(args)
    met = lines_met and points_met
    line = (f"{args.name} ({args.under}): {line_figure or 'no line figure'}, {point_figure}, "
            f"target {args.target:.0f}% {'met' if met else 'not met'}")
    print(line)
    if args.figure:
        with open(args.figure, "w") as handle:
            handle.write(line + "\n")
    if not met:
        sys.exit(1)


if __name__ == "__main__":
    main()
