#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${MODEL_DIR:-build/murphi}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"

# run name, model, constants overridden for the run
RUNS=(
  "window sr_tick_close TICK_CLOSE=0 WINDOW=3 SLOTS=4"
  "tick_close sr_tick_close SLOTS=2 DATA_DEPTH=1 WINDOW=3 IN_TRANSIT=2 PIGGYBACK=0"
  "pipelines rx_pipeline"
  "resync resync"
  "resync_one_side resync FLUSH=2"
  "rnr rnr_pause"
  "rnr_chain rnr_pause CHAIN=1"
  "rnr_cause rnr_pause CHAIN=2"
  "drain rnr_drain"
  "drain_cause rnr_drain CHAIN=0 LOSSES=0"
)

# runs given on the command line replace the list, e.g. "rnr_old rnr_pause EXEMPT=0 CHAIN=1" or
# "drain_l5 rnr_drain TC_READ=1"
if [ "$#" -gt 0 ]; then
  RUNS=("$@")
fi

for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

failed=0
for run in "${RUNS[@]}"; do
  read -r name model overrides <<< "$run"
  source_file="$out/$name.m"
  cp "$here/$model.m" "$source_file"

  # constants are overridden on a copy, the committed model keeps its own values
  for pair in ${overrides:-}; do
    key=${pair%%=*}
    value=${pair#*=}
    if ! grep -q "^  $key: " "$source_file"; then
      echo "model: $name: no constant $key in $model.m" >&2
      exit 1
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$source_file"
  done

  if ! rumur --threads 1 --pack-state off --output "$out/$name.c" "$source_file" > "$out/$name.rumur.log" 2>&1; then
    echo "model: $name: rumur failed, see $out/$name.rumur.log"
    failed=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread; then
    echo "model: $name: compile failed"
    failed=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$out/$name.log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "model: $name: FAIL, no result within $limit s"
    failed=1
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$out/$name.log" || [ -z "$states" ]; then
    echo "model: $name: FAIL (exit $status), trace in $out/$name.log"
    grep -m 1 -A 2 "error trace for" "$out/$name.log"
    failed=1
  else
    echo "model: $name: pass, $states states, $seconds s"
  fi
done

exit "$failed"
