#!/usr/bin/env bash
# Synthesis of jsl_top to ASAP7 with gatesyn, and timing of its netlist with laypnr at the slow corner.
# Usage: tools/synth.sh OUT_DIR
set -euo pipefail

# The whole script is read before it runs, so an edit during a run of an hour cannot change
# the commands that are still to come.
main() {
  out=${1:?output folder}
  root=$(cd "$(dirname "$0")/.." && pwd)
  platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
  libs=$platform/lib/NLDM
  threads=${SYNTH_THREADS:-2}

  mkdir -p "$out"
  for tool in gatesyn laypnr verilator python3; do
    command -v $tool >/dev/null || { echo "synth: missing tool $tool" >&2; exit 1; }
  done

  # LIBRARIES
  # Slow corner, RVT. The macros come last because the first library sets the time unit.
  cell_libs=(
    "$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
    "$libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
    "$libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
    "$libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
    "$libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  )
  macro_libs=(
    "$libs/fakeregfile_128x64.lib"
    "$libs/fakeregfile_64x64.lib"
    "$libs/fakeregfile_32x46.lib"
    "$libs/fakeram7_2048x39.lib"
    "$libs/fakeram7_256x256.lib"
    "$libs/fakeram_256x128.lib"
    "$libs/fakeram_256x64.lib"
    "$libs/fakeram_512x8.lib"
  )
  # MEMORY
  # Synthesis of the whole design peaks near 5.5 GB. On a machine without that much free, the
  # kernel kills it after half an hour of logic optimization, so the run stops here instead.
  need_kb=$((6 * 1024 * 1024))
  free_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  if [[ -z $free_kb || $free_kb -lt $need_kb ]]; then
    echo "synth: ${free_kb:-unknown} kB of memory available, synthesis needs about $need_kb kB" >&2
    exit 1
  fi

  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    [[ -f $lib ]] || { echo "synth: missing library $lib" >&2; exit 1; }
  done
  lib_args=()
  for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
    lib_args+=(--lib "$lib")
  done

  cd "$root"

  # LINT OF THE MACRO FORM OF THE RAM WRAPPERS
  # It runs beside synthesis, because on a loaded machine it took as long as a quarter of the run.
  step() { echo "synth: $(date +%T) $*"; }
  step "lint, elaborated tree and synthesis started"
  verilator --lint-only -Wall --top-module jsl_top -f syn/ram_macros.f -f rtl/jsl_top.f -f dv/bind/binds.f \
    > "$out/lint.log" 2>&1 &
  lint_pid=$!

  # ELABORATED TREE
  # The report takes the depth and width of every RAM wrapper from it.
  verilator --json-only --top-module jsl_top -f syn/ram_macros.f -f rtl/jsl_top.f --Mdir "$out/tree" \
    > "$out/tree.log" 2>&1 &
  tree_pid=$!

  # SYNTHESIS
  echo "synth: gatesyn $(gatesyn --version | head -1)"
  gatesyn --top jsl_top \
    -D JSL_RAM_MACROS \
    "${lib_args[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/jsl_top.sdc \
    --sdc syn/jsl_top_synth.sdc \
    --figures 'pin_trees 16' \
    --same-polarity \
    --threads "$threads" \
    --profile \
    --stat "$out/stat.txt" \
    -o "$out/jsl_top.v" \
    -f rtl/jsl_top.f \
    > "$out/synth.log" 2>&1 || { tail -40 "$out/synth.log" >&2; echo "synth: synthesis failed" >&2; exit 1; }

  step "synthesis done"
  wait $lint_pid || { tail -40 "$out/lint.log" >&2; echo "synth: lint of the macro form failed" >&2; exit 1; }
  wait $tree_pid || { tail -40 "$out/tree.log" >&2; echo "synth: elaborated tree failed" >&2; exit 1; }
  step "lint and elaborated tree done, timing started"

  # TIMING
  LIBS="${cell_libs[*]} ${macro_libs[*]}" NETLIST="$out/jsl_top.v" SDC="$root/syn/jsl_top.sdc" \
    SYNTH_SDC="$root/syn/jsl_top_synth.sdc" REPORT="$out/timing.rpt" \
    laypnr -no_splash -exit syn/timing.tcl > "$out/timing.log" 2>&1 || {
      tail -40 "$out/timing.log" >&2; echo "synth: timing failed" >&2; exit 1; }

  step "timing done"

  # SUMMARY
  python3 tools/synth_report.py --stat "$out/stat.txt" --timing "$out/timing.rpt" \
    --log "$out/synth.log" --netlist "$out/jsl_top.v" --tree "$out/tree/Vjsl_top.tree.json" \
    | tee "$out/summary.txt"
}

main "$@"
