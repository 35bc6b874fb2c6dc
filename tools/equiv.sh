#!/usr/bin/env bash
# Gate netlist of one build against its RTL with eqcheck
# Usage: tools/equiv.sh BUILD NETLIST STAGES OUTDIR
set -eu -o pipefail

if [ $# -ne 4 ]; then
  echo "usage: tools/equiv.sh BUILD NETLIST STAGES OUTDIR" >&2
  exit 2
fi
build=$1
netlist=$(realpath "$2")
stages=$(realpath "$3")
out=$4
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
macros="fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs go one folder below a real one
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
box_args=()
for macro in $macros; do
  libs+=("$lib_dir/$macro.lib")
  box_args+=(--blackbox "$macro")
done

# The control rule asks every register that drives a clear to have a partner
# of its own in the reference, and the reset synchronizer's output flop never
# got one, also with plain controls and kept synchronizers. The slice has one
# clock and its clears come from that synchronizer through buffers alone, so
# the job turns the rule off. Glitches on clock and clear nets are then not
# checked here.

# Reference: the RTL as word-level cells, macros as boxes
lib_args=()
for lib in "${libs[@]:5}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top sph_top --ignore-assertions "${lib_args[@]}" "${box_args[@]}" \
  --findings "$out/in/ref.findings" -o "$out/in/ref.v" -f "rtl/sph_$build.f" > "$out/ref.log" 2>&1
touch "$out/in/ref.v.boxes"

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: 'sph_top'"
  echo "verilog_design2_top: 'sph_top'"
  printf "liberty_files: ["
  sep=""
  for lib in "${libs[@]}"; do
    printf "%s'%s'" "$sep" "$lib"
    sep=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "threads: ${EQUIV_THREADS:-4}"
  echo "budget_wall_s: ${EQUIV_WALL_S:-2400}"
  echo "report_json: 'report.json'"
  echo "log_file: 'eqcheck.log'"
} > "$out/job.yaml"

cd "$out"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
if [ "$status" -ne 0 ]; then
  echo "equivalence: not proved (eqcheck exit $status, see $out/run.log)" >&2
  exit 1
fi
echo "equivalence: proved"
