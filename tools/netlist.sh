#!/usr/bin/env bash
# Synthesis of jsl_top at the testbench's reduced sizes with gatesyn, and Poppy runs of one top-level test on the netlist.
# Usage: tools/netlist.sh OUT_DIR
set -euo pipefail

out=${1:?output folder}
root=$(cd "$(dirname "$0")/.." && pwd)
platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
libs=$platform/lib/NLDM
models=$platform/verilog/stdcell
threads=${NETLIST_THREADS:-2}
test=${NETLIST_TEST:-write_single}
sizes=dv/tb/jsl_tb_sizes_reduced.sv

mkdir -p "$out"
out=$(cd "$out" && pwd)
for tool in gatesyn poppy python3; do
  command -v $tool >/dev/null || { echo "netlist: missing tool $tool" >&2; exit 1; }
done
cd "$root"

# LIBRARIES AND CELL MODELS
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
# The kit's full models, whose flops are UDPs that keep x, and not the plain flops of dff.v.
cell_models=(
  "$models/asap7sc7p5t_AO_RVT_TT_201020.v"
  "$models/asap7sc7p5t_INVBUF_RVT_TT_201020.v"
  "$models/asap7sc7p5t_OA_RVT_TT_201020.v"
  "$models/asap7sc7p5t_SEQ_RVT_TT_220101.v"
  "$models/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
  "$models/empty.v"
)
for file in "${cell_libs[@]}" "${macro_libs[@]}" "${cell_models[@]}" "$sizes"; do
  [[ -f $file ]] || { echo "netlist: missing file $file" >&2; exit 1; }
done
lib_args=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_args+=(--lib "$lib")
done

# SIZES
# Every size parameter of the top must have its value in the testbench's reduced sizes.
size_args=()
top_params=$(grep -oP '^\s*parameter\s+int\s+\K\w+_P(?=\s*=)' rtl/top/jsl_top.sv)
[[ -n $top_params ]] || { echo "netlist: no size parameter found in rtl/top/jsl_top.sv" >&2; exit 1; }
for name in $top_params; do
  value=$(grep -oP "^\s*localparam\s+int\s+${name}\s*=\s*\K[0-9]+(?=\s*;)" "$sizes" || true)
  [[ $value =~ ^[0-9]+$ ]] || { echo "netlist: no number for $name in $sizes" >&2; exit 1; }
  size_args+=(-G "$name=$value")
done
echo "netlist: sizes ${size_args[*]}" | tee "$out/sizes.txt"

# SYNTHESIS
# Skipped when the netlist is newer than the RTL, the sizes and this script.
netlist=$out/jsl_top.v
newer=$(find rtl "$sizes" syn/jsl_top.sdc tools/netlist.sh -newer "$netlist" -type f 2>/dev/null | head -1 || true)
if [[ -f $netlist && -z $newer && -s $out/stat.txt ]]; then
  echo "netlist: synthesis skipped, $netlist is up to date"
else
  rm -f "$netlist" "$out/stat.txt"
  echo "netlist: gatesyn $(gatesyn --version | head -1)"
  start=$(date +%s)
  gatesyn --top jsl_top \
    -D JSL_RAM_MACROS \
    "${size_args[@]}" \
    "${lib_args[@]}" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --sdc syn/jsl_top.sdc \
    --same-polarity \
    --threads "$threads" \
    --stat "$out/stat.txt" \
    -o "$netlist" \
    -f rtl/jsl_top.f \
    > "$out/synth.log" 2>&1 || { tail -40 "$out/synth.log" >&2; echo "netlist: synthesis failed" >&2; exit 1; }
  echo "netlist: synthesis took $(( $(date +%s) - start )) s"
fi
[[ -s $netlist ]] || { echo "netlist: no netlist written" >&2; exit 1; }

# FILE LISTS
# The macro models are those of syn/ram_macros.f, without its define, because the netlist
# instantiates the macros by name.
grep -v '^+define' syn/ram_macros.f > "$out/macros.f"
{
  echo "-f dv/tb/tb_netlist.f"
  echo "$netlist"
  echo "-f $out/macros.f"
  for file in "${cell_models[@]}"; do echo "-v $file"; done
} > "$out/netlist.f"

# RUNS
# The reduced RTL runs first, so that a failure of the netlist runs can be told from one of
# the design at these sizes. Then the netlist runs from x with the control outputs checked,
# and with the state of every cell's flop drawn at random.
status=0
run() {
  local name=$1 xcheck=$2 list=$3
  shift 3
  local log=$out/$name.log
  local start code=0 why=""
  start=$(date +%s)
  echo "\$ poppy sim -f $list --top tb_top --seed 1 $* +TEST=$test +SEED=1" > "$log"
  poppy sim -f "$list" --top tb_top --seed 1 --cache "$out/cache_$name" "$@" \
    +TEST="$test" +SEED=1 >> "$log" 2>&1 || code=$?
  [[ $code -eq 0 ]] || why="exit $code"
  grep -q '^TEST PASSED' "$log" || why="$why, no TEST PASSED"
  if [[ $xcheck == xcheck ]]; then
    for side in A B; do
      grep -qP "^XCHECK $side: [1-9][0-9]* cycles out of reset checked, 0 with an unknown control output" "$log" ||
        why="$why, control outputs of $side not seen known"
    done
  fi
  if [[ -z $why ]]; then
    echo "PASS  $name  $test  $(( $(date +%s) - start )) s  $(grep '^XCHECK' "$log" | tr '\n' ' ')"
  else
    echo "FAIL  $name  $test  $(( $(date +%s) - start )) s  ${why#, }  log $log"
    status=1
  fi
}

run rtl_reduced xcheck dv/tb/tb_reduced.f +XCHECK
run netlist_x xcheck "$out/netlist.f" -nospecify +XCHECK
run netlist_drawn plain "$out/netlist.f" -nospecify -initreg random:1

exit $status
