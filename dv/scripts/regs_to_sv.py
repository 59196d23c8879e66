#!/usr/bin/env python3
import os
import re
import sys


def sv_value(text, path, number):
    value = text.replace("\\\n", " ")
    value = " ".join(re.sub(r"/\*.*?\*/", "", value).split())
    value = re.sub(r"\b0[xX]([0-9A-Fa-f]+)[uU]?[lL]*\b", r"32'h\1", value)
    value = re.sub(r"\b([0-9]+)[uU][lL]*\b", r"\1", value)
    if re.search(r"[^\w\s'()|&<>~+*-]", value):
        sys.exit(f"{path}:{number}: cannot convert '{text.strip()}'")
    return value


def convert(path, package):
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
    lines = text.replace("\\\n", " \x00").split("\n")
    out = [f"// generated from {path} by dv/scripts/regs_to_sv.py, do not edit",
           f"package {package};"]
    guard = None
    stack = []
    number = 0
    for raw in lines:
        number += 1 + raw.count("\x00")
        line = raw.replace("\x00", "").strip()
        if not line.startswith("#"):
            continue
        words = line[1:].split(None, 2)
        directive = words[0]
        if directive == "ifndef" and guard is None:
            guard = words[1]
            stack.append("guard")
        elif directive == "include":
            continue
        elif directive in ("if", "elif"):
            match = re.fullmatch(r"defined\((\w+)\)", " ".join(words[1:]))
            if not match:
                sys.exit(f"{path}:{number}: only 'defined(NAME)' conditions are converted")
            keyword = "`ifdef" if directive == "if" else "`elsif"
            if directive == "if":
                stack.append("condition")
            out.append(f"{keyword} {match.group(1)}")
        elif directive == "else":
            out.append("`else")
        elif directive == "endif":
            if not stack:
                sys.exit(f"{path}:{number}: #endif without #if")
            if stack.pop() == "condition":
                out.append("`endif")
        elif directive == "error":
            out.append("  rsy_regs_h_build_not_selected stop;")
        elif directive == "define":
            name = words[1]
            if name == guard or "(" in name:
                continue
            value = sv_value(words[2] if len(words) > 2 else "", path, number)
            out.append(f"  localparam longint unsigned {name} = {value};")
        else:
            sys.exit(f"{path}:{number}: directive '#{directive}' is not converted")
    out.append("endpackage")
    return "\n".join(out) + "\n"


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: regs_to_sv.py HEADER OUTPUT")
    header, output = sys.argv[1:]
    # the package is named after the output file
    package = os.path.splitext(os.path.basename(output))[0]
    text = convert(header, package)
    os.makedirs(os.path.dirname(output) or ".", exist_ok=True)
    with open(output, "w") as handle:
        handle.write(text)
    print(f"{header} -> {output}")


if __name__ == "__main__":
    main()
