#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: tools/synth.sh OUTDIR FILELIST SDC THREADS LIB.." >&2
  exit 1
fi

out_dir=$1
file_list=$2
sdc=$3
threads=$4
shift 4
libs="$*"
top=${SYNTH_TOP:-rsy_top}

command -v gatesyn >/dev/null || { echo "synth: gatesyn is not on PATH" >&2; exit 1; }
mkdir -p "$out_dir"
log=$out_dir/synth.log
rm -rf "$out_dir/timing.txt" "$out_dir/summary.txt" "$out_dir/run_record.txt" "$out_dir/stages"

status=0
gatesyn --run-record "$out_dir/run_record.txt" tools/synth.tcl "$out_dir" "$top" "$sdc" "$threads" "$libs" "$file_list" \
  >"$log" 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  grep -E '^ERROR' "$log" >&2 || tail -20 "$log" >&2
  echo "synth: gatesyn exited with $status, see $log" >&2
  exit 1
fi

# an SDC line that cannot be applied is only a warning to gatesyn
if grep -E '\[SDC-[0-9]+' "$log" >&2; then
  echo "synth: constraints were not applied as written, see $log" >&2
  exit 1
fi

slack=$(awk '$1 == "worst_slack_ps" {print $2}' "$out_dir/timing.txt" 2>/dev/null || true)
tns=$(awk '$1 == "tns_ps" {print $2}' "$out_dir/timing.txt" 2>/dev/null || true)
area=$(awk '$1 == "area" && NF == 2 {print $2}' "$log")
cells=$(sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers.*/\1 \2/p' "$log")
warnings=$(grep -c '^Warning' "$log" || true)

for value in "$slack" "$tns" "$area" "$cells"; do
  if [ -z "$value" ]; then
    echo "synth: a figure is missing from $log or $out_dir/timing.txt" >&2
    exit 1
  fi
done

# worst_slack gives 1e30 when no path is timed
if awk -v slack="$slack" 'BEGIN { exit !(slack > 1e29) }'; then
  echo "synth: no path was timed, see $log" >&2
  exit 1
fi

read -r cell_count register_count <<<"$cells"
printf 'worst setup slack %.1f ps, TNS %.1f ps, area %s um2, %s cells (%s registers), %s warnings\n' \
  "$slack" "$tns" "$area" "$cell_count" "$register_count" "$warnings" | tee "$out_dir/summary.txt"
grep '^Warning' "$log" >"$out_dir/warnings.txt" || true
