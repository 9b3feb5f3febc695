#!/usr/bin/env bash
# Routed netlist equivalence
set -euo pipefail

platform=$1
pnr_dir=$(realpath "$2")
shift 2
routed_units=" $* "
units="ingest ddc corr detect assoc fpe solve regs"
lib_dir=$platform/lib/NLDM
work=$pnr_dir/proof

# Take each unit routed where asked for, else as synthesized
sources=("$pnr_dir/units/lv_top.v")
for unit in $units; do
  if [[ $routed_units == *" $unit "* ]]; then
    sources+=("$pnr_dir/flow/$unit/results/asap7/lv_$unit/base/6_final.v")
    echo "equivalence: lv_$unit routed"
  else
    sources+=("$pnr_dir/units/lv_$unit.v")
    echo "equivalence: lv_$unit as synthesized"
  fi
done

# Check the inputs
for file in "${sources[@]}" "$pnr_dir/reference/lv_top_ref.v"; do
  if [[ ! -f $file ]]; then
    echo "equivalence: missing $file"
    exit 1
  fi
done

# Gather the inputs one folder below the working folder, as eqcheck refuses
# inputs beside its job and paths through symbolic links
echo "equivalence: gathering the reference and the netlist in $work"
rm -rf "$work"
mkdir -p "$work/in"
cp "$pnr_dir/reference/lv_top_ref.v" "$pnr_dir/reference/lv_top_ref.v.boxes" "$work/in/"
cp -al "$pnr_dir/synth/stages" "$work/in/stages"
cat "${sources[@]}" > "$work/in/lv_top_net.v"

# Write the job
libs=""
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  "$lib_dir"/fakeram7_2048x39.lib "$lib_dir"/fakeram7_64x256.lib "$lib_dir"/fakeregfile_128x64.lib; do
  libs="$libs${libs:+, }'$lib'"
done
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/lv_top_ref.v', 'in/lv_top_ref.v.boxes']
  - ['in/lv_top_net.v', 'in/lv_top_ref.v.boxes']
verilog_design1_top: 'lv_top'
verilog_design2_top: 'lv_top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQ_THREADS:-2}
budget_wall_s: ${EQ_WALL_S:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Prove, and pass on exit 0 alone
echo "equivalence: proving the netlist of lv_top equal to its RTL"
cd "$work"
set +e
eqcheck --config job.yaml > run.log 2>&1
status=$?
set -e
tail -3 run.log
case $status in
  0) echo "equivalence: equivalent" ;;
  1) echo "equivalence: NOT equivalent, see $work/run.log" ;;
  2) echo "equivalence: no answer within the budget, see $work/run.log" ;;
  *) echo "equivalence: the check did not run (exit $status), see $work/run.log" ;;
esac
exit $status
