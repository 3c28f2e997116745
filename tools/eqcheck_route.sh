#!/bin/sh
# usage: tools/eqcheck_route.sh SYNTH.v ROUTED.v FOLDER
set -u

: "${FLOW_HOME:?the ASAP7 libraries are read from FLOW_HOME}"
golden=${1:?name the netlist handed to layout}
candidate=${2:?name the routed netlist}
folder=${3:?name a folder for the check}
threads=${EQ_THREADS:-4}
wall=${EQ_WALL:-3600}

for file in "$golden" "$candidate"; do
  if [ ! -s "$file" ]; then
    echo "routed equivalence: no netlist at $file"
    exit 1
  fi
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for lib in "$lib_dir"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* "$lib_dir"/fake*.lib; do
  libs="$libs${libs:+, }'$lib'"
done

# eqcheck refuses links and inputs in its working folder, so the inputs are copied one folder down
rm -rf "$folder"
mkdir -p "$folder/in" "$folder/out"
folder=$(cd -P "$folder" && pwd)
cp "$golden" "$folder/in/synth.v"
cp "$candidate" "$folder/in/routed.v"

cat > "$folder/in/job.yaml" <<JOB
input_paths: ['in/synth.v', 'in/routed.v']
verilog_design1_top: 'thr_top'
verilog_design2_top: 'thr_top'
liberty_files: [$libs]
mode: replace
clock: ['clk_i']
threads: $threads
budget_wall_s: $wall
report_json: 'out/report.json'
log_file: 'out/eqcheck.log'
JOB

echo "routed equivalence: log in $folder/out"
begin=$(date +%s)
(cd "$folder" && eqcheck --config in/job.yaml) > "$folder/out/run.log" 2>&1
code=$?
grep -h 'Verdict' "$folder/out/run.log" | tail -1
case $code in
  0) result=equivalent ;;
  1) result="not equivalent" ;;
  2) result="no answer" ;;
  3) result="netlist refused" ;;
  4) result="job refused" ;;
  *) result="did not run" ;;
esac
echo "routed equivalence: $result (exit $code) in $(( $(date +%s) - begin )) s"

# only a proof passes
[ "$code" = 0 ]
