#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr-report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text(errors="replace")


def figure(text, pattern, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"no '{pattern}' in {source}")
    return match.groups() if len(match.groups()) > 1 else match.group(1)


def port_delays(netlist_path, sdc_path):
    """Ports of the routed netlist that lack a minimum or a maximum delay in the final SDC."""
    ports = {}
    declared = re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", read(netlist_path), re.MULTILINE)
    if not declared:
        fail(f"no ports in {netlist_path}")
    for direction, high, low, name in declared:
        if high:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = direction
        else:
            ports[name] = direction
    given = set()
    for kind, side, names in re.findall(
            r"^set_(input|output)_delay \S+ .*?-(min|max) .*?\[get_ports \{([^}]*)\}\]",
            read(sdc_path), re.MULTILINE):
        for name in names.split():
            given.add((name, kind, side))
    clocks = set(re.findall(r"^create_clock .*\[get_ports \{(\S+)\}\]", read(sdc_path), re.MULTILINE))
    missing = []
    for name, direction in ports.items():
        if name in clocks:
            continue
        for side in ("min", "max"):
            if (name, direction, side) not in given:
                missing.append(f"{name} {side}")
    return len(ports) - len(clocks & set(ports)), missing


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: report.py LAYOUT_FOLDER BUILD [TOP]")
    work, build = Path(sys.argv[1]), sys.argv[2]
    top = sys.argv[3] if len(sys.argv) == 4 else "rsy_top"
    base = f"asap7/{top}/base"
    reports = work / "reports" / base
    logs = work / "logs" / base
    results = work / "results" / base

    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    timing = {}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            pattern = rf"^timing {corner} {check} wns (-?[0-9.]+) tns (-?[0-9.]+)$"
            wns, tns = figure(signoff, pattern, signoff_path)
            timing[corner, check] = (float(wns), float(tns))
    area = float(figure(signoff, r"^area ([0-9.]+)$", signoff_path))
    utilization = float(figure(signoff, r"^utilization ([0-9.]+)$", signoff_path))
    cells = int(figure(signoff, r"^cells ([0-9]+)$", signoff_path))
    macros = int(figure(signoff, r"^macros ([0-9]+)$", signoff_path))
    nets = int(figure(signoff, r"^nets ([0-9]+)$", signoff_path))
    routed = int(figure(signoff, r"^routed ([0-9]+)$", signoff_path))

    # the router's own count at its last iteration, checked against its report
    route_log_path = logs / "5_2_route.log"
    route_log = read(route_log_path)
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)", route_log, re.MULTILINE)
    if not counts:
        fail(f"no violation count in {route_log_path}")
    drc = int(counts[-1])
    drc_report_path = reports / "5_route_drc.rpt"
    listed = len(re.findall(r"^\s*violation type:", read(drc_report_path), re.MULTILINE))
    if listed != drc:
        fail(f"{route_log_path} gives {drc} violations, {drc_report_path} lists {listed}")

    wiring_path = reports / "6_wiring.rpt"
    wiring = int(figure(read(wiring_path), r"^wiring faults ([0-9]+)$", wiring_path))

    # the reset exception of synthesis must be gone after the clock tree
    final_sdc_path = results / "6_final.sdc"
    reset_timed = not re.search(r"set_false_path.*rst_sync_n", read(final_sdc_path))
    reset_paths = signoff.split("reset_paths", 1)[1] if "reset_paths" in signoff else ""
    for group in ("max_delay/setup", "min_delay/hold"):
        if not re.search(rf"^{group} group .*\n(.*\n)*?.*-?[0-9.]+ \((MET|VIOLATED)\)", reset_paths, re.MULTILINE):
            fail(f"no {group} check through rst_sync_n in {signoff_path}")

    # the flow's own table of stage times, in s and MB
    flow_log_path = work / "flow.log"
    flow_seconds, flow_mb = figure(read(flow_log_path), r"^Total\s+([0-9]+)\s+([0-9]+)\s*$", flow_log_path)

    netlist_path = results / "6_final.v"
    port_count, unconstrained = port_delays(netlist_path, final_sdc_path)

    print(f"{build}: routed nets {routed} of {nets}, DRC violations {drc}, wiring faults {wiring}")
    print(f"{build}: {port_count} port bits besides the clock, "
          f"{len(unconstrained)} minimum or maximum delays missing")
    print(f"{build}: area {area:.0f} um2, utilization {utilization:.0f}%, "
          f"{cells} cells and {macros} macros")
    print(f"{build}: reset recovery and removal timed: {'yes' if reset_timed else 'no'}")
    print(f"{build}: flow stages took {int(flow_seconds) / 60:.1f} min, at most {int(flow_mb) / 1024:.1f} GB")
    print(f"{'corner':8}{'setup WNS':>12}{'setup TNS':>12}{'hold WNS':>12}{'hold TNS':>12}  (ps)")
    for corner in CORNERS:
        setup, hold = timing[corner, "setup"], timing[corner, "hold"]
        print(f"{build + ' ' + corner:8}{setup[0]:12.1f}{setup[1]:12.1f}{hold[0]:12.1f}{hold[1]:12.1f}")

    misses = []
    if routed != nets:
        misses.append(f"{nets - routed} nets unrouted")
    if drc:
        misses.append(f"{drc} DRC violations")
    if wiring:
        misses.append(f"{wiring} wiring faults")
    if unconstrained:
        misses.append("no delay for " + ", ".join(unconstrained[:8]) + (" and more" if len(unconstrained) > 8 else ""))
    if not reset_timed:
        misses.append("reset exception still in the final SDC")
    for (corner, check), (wns, _) in timing.items():
        if wns < 0:
            misses.append(f"{check} misses at {corner} by {-wns:.1f} ps")
    if misses:
        fail(f"{build} does not pass: " + ", ".join(misses))
    print(f"{build}: pass")


if __name__ == "__main__":
    main()
