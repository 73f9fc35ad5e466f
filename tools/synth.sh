#!/usr/bin/env bash
# synthesis driver: synth.sh TOP [NAME=VALUE ..]; writes build/synth/TOP (or SYNTH_DIR) and prints its report
set -euo pipefail
top=${1:?usage: $0 TOP [NAME=VALUE ..]}
shift
dir=${SYNTH_DIR:-build/synth/$top}
mkdir -p "$dir"
rm -f "$dir/report.txt"
${GATESYN:-gatesyn} tools/synth.tcl "$top" "$dir" "$@" > "$dir/synth.log" 2>&1 || {
  tail -n 40 "$dir/synth.log"
  echo "synth $top: failed, see $dir/synth.log"
  exit 1
}
if [ ! -s "$dir/report.txt" ]; then
  echo "synth $top: no report, see $dir/synth.log"
  exit 1
fi
grep '^Note: \[FLOW-04[02]\]' "$dir/synth.log" > "$dir/flow_notes.txt" || true
cat "$dir/report.txt"
