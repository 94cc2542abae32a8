#!/bin/sh
# Equivalence of a routed netlist with its RTL:
#   tools/layout_equiv.sh TOP BUILD NETLIST STAGES_DIR WORK_DIR [NAME=VALUE ..]
# Exit 0 only for a proof; a difference, no answer or a refusal all fail.
set -e
top=$1
build=$2
netlist=$3
stages=$4
work=$5
shift 5
lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

params=""
if [ "$top" = mb_top ]; then params="-G BUILD=$build"; fi
for word in "$@"; do params="$params -G $word"; done

# The checker refuses inputs in its own folder and paths through a link, so
# it runs in the real folder with its inputs one level down.
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
gatesyn ref --top "$top" --lib "$lib" $params -f rtl/mb_large.f \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" > "$work/ref.log" 2>&1
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# CLOCKS
# A clock bus is named bit by bit.
clocks=$(sed -n 's/^ *input *\(\[\([0-9]*\):0\] *\)\?\(clk\|clk_ref\|mclk_i\) *;.*/\3 \2/p' "$work/in/ref.v" |
  while read -r name msb; do
    if [ -z "$msb" ]; then echo "$name"; else seq -f "$name[%g]" 0 "$msb"; fi
  done)
clock_list=$(printf "'%s', " $clocks | sed 's/, $//')
count=$(echo $clocks | wc -w)

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: ['$lib']"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: [$clock_list]"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQV_WALL_S:-1800}"
  echo "threads: ${EQV_THREADS:-4}"
  echo "report_json: 'report.json'"
  # Several clocks: glitches and crossings are then left to the synchronizer
  # review and the simulation, as the checker cannot judge them.
  if [ "$count" -gt 1 ]; then echo "control_rule: off"; fi
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
echo "$status" > status
exit $status
