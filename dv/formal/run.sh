#!/usr/bin/env bash
# Runs every proof in dv/formal and prints one PASS or FAIL line per proof, which it also writes
# to build/formal/results.txt.
# RTL_DIR selects the sources (default rtl). The prover reads only immediate and single-expression
# assertions, so the assertion section at the end of each module is left out of its copy.
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
rtl_dir=${RTL_DIR:-$root/rtl}
build=$root/build/formal

mkdir -p "$build/rtl"
for unit in msa_pkg msa_fifo msa_clk_gate msa_stagger_order msa_stagger_slots msa_stagger_head \
    msa_refdma_track msa_refdma_walk msa_refdma_mc msa_refdma_dec msa_refdma_rd_rows msa_refdma_rd_codes msa_refdma_rd \
    msa_refdma_enc msa_refdma_wr msa_refdma; do
  if ! sed '/^  \/\/ assertions$/,/^endmodule/{/^endmodule/!d}' "$rtl_dir/$unit.sv" \
      > "$build/rtl/$unit.sv"; then
    echo "FAIL sources: $rtl_dir/$unit.sv"
    exit 1
  fi
done

proofs=(
  "order prove"
  "order cover"
  "slots prove"
  "slots cover"
  "head safety"
  "head progress"
  "head cover"
  "refdma track_safety"
  "refdma track_progress"
  "refdma track_cover"
  "refdma track_full"
  "refdma track_full_cover"
  "refdma refdma_progress"
  "refdma refdma_cover"
  "refdma comp_progress"
  "refdma comp_cover"
  "refdma comp_write"
  "refdma comp_write_cover"
  "refdma codec_trip"
  "refdma codec_cover"
)

# proofs run side by side, JOBS at a time, and report in list order
# The front end once died with a segmentation fault while it read the sources of a task that
# passes when run alone, so a task whose model build crashed is run once more and says so. A
# second crash, and every other failure, fails the task.
run_one() {
  local name=$1 task=$2 work start elapsed note=""
  work=$build/${name}_$task
  start=$(date +%s)
  sby -f -d "$work" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1
  if [ ! -f "$work/PASS" ] && grep -q 'base: finished (returncode=-11)' "$build/${name}_$task.log"; then
    mv "$build/${name}_$task.log" "$build/${name}_$task.crash.log"
    sby -f -d "$work" "$name.sby" "$task" > "$build/${name}_$task.log" 2>&1
    note=", run again after a crash of the front end, see build/formal/${name}_$task.crash.log"
  fi
  elapsed=$(($(date +%s) - start))
  if [ -f "$work/PASS" ]; then
    echo "PASS formal-${name}-$task (${elapsed} s$note)" > "$build/${name}_$task.result"
  else
    echo "FAIL formal-${name}-$task (${elapsed} s, see build/formal/${name}_$task.log)" \
      > "$build/${name}_$task.result"
  fi
}

# Proofs start longest first, so that none trails the run. The figures are wall-clock seconds of
# a two-core run of make ci, in which the proofs shared the cores with the other stages, and are
# good only for the order. A proof without one starts last.
declare -A rank=(
  ["head progress"]=1845 ["refdma refdma_progress"]=1242 ["slots prove"]=827 ["order prove"]=728
  ["refdma comp_progress"]=273 ["refdma comp_cover"]=234 ["refdma track_safety"]=205
  ["refdma comp_write_cover"]=183 ["refdma comp_write"]=155 ["refdma track_progress"]=143
  ["refdma codec_trip"]=69 ["refdma refdma_cover"]=63 ["refdma codec_cover"]=58 ["order cover"]=18
  ["refdma track_full"]=8 ["slots cover"]=7 ["head cover"]=4 ["head safety"]=3
  ["refdma track_full_cover"]=2 ["refdma track_cover"]=1
)
mapfile -t launch < <(for proof in "${proofs[@]}"; do echo "${rank[$proof]:-0} $proof"; done |
  sort -s -k1,1nr | cut -d' ' -f2-)

cd "$here"
jobs=${JOBS:-$(nproc)}
running=0
for proof in "${launch[@]}"; do
  read -r name task <<< "$proof"
  rm -f "$build/${name}_$task.result"
  run_one "$name" "$task" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
: > "$build/results.txt"
for proof in "${proofs[@]}"; do
  read -r name task <<< "$proof"
  if [ -f "$build/${name}_$task.result" ]; then
    line=$(cat "$build/${name}_$task.result")
  else
    line="FAIL formal-${name}-$task (no result)"
  fi
  echo "$line"
  echo "${line%% (*}" >> "$build/results.txt"
  case $line in
    PASS*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
