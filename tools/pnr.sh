#!/usr/bin/env bash
# Layout of units: gatesyn, then the stock OpenROAD flow on laypnr, then eqcheck of the routed netlist.
# Usage: tools/pnr.sh OUT_DIR UNIT...
# Units run side by side, PNR_JOBS at a time; each leaves its exit status in OUT_DIR/UNIT.status
# and its messages in OUT_DIR/UNIT.log.
set -uo pipefail

out=${1:?output folder}
shift
(( $# > 0 )) || { echo "pnr: no unit named" >&2; exit 1; }
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd -P)
config=$root/syn/pnr/config.mk
flow=${FLOW_HOME:?FLOW_HOME is not set}/Makefile
cores=${NUM_CORES:-2}
proof_budget=${PNR_PROOF_BUDGET:-3600}
# A job needs NUM_CORES threads and up to 5 GiB, and the scheduler's proof up to 10 GiB.
if [[ -z ${PNR_JOBS:-} ]]; then
  mem_gib=$(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo)
  mem_jobs=$(( 1 + (mem_gib - 10) / 5 ))
  PNR_JOBS=$(( $(nproc) / cores ))
  (( mem_jobs < PNR_JOBS )) && PNR_JOBS=$mem_jobs
  (( PNR_JOBS < 1 )) && PNR_JOBS=1
fi
# laypnr's clock tree builder leaves the skew unbounded unless -max_skew is given; without a
# bound the scheduler's tree spread its latencies over 412 ps and cost 160 ps of setup.
# The other two arguments are the flow's defaults, which CTS_ARGS replaces.
export CTS_ARGS="-sink_clustering_enable -repair_clock_nets -max_skew 100"
# Synthesis leaves out the rewrites that are hardest to prove for these units. Without it the
# scheduler's proof stayed open on the next states of its FIFO counts and pointers until the
# budget ran out, for the synthesized netlist as for the routed one.
provable_units=" tx_sched "
router=$(command -v laypnr) || { echo "pnr: missing tool laypnr" >&2; exit 1; }
for tool in gatesyn eqcheck make; do
  command -v $tool >/dev/null || { echo "pnr: missing tool $tool" >&2; exit 1; }
done

flow_make() {
  make --no-print-directory -f "$flow" DESIGN_CONFIG="$config" UNIT="$unit" PNR_OUT="$out" \
    WORK_HOME="$out/$unit/flow" OPENROAD_EXE="$router" NUM_CORES="$cores" "$@"
}

flow_var() {
  flow_make "print-$1" | sed -n "s/^$1: //p"
}

run_unit() {
  local unit=$1
  local dir=$out/$unit
  # With PNR_KEEP=1 a unit that stopped goes on from its last finished step of the flow.
  local keep=0
  [[ ${PNR_KEEP:-0} == 1 && -s $dir/synth/$unit.v ]] && keep=1
  (( keep )) || rm -rf "$dir"
  mkdir -p "$dir/synth" "$dir/eq/in"

  # SETTINGS OF THE FLOW
  local top files params results libs macro_libs
  top=$(flow_var DESIGN_NAME)
  files=$(flow_var VERILOG_FILES)
  params=$(flow_var UNIT_PARAMS)
  results=$(flow_var RESULTS_DIR)
  libs=$(flow_var WC_NLDM_LIB_FILES)
  macro_libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake{ram,regfile}*.lib)
  [[ -n $top && -n $files && -n $libs ]] || { echo "pnr: $unit: flow settings not read" >&2; return 1; }
  local lib_args=() param_args=() synth_args=()
  [[ $provable_units == *" $unit "* ]] && synth_args+=(--provable)
  for lib in $libs $macro_libs; do
    lib_args+=(--lib "$lib")
  done
  for param in $params; do
    param_args+=(-G "$param")
  done
  echo "$params" > "$dir/params.txt"

  # SYNTHESIS
  # The macros come last because the first library sets the time unit. --keep-macros keeps a
  # macro whose outputs feed only unread logic, as the reference does, so that eqcheck pairs
  # every macro at its pins.
  if (( keep )); then
    echo "pnr: $unit: netlist of the earlier run kept"
  else
    echo "pnr: $unit: synthesis of $top ${params:-at full size}"
    gatesyn --top "$top" -D JSL_RAM_MACROS "${param_args[@]}" "${lib_args[@]}" \
      --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
      --sdc "$root/syn/pnr/jsl_unit.sdc" --same-polarity --keep-macros "${synth_args[@]}" --threads "$cores" \
      --stages "$dir/eq/in/stages" --stat "$dir/synth/stat.txt" -o "$dir/synth/$unit.v" $files \
      > "$dir/synth/synth.log" 2>&1 || {
        tail -20 "$dir/synth/synth.log" >&2; echo "pnr: $unit: synthesis failed" >&2; return 1; }
  fi

  # LAYOUT
  # The second call gets -o on the netlist and its SDC, so that the flow does not redo them.
  echo "pnr: $unit: layout"
  (( keep )) || flow_make synth > "$dir/flow_synth.log" 2>&1 || {
    tail -20 "$dir/flow_synth.log" >&2; echo "pnr: $unit: netlist not taken by the flow" >&2; return 1; }
  local layout=0
  flow_make -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >> "$dir/flow.log" 2>&1 || {
    tail -20 "$dir/flow.log" >&2; echo "pnr: $unit: layout failed" >&2; layout=1; }

  # A step that failed in an earlier run can leave its log behind, which make then takes as done,
  # so the figures of the final report must be newer than the route.
  local figures
  figures=$(flow_var REPORTS_DIR)/unit_figures.txt
  if (( ! layout )) && [[ ! ( -f $figures && $figures -nt $results/5_route.odb ) ]]; then
    echo "pnr: $unit: no final figures, the final report did not finish" >&2
    layout=1
  fi

  # The final report writes the routed netlist before its extraction, which refuses a layout
  # with shorts, so such a netlist is still proved.
  [[ -f $results/6_final.v && $results/6_final.v -nt $results/5_route.odb ]] || {
    echo "pnr: $unit: no routed netlist" >&2; return 1; }
  cp "$results/6_final.v" "$dir/eq/in/routed.v"

  # EQUIVALENCE
  # eqcheck refuses inputs in its working folder and paths through links, so they lie in in/.
  echo "pnr: $unit: equivalence"
  gatesyn ref --top "$top" -D JSL_RAM_MACROS "${param_args[@]}" "${lib_args[@]}" \
    -o "$dir/eq/in/ref.v" --findings "$dir/eq/ref_findings.txt" $files \
    > "$dir/eq/ref.log" 2>&1 || { tail -20 "$dir/eq/ref.log" >&2; echo "pnr: $unit: reference failed" >&2; return 1; }
  local lib_list
  lib_list=$(printf "'%s', " $libs $macro_libs)
  cat > "$dir/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $proof_budget
threads: $cores
report_json: 'report.json'
log_file: 'eq.log'
JOB
  # Only exit 0 of eqcheck is a proof; 1 is a difference, anything else no answer.
  local status=0
  (cd "$dir/eq" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  echo "$status" > "$dir/eq/exit.txt"
  case $status in
    0) echo equivalent > "$dir/equivalence.txt"; echo "pnr: $unit: equivalent" ;;
    1) echo different > "$dir/equivalence.txt"; echo "pnr: $unit: not equivalent" >&2; return 1 ;;
    *) echo undecided > "$dir/equivalence.txt"; echo "pnr: $unit: no proof (exit $status)" >&2; return 1 ;;
  esac
  return $layout
}

echo "pnr: $# units, $PNR_JOBS at a time with $cores threads each"
declare -A pid_unit=()
status=0
reap() {
  local pid rc=0
  wait -n -p pid || rc=$?
  local unit=${pid_unit[$pid]}
  unset "pid_unit[$pid]"
  echo "$rc" > "$out/$unit.status"
  if (( rc )); then status=1; echo "pnr: $unit: failed (log $out/$unit.log)" >&2
  else echo "pnr: $unit: done"; fi
}
for unit in "$@"; do
  while (( ${#pid_unit[@]} >= PNR_JOBS )); do reap; done
  rm -f "$out/$unit.status"
  run_unit "$unit" > "$out/$unit.log" 2>&1 &
  pid_unit[$!]=$unit
done
while (( ${#pid_unit[@]} > 0 )); do reap; done
exit $status
