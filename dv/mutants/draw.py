#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE_HEADER = ("# deliberate test bugs: each row is a one-line fault that dv/mutants/run.py plants "
                "in a copy of the RTL under build/mutants/<id>/, never in rtl/")
COLUMNS = ["id", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]

CONTROL_WORDS = re.compile(
    r"\w*(valid|ready|state|ptr|pointer|count|credit|grant|alloc|landed|release|done|busy|"
    r"idle|abort|fail|kill|halt|enable|drain|first|last|head|tail|deficit|empty|full|free|"
    r"pending|stale|push|pop|req|ack|error|irq)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule\b|input\b|output\b|inout\b|wire\b|reg\b|"
                  r"integer\b|genvar\b|localparam\b|parameter\b|always\b|for\s*\(|\.|\)|"
                  r"end\b(?! else)|begin\b|case\b|endcase\b|default\b|generate\b|endgenerate\b)")


def read_operators():
    operators = []
    with open(os.path.join(HERE, "operators.tsv")) as handle:
        next(handle)
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3:
                sys.exit(f"operators.tsv: bad row {line!r}")
            operators.append((fields[0], re.compile(fields[1]), fields[2]))
    return operators


def expression_start(text):
    # never touch the assignment operator itself
    match = re.match(r"^\s*(assign\s+)?[\w\[\]:+\-*\s{},.']+?\s(<=|=)\s", text)
    return match.end() if match else 0


def protected_spans(text):
    # indexes, part selects and replication counts set widths, and a fault there
    # gives a build error rather than a wrong value
    spans = []
    depth = 0
    for index, char in enumerate(text):
        if char == "[":
            if depth == 0:
                begin = index
            depth += 1
        elif char == "]" and depth:
            depth -= 1
            if depth == 0:
                spans.append((begin, index + 1))
    for match in re.finditer(r"\{\s*\(", text):
        level = 0
        for index in range(match.end() - 1, len(text)):
            level += {"(": 1, ")": -1}.get(text[index], 0)
            if level == 0:
                spans.append((match.start(), index + 1))
                break
    for match in re.finditer(r"\{\s*\w+\s*\{", text):
        spans.append((match.start(), match.end()))
    return spans


def mutate(text, operator):
    name, pattern, replacement = operator
    if name == "invert_if":
        new = pattern.sub(replacement, text, count=1)
        return new if new != text else None
    start = expression_start(text)
    spans = protected_spans(text)
    for match in pattern.finditer(text, start):
        if any(match.start() < end and match.end() > begin for begin, end in spans):
            continue
        return text[:match.start()] + match.expand(replacement) + text[match.end():]
    return None


def candidate_lines(files, operators):
    control, datapath = [], []
    for path in files:
        depth = 0
        in_always = False
        with open(path) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            if re.match(r"^\s*always\b", code):
                in_always = True
                depth = 0
            opened = len(re.findall(r"\bbegin\b", code))
            closed = len(re.findall(r"\bend\b", code))
            if in_always:
                depth += opened - closed
            is_assign = re.match(r"^\s*assign\b", code) is not None
            usable = code.strip() and not SKIP.match(code) and (in_always or is_assign)
            if in_always and depth <= 0 and not re.match(r"^\s*always\b", code):
                in_always = False
            if not usable or "\t" in code:
                continue
            if not any(mutate(code, operator) for operator in operators):
                continue
            # clears of whole registers are mostly reset values that tests never see
            if re.search(r"(<=|=)\s*\{[^{}]*\{\s*1'b[01]\s*\}\s*\}\s*;", code):
                continue
            if re.match(r"^\s*if \(!rst_n\)", code):
                continue
            entry = (path, number)
            start = expression_start(code)
            target = code[:start] if start else code
            name = re.match(r"^\s*(?:assign\s+)?(\w+)", target).group(1) if start else ""
            flag = re.search(r"(<=|=)\s*1'b[01]\s*;", code) is not None
            step = bool(name) and re.search(rf"(<=|=)\s*{name}\s*[+-]\s*1'b1\s*;", code) is not None
            if (re.match(r"^\s*(end else )?(if|else if)\b", code) or flag or step
                    or CONTROL_WORDS.search(target)):
                control.append(entry)
            else:
                datapath.append(entry)
    return control, datapath


