#!/bin/sh
# usage: tools/eqcheck.sh BUILD [MODULE...]
set -u

: "${FLOW_HOME:?the ASAP7 libraries are read from FLOW_HOME}"
build=${1:?name a build}
shift
# longest check first, so that an undecided send side shows early
modules=${*:-thr_send thr_assembler thr_rx thr_reorder thr_tx thr_ingress thr_regs thr_mcast thr_resync thr_top}
threads=${EQ_THREADS:-4}
wall=${EQ_WALL:-3600}
root=$(cd -P "$(dirname "$0")/.." && pwd)
syn=$root/build/syn/$build

# the netlist and the stages of one synthesis run
if [ ! -f "$syn/thr_top.v" ] || [ ! -f "$syn/stages/hints.lec" ]; then
  echo "equivalence: build/syn/$build has no netlist with stages, run synthesis with SYNTH_STAGES=1"
  exit 1
fi

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for lib in "$lib_dir"/asap7sc7p5t_*_RVT_SS_nldm_2*.lib* "$lib_dir"/fake*.lib; do
  libs="$libs${libs:+, }'$lib'"
done

units="thr_ingress thr_mcast thr_assembler thr_send thr_tx thr_rx thr_reorder thr_regs thr_resync"
summary=$syn/eq/summary.txt
mkdir -p "$syn/eq"
printf '%-14s %-16s %5s %8s\n' module result exit seconds > "$summary"
status=0

for module in $modules; do
  dir=$syn/eq/$module
  rm -rf "$dir"
  mkdir -p "$dir"
  echo "equivalence: $build $module, log in build/syn/$build/eq/$module"
  begin=$(date +%s)

  # reference from the sources, candidate from the netlist, units as black boxes under the top
  if ! gatesyn "$root/tools/eq_ref.tcl" "$build" "$module" "$dir/ref.v" > "$dir/ref.log" 2>&1; then
    tail -5 "$dir/ref.log"
    result="no reference"
    code=-
  else
    boxes=""
    [ "$module" = thr_top ] && boxes="--box $units"
    if ! python3 "$root/tools/netlist_module.py" "$syn/thr_top.v" "$module" "$dir/net.v" $boxes > "$dir/net.log" 2>&1; then
      cat "$dir/net.log"
      result="no netlist"
      code=-
    else
      cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['eq/$module/ref.v', 'eq/$module/ref.v.boxes']
  - ['eq/$module/net.v', 'eq/$module/ref.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['stages']
threads: $threads
budget_wall_s: $wall
report_json: 'eq/$module/report.json'
log_file: 'eq/$module/eqcheck.log'
JOB
      # eqcheck refuses inputs in its working folder, so it runs one folder above them
      (cd "$syn" && eqcheck --config "eq/$module/job.yaml") > "$dir/run.log" 2>&1
      code=$?
      case $code in
        0) result=equivalent ;;
        1) result="not equivalent" ;;
        2) result="no answer" ;;
        3) result="netlist refused" ;;
        4) result="job refused" ;;
        *) result="did not run" ;;
      esac
      grep -h 'Verdict' "$dir/run.log" | tail -1
    fi
  fi

  seconds=$(( $(date +%s) - begin ))
  printf '%-14s %-16s %5s %8s\n' "$module" "$result" "$code" "$seconds" >> "$summary"

  # only a proof passes
  [ "$code" = 0 ] || status=1
done

cat "$summary"
exit $status
