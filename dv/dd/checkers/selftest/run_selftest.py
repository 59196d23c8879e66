#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

FILES = ["dv/dd/checkers/rsy_dd_top_axi_chk.sv", "dv/dd/checkers/rsy_dd_top_flow_chk.sv",
         "dv/dd/checkers/selftest/rsy_dd_chk_selftest.sv"]

# each planted fault and the assertion that must report it
EXPECTED = {
    1: "a_quiet_in_reset",
    2: "a_sync_release",
    3: "a_rready_high",
    4: "a_bready_high",
    5: "a_enable_first",
    6: "a_ar_hold",
    7: "a_aw_hold",
    8: "a_w_hold",
    9: "a_ar_incr",
    10: "a_ar_block",
    11: "a_ar_id",
    12: "a_desc_shape",
    13: "a_aw_incr",
    14: "a_aw_block",
    15: "a_w_strobes",
    16: "a_w_after_aw",
    17: "a_w_last",
    18: "a_row_id_free",
    19: "a_desc_single",
    20: "a_write_limit",
    21: "a_r_outstanding",
    22: "a_b_outstanding",
    23: "a_apb_wait",
    24: "a_known",
    25: "a_ar_known",
    26: "a_tag_on_ar",
    27: "a_tag_fields",
    29: "a_desc_ack",
    31: "a_beat_count",
    32: "a_free_after_last",
    33: "a_fill_due",
    34: "a_desc_beats",
    35: "a_table_beats",
    36: "a_slot_free",
    37: "a_slot_filled",
    38: "a_slot_order",
    39: "a_free_used",
    40: "a_active",
    41: "a_start_idle",
    42: "a_start_filled",
    43: "a_row_in_job",
    44: "a_row_not_stopped",
    45: "a_table_in_job",
    46: "a_out_in_job",
    47: "a_record_offer",
    48: "a_record_after_reads",
    49: "a_record_after_writes",
    50: "a_done_after_record",
    51: "a_abort_done",
    52: "a_aw_known",
    53: "a_w_known",
    54: "a_row_address",
    55: "a_out_address",
    56: "a_table_address",
    57: "a_record_status",
    58: "a_abort_done_rise",
    59: "a_abort_done_cleared",
}
# faults that also trip a second assertion on the way
ALSO = {18: ["a_tag_unused"], 21: ["a_beat_outstanding"]}


def run(fault, args):
    out_dir = os.path.join(args.out, f"fault_{fault}")
    os.makedirs(out_dir, exist_ok=True)
    command = args.run.format(files=" ".join(FILES), top="rsy_dd_chk_selftest", seed=1,
                              cache=os.path.join(args.out, "cache"), options="",
                              plusargs=f"+FAULT={fault}")
    result = subprocess.run(command, shell=True, capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(out_dir, "sim.log"), "w") as handle:
        handle.write(command + "\n" + log)
    fired = set(re.findall(r"\.(a_\w+)\b", log))
    done = f"SELFTEST FAULT {fault} DONE" in log
    if fault == 0:
        ok = done and not fired and result.returncode == 0
        detail = "clean" if ok else f"fired {sorted(fired)}, exit {result.returncode}"
    else:
        wanted = [EXPECTED[fault]] + ALSO.get(fault, [])
        missing = [name for name in wanted if name not in fired]
        ok = done and not missing and result.returncode != 0
        detail = f"fired {sorted(fired)}" + (f", missing {missing}" if missing else "")
    return fault, ok, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="simulator command template")
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    faults = [0] + sorted(EXPECTED)
    # the clean run fills the compile cache first
    results = [run(0, args)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results += list(pool.map(lambda fault: run(fault, args), faults[1:]))
    failed = 0
    for fault, ok, detail in results:
        name = "clean run" if fault == 0 else EXPECTED[fault]
        print(f"{'PASS' if ok else 'FAIL':5} fault {fault:2} {name}: {detail}")
        failed += not ok
    print(f"{len(results) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
