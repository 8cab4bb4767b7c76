#!/bin/bash
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: layout_eqcheck.sh TOP NETLIST STAGES OUT RTL_LIST [DEFINE...]" >&2
  exit 2
fi

top=$1
netlist=$2
stages=$3
out=$4
rtl_list=$5
shift 5

# the unit's own build defines, as its synthesis had them
defines=(-D ND_RAM_MACRO)
for name in "$@"; do
  defines+=(-D "$name")
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so they are
# copied one folder below it.
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

gatesyn ref --top "$top" --lib "$lib_dir/fakeram7_2048x39.lib" "${defines[@]}" -F "$rtl_list" \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" > "$out/ref.log" 2>&1

# An x of the reference may take any value only where the findings name one.
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt"; then
  golden_x=dont_care
fi

# A unit without registers, such as nd_fdc, has no clock to name.
clocks="clock: ['clk_i']"
if ! grep -q -E '^\s*input\s+(\[[^]]*\]\s*)?clk_i\s*;' "$out/in/net.v"; then
  clocks=""
fi

libs=""
for lib in "$lib_dir"/asap7sc7p5t_{AO,OA,SIMPLE}_RVT_SS_nldm_211120.lib.gz \
  "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$lib_dir/fakeram7_2048x39.lib"; do
  libs="$libs'$lib', "
done

# JOB
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
$clocks
hints: ['in/stages']
budget_wall_s: 1800
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$out"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
echo "golden_x: $golden_x, exit $status"
exit $status
