#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import tempfile

BUILD_DEFINES = {"large": "RSY_DD_LARGE", "small": "RSY_DD_SMALL"}

# register map, offset and name
REGISTERS = [
    (0x000, "ID"), (0x004, "CONFIG"), (0x008, "CTRL"), (0x00C, "STATUS"),
    (0x010, "IRQ_STATUS"), (0x014, "IRQ_ENABLE"), (0x018, "DESC_BASE_LO"),
    (0x01C, "DESC_BASE_HI"), (0x020, "DESC_SIZE"), (0x024, "DESC_TAIL"), (0x028, "DESC_HEAD"),
    (0x040, "JOBS"), (0x044, "READ_ERRORS"), (0x048, "WRITE_ERRORS"),
    (0x050, "OUT_SAMPLES_LO"), (0x054, "OUT_SAMPLES_HI"),
    (0x058, "SAT_SAMPLES_LO"), (0x05C, "SAT_SAMPLES_HI"),
    (0x060, "BUSY_LO"), (0x064, "BUSY_HI"),
    (0x068, "WAIT_RING_LO"), (0x06C, "WAIT_RING_HI"),
    (0x070, "WAIT_OUT_LO"), (0x074, "WAIT_OUT_HI"),
]

# build constants
BUILDS = {
    "large": {"R": 16, "c_max": 12, "len_log2": 24, "beat_bytes": 64, "beat_samples": 32,
              "burst_beats": 8, "read_bursts": 64, "write_bursts": 64, "k_max": 4, "c_min": 4,
              "build": 0x4C},
    "small": {"R": 8, "c_max": 10, "len_log2": 22, "beat_bytes": 32, "beat_samples": 16,
              "burst_beats": 16, "read_bursts": 32, "write_bursts": 32, "k_max": 3, "c_min": 3,
              "build": 0x53},
}


