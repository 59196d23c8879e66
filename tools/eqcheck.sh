#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 7 ]; then
  echo "usage: tools/eqcheck.sh OUTDIR FILELIST NETLIST STAGES THREADS BUDGET_S LIB.." >&2
  exit 1
fi

out_dir=$1
file_list=$2
netlist=$3
stages=$4
threads=$5
budget=$6
shift 6
libs=("$@")
top=${EQ_TOP:-rsy_top}

fail() {
  echo "eqcheck: $*" >&2
  exit 1
}

for tool in gatesyn eqcheck; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
for input in "$file_list" "$netlist" "${libs[@]}"; do
  [ -f "$input" ] || fail "missing input $input"
done
[ -f "$stages/hints.lec" ] || fail "missing stage files in $stages (synthesize with -stages)"

# eqcheck refuses symbolic links and inputs in the folder it runs in, so the inputs are
# copied one folder below a real path
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
work=$(cd "$out_dir" && pwd -P)

lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done

# reference
if ! gatesyn ref --top "$top" "${lib_options[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" -f "$file_list" >"$work/ref.log" 2>&1; then
  cat "$work/ref.log" >&2
  fail "no reference for $file_list"
fi

# x is proved under golden_x: free, while any other kind of finding needs a looser job
unexpected=$(awk '$1 !~ /^(wire|memory|module|file|box|x)$/' "$work/in/findings.txt")
if [ -n "$unexpected" ]; then
  echo "$unexpected" >&2
  fail "reference findings above are not covered by the job"
fi

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "threads: $threads"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} >"$work/job.yaml"

status=0
(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1 || status=$?
verdict=$(grep -o 'Verdict: .*' "$work/eqcheck.log" 2>/dev/null | tail -1 || true)

# only exit 0 is a proof; 2 (no answer) and a time-out fail as a difference does
if [ "$status" -ne 0 ]; then
  tail -20 "$work/eqcheck.out" >&2
  fail "$netlist not proved equal to $file_list (exit $status${verdict:+, $verdict}), see $work"
fi
[ -n "$verdict" ] || fail "no verdict in $work/eqcheck.log"
echo "eqcheck: $netlist equal to $file_list: $verdict" | tee "$work/summary.txt"
