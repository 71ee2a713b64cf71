#!/bin/bash
# usage: pnr_equiv.sh FOLDER TOP PARAMETERS NETLIST STAGES
# with SYN_STUBS, SYN_FILE_LISTS, SYN_CELL_LIBS, SYN_MACRO_LIBS, EQUIV_BUDGET_S
# and EQUIV_THREADS in the environment
set -u
folder=$1
top=$2
parameters=$3

rm -rf "$folder"
mkdir -p "$folder/in"
if [ ! -f "$4" ] || [ ! -d "$5" ]; then
  echo "no netlist $4 or stage files $5"
  echo "missing" > "$folder/exit_code"
  exit 1
fi
netlist=$(realpath "$4")
stages=$(realpath "$5")
cd "$(realpath "$folder")" || exit 5

# eqcheck refuses inputs in its own folder and paths through links, so the
# netlist and stage files are copied one folder below
cp "$netlist" in/net.v
cp -r "$stages" in/stages

lists=()
for list in $SYN_FILE_LISTS; do
  lists+=(-F "$list")
done
overrides=()
for parameter in $parameters; do
  overrides+=(-G "$parameter")
done
libs=()
for lib in $SYN_CELL_LIBS $SYN_MACRO_LIBS; do
  libs+=(--lib "$lib")
done

gatesyn ref --top "$top" "${overrides[@]}" --empty-blackboxes "${libs[@]}" \
  --findings in/findings.txt -o in/ref.v "$SYN_STUBS" "${lists[@]}" > ref.log 2>&1
status=$?
if [ $status -ne 0 ]; then
  tail -n 20 ref.log
  echo "$status" > exit_code
  exit 1
fi

quote() { printf "'%s'" "$1"; }
liberty=""
for lib in $SYN_CELL_LIBS $SYN_MACRO_LIBS; do
  liberty="$liberty${liberty:+, }$(quote "$lib")"
done

cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$liberty]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $EQUIV_THREADS
budget_wall_s: $EQUIV_BUDGET_S
report_json: report.json
log_file: log.txt
JOB

start=$(date +%s)
eqcheck --config job.yaml > run.log 2>&1
status=$?
echo "$status" > exit_code
echo $(( $(date +%s) - start )) > seconds
tail -n 5 run.log
exit $status