def bits(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def expected(build):
    spec = BUILDS[build]
    config = (spec["R"] | spec["c_max"] << 8 | spec["len_log2"] << 16
              | spec["beat_bytes"] << 24)
    values = {f"RSY_DD_REG_{name}": offset for offset, name in REGISTERS}
    values.update({
        # ID and CONFIG
        "RSY_DD_ID_RESET": 0x52534400 + spec["build"],
        "RSY_DD_ID_BUILD_MASK": bits(7, 0),
        "RSY_DD_CONFIG_RESET": config,
        "RSY_DD_CONFIG_ROWS_SHIFT": 0, "RSY_DD_CONFIG_ROWS_MASK": bits(7, 0),
        "RSY_DD_CONFIG_C_LOG2_SHIFT": 8, "RSY_DD_CONFIG_C_LOG2_MASK": bits(11, 8),
        "RSY_DD_CONFIG_LEN_LOG2_SHIFT": 16, "RSY_DD_CONFIG_LEN_LOG2_MASK": bits(20, 16),
        "RSY_DD_CONFIG_BEAT_BYTES_SHIFT": 24, "RSY_DD_CONFIG_BEAT_BYTES_MASK": bits(31, 24),
        # CTRL, STATUS and interrupt bits
        "RSY_DD_CTRL_ENABLE": 1 << 0, "RSY_DD_CTRL_ABORT": 1 << 1,
        "RSY_DD_STS_BUSY": 1 << 0, "RSY_DD_STS_IDLE": 1 << 1, "RSY_DD_STS_ABORT_DONE": 1 << 2,
        "RSY_DD_STS_HALT_DESC": 1 << 3, "RSY_DD_STS_HALT_COMPLETION": 1 << 4,
        "RSY_DD_STS_RESET": 0x2,
        "RSY_DD_IRQ_DONE": 1 << 0, "RSY_DD_IRQ_JOB_ERROR": 1 << 1, "RSY_DD_IRQ_HALT": 1 << 2,
        "RSY_DD_IRQ_ABORT_DONE": 1 << 3, "RSY_DD_IRQ_MASK": bits(3, 0),
        # ring registers
        "RSY_DD_BASE_LO_MASK": bits(31, 6), "RSY_DD_BASE_HI_MASK": bits(7, 0),
        "RSY_DD_DESC_SIZE_MASK": bits(3, 0), "RSY_DD_DESC_SIZE_MIN": 1,
        "RSY_DD_DESC_SIZE_MAX": 15, "RSY_DD_DESC_SIZE_RESET": 1,
        "RSY_DD_DESC_PTR_MASK": bits(15, 0),
        # descriptor words and fields
        "RSY_DD_DESC_BYTES": 64,
        "RSY_DD_DW_IN_LO": 0, "RSY_DD_DW_IN_HI": 1, "RSY_DD_DW_OUT_LO": 2,
        "RSY_DD_DW_OUT_HI": 3, "RSY_DD_DW_TABLE_LO": 4, "RSY_DD_DW_TABLE_HI": 5,
        "RSY_DD_DW_IN_PITCH": 6, "RSY_DD_DW_OUT_PITCH": 7, "RSY_DD_DW_LEN": 8,
        "RSY_DD_DW_TOUT": 9, "RSY_DD_DW_SHAPE": 10, "RSY_DD_DW_TAG": 11,
        "RSY_DD_ADDR_HI_MASK": bits(7, 0), "RSY_DD_LEN_MASK": bits(24, 0),
        "RSY_DD_TOUT_MASK": bits(24, 0),
        "RSY_DD_SHAPE_C_SHIFT": 0, "RSY_DD_SHAPE_C_MASK": bits(3, 0),
        "RSY_DD_SHAPE_S_SHIFT": 4, "RSY_DD_SHAPE_S_MASK": bits(7, 4),
        "RSY_DD_SHAPE_K_SHIFT": 8, "RSY_DD_SHAPE_K_MASK": bits(10, 8),
        "RSY_DD_SHAPE_SHIFT_SHIFT": 12, "RSY_DD_SHAPE_SHIFT_MASK": bits(16, 12),
        "RSY_DD_SHAPE_NARROW": 1 << 20, "RSY_DD_SHAPE_TABLE": 1 << 21,
        "RSY_DD_SHIFT_MAX": 15,
        # completion record and status
        "RSY_DD_CW_STATUS": 0, "RSY_DD_CW_TAG": 1, "RSY_DD_CW_SATURATED": 2,
        "RSY_DD_CW_CYCLES": 3, "RSY_DD_CW_SAMPLES": 4,
        "RSY_DD_COMPLETION_STATUS_MASK": bits(2, 0), "RSY_DD_COMPLETION_DONE": 1 << 31,
        "RSY_DD_STATUS_OK": 0, "RSY_DD_STATUS_INVALID": 1, "RSY_DD_STATUS_RANGE": 2,
        "RSY_DD_STATUS_READ_ERROR": 3, "RSY_DD_STATUS_WRITE_ERROR": 4,
        "RSY_DD_STATUS_ABORTED": 5,
        # build constants
        "RSY_DD_ROWS": spec["R"], "RSY_DD_K_MAX": spec["k_max"],
        "RSY_DD_C_LOG2_MIN": spec["c_min"], "RSY_DD_C_LOG2_MAX": spec["c_max"],
        "RSY_DD_LEN_LOG2_MAX": spec["len_log2"], "RSY_DD_BEAT_BYTES": spec["beat_bytes"],
        "RSY_DD_BEAT_SAMPLES": spec["beat_samples"], "RSY_DD_BURST_BEATS": spec["burst_beats"],
        "RSY_DD_READ_BURSTS": spec["read_bursts"], "RSY_DD_WRITE_BURSTS": spec["write_bursts"],
        "RSY_DD_DESC_BEATS": 64 // spec["beat_bytes"], "RSY_DD_BUILD_CODE": spec["build"],
        "RSY_DD_BLOCK_BYTES": 512, "RSY_DD_ALIGN_BYTES": 64,
    })
    return values


# byte offsets of the descriptor and completion words
STRUCT_FIELDS = [
    ("rsy_dd_descriptor", "in_lo", 0), ("rsy_dd_descriptor", "in_hi", 4),
    ("rsy_dd_descriptor", "out_lo", 8), ("rsy_dd_descriptor", "out_hi", 12),
    ("rsy_dd_descriptor", "table_lo", 16), ("rsy_dd_descriptor", "table_hi", 20),
    ("rsy_dd_descriptor", "in_pitch", 24), ("rsy_dd_descriptor", "out_pitch", 28),
    ("rsy_dd_descriptor", "len", 32), ("rsy_dd_descriptor", "tout", 36),
    ("rsy_dd_descriptor", "shape", 40), ("rsy_dd_descriptor", "tag", 44),
    ("rsy_dd_completion", "status", 0), ("rsy_dd_completion", "tag", 4),
    ("rsy_dd_completion", "saturated", 8), ("rsy_dd_completion", "cycles", 12),
    ("rsy_dd_completion", "samples", 16),
]


def header_values(header, build, names, compiler):
    lines = ["#include <stdio.h>", "#include <stddef.h>", f'#include "{os.path.abspath(header)}"',
             "int main(void) {"]
    for name in names:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({name}));')
    for struct, field, _ in STRUCT_FIELDS:
        lines.append(f'  printf("{struct}.{field} %llu\\n", '
                     f'(unsigned long long)offsetof(struct {struct}, {field}));')
    for struct in sorted({entry[0] for entry in STRUCT_FIELDS}):
        lines.append(f'  printf("sizeof.{struct} %llu\\n", '
                     f'(unsigned long long)sizeof(struct {struct}));')
    lines += ["  return 0;", "}", ""]
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, "regs.c")
        binary = os.path.join(work, "regs")
        with open(source, "w") as handle:
            handle.write("\n".join(lines))
        result = subprocess.run([compiler, "-std=c11", "-Wall", "-Wextra", "-pedantic", "-Werror",
                                 f"-D{BUILD_DEFINES[build]}", source, "-o", binary],
                                capture_output=True, text=True)
        if result.returncode != 0:
            return None, result.stderr
        output = subprocess.run([binary], capture_output=True, text=True, check=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("header", nargs="?", default="sw/rsy_dd_regs.h")
    parser.add_argument("--cc", default=os.environ.get("CC", "cc"))
    args = parser.parse_args()
    if not os.path.isfile(args.header):
        sys.exit(f"{args.header} is missing")
    with open(args.header) as handle:
        text = handle.read()
    defined = set(re.findall(r"^\s*#\s*define\s+(RSY_DD_\w+)\b", text, re.M))
    problems = []

    # every register of the header is in the map, and the other way round
    header_registers = {name for name in defined if name.startswith("RSY_DD_REG_")}
    spec_registers = {f"RSY_DD_REG_{name}" for _, name in REGISTERS}
    for name in sorted(header_registers - spec_registers):
        problems.append(f"{name} is not a register of the specification")

    checked = 0
    for build in BUILDS:
        wanted = expected(build)
        missing = sorted(name for name in wanted if name not in defined)
        for name in missing:
            problems.append(f"{build}: {name} is not defined")
        names = [name for name in wanted if name in defined]
        values, error = header_values(args.header, build, names, args.cc)
        if values is None:
            problems.append(f"{build}: the header does not compile\n{error}")
            continue
        for name in names:
            checked += 1
            if values[name] != wanted[name]:
                problems.append(f"{build}: {name} is 0x{values[name]:X}, the specification "
                                f"gives 0x{wanted[name]:X}")
        for struct, field, offset in STRUCT_FIELDS:
            checked += 1
            if values[f"{struct}.{field}"] != offset:
                problems.append(f"{build}: {struct}.{field} is at byte "
                                f"{values[f'{struct}.{field}']}, the specification gives {offset}")
        for struct in sorted({entry[0] for entry in STRUCT_FIELDS}):
            checked += 1
            if values[f"sizeof.{struct}"] != 64:
                problems.append(f"{build}: struct {struct} is {values[f'sizeof.{struct}']} bytes")

    for problem in problems:
        print("FAIL", problem)
    print(f"{checked} values compared, {len(problems)} problems")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
