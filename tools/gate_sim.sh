#!/usr/bin/env bash
# usage: tools/gate_sim.sh NETLIST FILELIST TB_TOP WORK TIMEOUT [TEST]
set -euo pipefail

netlist=$1
file_list=$2
tb_top=$3
work=$4
time_limit=$5
test_name=${6:-}
poppy=${POPPY:-poppy}
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell

test -f "$netlist" || { echo "netlist $netlist is missing"; exit 1; }
test -f "$file_list" || { echo "file list $file_list is missing"; exit 1; }

cell_models=()
for model in "$cells"/asap7sc7p5t_*_RVT_*.v "$cells"/empty.v; do
  test -f "$model" || { echo "cell model $model is missing"; exit 1; }
  cell_models+=(-v "$model")
done

# seed and plusargs of the test line
seed=1
plusargs=()
if test -n "$test_name"; then
  line=$(find dv -name '*.tests' -exec cat {} + | sed 's/#.*//' | awk -v name="$test_name" '$1 == name')
  test -n "$line" || { echo "test $test_name is not listed in dv/**/*.tests"; exit 1; }
  for word in $line; do
    case $word in
      seed=*) seed=${word#seed=} ;;
      +*) plusargs+=("$word") ;;
    esac
  done
fi

rm -rf "$work"
mkdir -p "$work"
command=("$poppy" sim -f "$file_list" "${cell_models[@]}" "$netlist" -nospecify --top "$tb_top" \
  --seed "$seed" --threads 1 --status "$work/status.txt" --status-ended "${plusargs[@]}")
echo "${command[*]}" > "$work/command.sh"

start=$SECONDS
code=0
timeout --kill-after=10 "$time_limit" "${command[@]}" > "$work/sim.log" 2>&1 || code=$?
elapsed=$((SECONDS - start))
grep -h -E '^(TEST |checks |.*variant: )|Error|error:' "$work/sim.log" | head -n 20 || true
echo "status: $(cat "$work/status.txt" 2> /dev/null | tr '\n' ' ')"
echo "exit $code after $elapsed s"
test "$code" -eq 0 || exit 1
grep -q '^TEST PASSED$' "$work/sim.log" || { echo "no 'TEST PASSED' line"; exit 1; }
