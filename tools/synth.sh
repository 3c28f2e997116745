#!/bin/sh
# usage: tools/synth.sh BUILD...
set -u

: "${FLOW_HOME:?the ASAP7 platform is read from FLOW_HOME}"
threads=${SYNTH_THREADS:-4}
root=$(cd "$(dirname "$0")/.." && pwd)
status=0

for build in "$@"; do
  out=$root/build/syn/$build
  mkdir -p "$out"
  rm -f "$out"/*.rpt "$out"/summary.txt "$out"/units.txt
  echo "synthesis: $build ($threads threads), log in build/syn/$build/synth.log"
  begin=$(date +%s)

  if ! TMPDIR=${TMPDIR:-/tmp} gatesyn "$root/tools/synth.tcl" "$build" "$threads" > "$out/synth.log" 2>&1; then
    tail -20 "$out/synth.log"
    echo "synthesis: $build failed"
    status=1
    continue
  fi

  # an SDC line that gatesyn cannot apply is only a warning there
  if grep -q 'SDC-002' "$out/synth.log"; then
    grep 'SDC-002' "$out/synth.log"
    echo "synthesis: $build has constraints that were not applied"
    status=1
  fi

  if ! python3 "$root/tools/synth_ends.py" "$out" > "$out/summary.txt"; then
    echo "synthesis: $build reports could not be read"
    status=1
    continue
  fi
  if ! python3 "$root/tools/synth_units.py" "$out" > "$out/units.txt"; then
    echo "synthesis: $build cell report could not be read"
    status=1
    continue
  fi
  echo "synthesis: $build took $(( $(date +%s) - begin )) s"
  sed -n '1,/^$/p' "$out/summary.txt"
  grep -E '^(cells|registers|area)' "$out/results.rpt"

  # SYNTH_SLACK=report keeps going past negative slack, for a layout trial
  if grep -q '^failing endpoints: [1-9]' "$out/summary.txt" && [ "${SYNTH_SLACK:-}" != report ]; then
    status=1
  fi
done

exit $status
