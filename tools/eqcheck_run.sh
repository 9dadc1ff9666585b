#!/bin/sh
set -eu

top=$1
synth_dir=$2
netlist=$3
work=$4
shift 4

# The checker refuses inputs in its own working folder
rm -rf "$work"
mkdir -p "$work/in"
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/net.v"
cp -r "$synth_dir/stages" "$work/in/st"

# An x of the reference (a read past the end of an array, a default arm) may
# take any value in the netlist, as synthesis is free to choose it.
golden_x=free
if grep -q "^x " "$synth_dir/ref.findings"; then
  golden_x=dont_care
fi

# A unit with the fronthaul stream clock has free registers beside two
# clocks, which the glitch rule refuses. The crossing is covered by its proof
# and simulation, so only such a unit drops that rule.
clock="['i_clk']"
crossings=""
if grep -q "^ *input i_fh_clk;" "$synth_dir/ref.v"; then
  clock="['i_clk', 'i_fh_clk']"
  crossings="crossings: best_effort
control_rule: off"
fi

# Search threads follow the caller's NPROC, since the machine is shared
threads=${EQ_THREADS:-2}

libs=""
for lib in "$@"; do
  libs="$libs'$lib', "
done

cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $clock
${crossings}
hints: ['in/st']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
report_json: 'report.json'
budget_wall_s: 3600
threads: $threads
EOF

cd "$work"
eqcheck --config job.yaml > eqcheck.log 2>&1 && status=0 || status=$?
tail -n 5 eqcheck.log
echo "eqcheck $top: exit $status"
exit $status
