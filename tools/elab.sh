#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 2 ]; then
  echo "usage: tools/elab.sh LOG FILELIST.." >&2
  exit 1
fi

log=$1
shift
top=${ELAB_TOP:-rsy_top}
command -v gatesyn >/dev/null || { echo "elab: gatesyn is not on PATH" >&2; exit 1; }
mkdir -p "$(dirname "$log")"

lists=()
for list in "$@"; do
  lists+=(-f "$list")
done

status=0
gatesyn lint --top "$top" --rules chip --no-latches \
  --blackbox fakeram7_64x256 --blackbox fakeregfile_64x64 "${lists[@]}" >"$log" 2>&1 || status=$?

# any warning is a finding here, and only the provenance note may pass
findings=$(grep -E '^(Warning|ERROR|Error)' "$log" || true)
if [ "$status" -ne 0 ] || [ -n "$findings" ]; then
  cat "$log" >&2
  echo "elab: $* has findings (exit $status), see $log" >&2
  exit 1
fi
if grep -vE '^(generated-by: |Note: \[BASE-00[89]\])' "$log" | grep -q .; then
  cat "$log" >&2
  echo "elab: unexpected output from gatesyn, see $log" >&2
  exit 1
fi
echo "elab: $* clean"
