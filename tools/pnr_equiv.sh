#!/bin/sh
# Usage: pnr_equiv.sh SYNTH_DIR NETLIST WORK_DIR THREADS WALL_SECONDS LIBERTY...
set -eu

synth_dir=$1
netlist=$2
work=$3
threads=$4
wall=$5
shift 5

# eqcheck refuses inputs in its working folder and paths through links, so
# every input is a plain copy one folder below it.
rm -rf "$work"
mkdir -p "$work/in/lib"
cp "$synth_dir/ref.v" "$synth_dir/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/routed.v"
cp -r "$synth_dir/stages" "$work/in/stages"
libs=""
for lib in "$@"; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$work/in/lib/$name" ;;
    *) cp "$lib" "$work/in/lib/$name" ;;
  esac
  libs="$libs${libs:+, }'in/lib/$name'"
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: 'shp_prcm_top'
verilog_design2_top: 'shp_prcm_top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: [ref_clk_i, sys_clk_i, ro_clk_i, 'pll_clk_i[0]', 'pll_clk_i[1]', 'pll_clk_i[2]', 'pll_clk_i[3]']
control_rule: off
hints: ['in/stages']
threads: $threads
budget_wall_s: $wall
report_json: report.json
log_file: equiv.log
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
case $status in
  0) echo "equivalence: proved" ;;
  1) echo "equivalence: not equivalent" ;;
  2) echo "equivalence: no answer (undecided)" ;;
  *) echo "equivalence: refused or could not run (exit $status)" ;;
esac
exit $status