def shuffled(entries):
    # shuf with a fixed random source, so the draw is repeatable
    text = "".join(f"{path}:{number}\n" for path, number in entries)
    result = subprocess.run(["bash", "-c", "shuf --random-source=<(yes)"], input=text,
                            capture_output=True, text=True, check=True)
    order = []
    for line in result.stdout.split():
        path, number = line.rsplit(":", 1)
        order.append((path, int(number)))
    return order


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--root", default=".")
    parser.add_argument("--kind", choices=("control", "datapath"),
                        help="draw only this kind, to replace a row of that kind")
    parser.add_argument("--block", choices=("hsu", "dd"), default="hsu",
                        help="Rousay-HSU's units, or the dedispersion engine's under rtl/dd/")
    args = parser.parse_args()

    os.chdir(args.root)
    if args.block == "dd":
        files = sorted(glob.glob("rtl/dd/*/rsy_dd_*.v") + glob.glob("rtl/dd/rsy_dd_*.v"))
    else:
        files = sorted(path for path in glob.glob("rtl/*/rsy_*.v")
                       if not path.startswith(("rtl/common/", "rtl/macros/", "rtl/dd/")))
    if not files:
        sys.exit("no unit RTL files under rtl/*/")
    operators = read_operators()
    rows = read_table(args.table)
    # rows drawn earlier, where their lines stand now, so that none is drawn twice
    from run import current_place
    taken = set()
    for row in rows:
        path, number, _ = current_place(row, ".")
        taken.add((path, number) if number else (row["file"], int(row["line"])))
    # a retired row stays in the table as a comment, and its id is never given again
    with open(args.table) as handle:
        numbers = [int(match.group(1)) for match in
                   (re.match(r"^#?m(\d+)\t", line) for line in handle) if match]
    next_id = 1 + max(numbers, default=0)

    control, datapath = candidate_lines(files, operators)
    half = args.count // 2
    wanted_counts = {"control": args.count - half, "datapath": half}
    if args.kind:
        wanted_counts = {args.kind: args.count}
    picks = []
    for kind, entries in (("control", control), ("datapath", datapath)):
        wanted = wanted_counts.get(kind, 0)
        if not wanted:
            continue
        order = [entry for entry in shuffled(entries) if entry not in taken]
        if len(order) < wanted:
            sys.exit(f"only {len(order)} {kind} lines to draw from, {wanted} wanted")
        # each unit's first line in the shuffled order comes first, so that small
        # units get a share, and the rest follow in that order
        units = {}
        for entry in order:
            units.setdefault(entry[0].split("/")[-2], entry)
        leads = list(units.values())[:wanted]
        chosen = leads + [entry for entry in order if entry not in leads][:wanted - len(leads)]
        picks += [(kind, entry) for entry in chosen]

    new_rows = []
    for kind, (path, number) in picks:
        with open(path) as handle:
            text = handle.read().split("\n")[number - 1]
        applicable = [operator for operator in operators if mutate(text, operator)]
        operator = applicable[next_id % len(applicable)]
        new_rows.append({"id": f"m{next_id:02d}", "kind": kind, "file": path,
                         "line": str(number), "operator": operator[0], "old": text.strip(),
                         "new": mutate(text, operator).strip(), "test": "", "waiver": ""})
        next_id += 1

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write(TABLE_HEADER + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} mutants added to {args.table} "
          f"({len(control)} control and {len(datapath)} datapath lines to draw from)")


if __name__ == "__main__":
    main()
