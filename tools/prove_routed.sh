#!/usr/bin/env bash
# Routed unit equivalence
set -euo pipefail

platform=$1
pnr_dir=$(realpath "$2")
file_list=$3
top=$4
units=$5
unboxed=$6
shift 6
lib_dir=$platform/lib/NLDM
macro_libs="$lib_dir/fakeram7_2048x39.lib $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_128x64.lib"
failed=0

# Take the cell and macro libraries for the job
libs=""
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_2*.lib.gz \
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $macro_libs; do
  libs="$libs${libs:+, }'$lib'"
done

for unit in "$@"; do
  work=$pnr_dir/proof/$unit
  routed=$pnr_dir/flow/$unit/results/asap7/lv_$unit/base/6_final.v
  if [[ ! -f $routed || ! -f $pnr_dir/units/$top.v ]]; then
    echo "equivalence: lv_$unit: missing $routed or the split top level"
    failed=1
    continue
  fi

  # Gather the inputs one folder below the job, as eqcheck refuses inputs
  # beside its job and paths through symbolic links
  rm -rf "$work"
  mkdir -p "$work/in"
  cp -al "$pnr_dir/synth/stages" "$work/in/stages"
  # Take a unit that holds the routed one (the detector around its CORDIC)
  # from the synthesis rather than boxing it, so that the proof reaches it,
  # and likewise a unit that gets a type parameter, which a box cannot take
  parents=()
  parent_netlists=()
  for other in $units; do
    if [[ $other != "$unit" ]] && { [[ " $unboxed " == *" $other "* ]] ||
      grep -q "^ *lv_$unit " "$pnr_dir/units/lv_$other.v"; }; then
      parents+=("$other")
      parent_netlists+=("$pnr_dir/units/lv_$other.v")
    fi
  done
  cat "$pnr_dir/units/$top.v" "${parent_netlists[@]}" "$routed" > "$work/in/${top}_net.v"

  # Write the reference of the top from the RTL with the other units as boxes
  echo "equivalence: lv_$unit: writing the reference with the other units boxed"
  boxes=()
  for other in $units; do
    if [[ $other != "$unit" && " ${parents[*]} " != *" $other "* ]]; then
      boxes+=(--blackbox "lv_$other")
    fi
  done
  gatesyn ref --top "$top" $(for lib in $macro_libs; do echo --lib "$lib"; done) "${boxes[@]}" \
    -o "$work/in/${top}_ref.v" --findings "$work/in/${top}_ref.found" -f "$file_list" \
    > "$work/reference.log" 2>&1 || {
    echo "equivalence: lv_$unit: the reference was not written, see $work/reference.log"
    failed=1
    continue
  }

  cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/${top}_ref.v', 'in/${top}_ref.v.boxes']
  - ['in/${top}_net.v', 'in/${top}_ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQ_THREADS:-4}
budget_wall_s: ${EQ_WALL_S:-1800}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

  # Prove, and pass on exit 0 alone
  echo "equivalence: lv_$unit: proving the routed unit inside $top"
  set +e
  (cd "$work" && eqcheck --config job.yaml > run.log 2>&1)
  status=$?
  set -e
  case $status in
    0) echo "equivalence: lv_$unit: equivalent" ;;
    1) echo "equivalence: lv_$unit: NOT equivalent, see $work/run.log" ;;
    2) echo "equivalence: lv_$unit: no answer within the budget, see $work/run.log" ;;
    *) echo "equivalence: lv_$unit: the check did not run (exit $status), see $work/run.log" ;;
  esac
  if [[ $status -ne 0 ]]; then
    failed=1
  fi
done
exit $failed
