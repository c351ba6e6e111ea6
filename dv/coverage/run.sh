#!/usr/bin/env bash
# line and branch coverage of the rtl in verilator: builds the top-level testbench in both
# variants, runs the named tests of dv/top/*.tests, merges their coverage and prints the line
# coverage of rtl/*.sv from verilator_coverage --annotate.
#
# usage: dv/coverage/run.sh [TEST_OR_PATTERN ...]
#   with no names it runs basic, pairing, ecc and power on both variants and four filter tests.
#   OUT (build/coverage), JOBS (nproc), TIMEOUT (default seconds a test, 1800)
# exits non-zero if a build fails or a test fails or cannot run.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
default_timeout=${TIMEOUT:-1800}
tests_files=(dv/top/*.tests)
variants=(front companion)

if [ $# -eq 0 ]; then
  set -- top_front_basic top_comp_basic top_front_pairing top_comp_pairing \
    top_front_ecc top_comp_ecc top_front_power top_comp_power \
    top_front_tnr_multi_natural top_front_tnr_read_error_last top_front_tnr_write_error \
    top_front_tnr_bad_mid_row
fi

# pure functions stay out of line and every test is a function of its own, which keeps the c++
# small enough to compile in minutes; -O1 for the same reason
verilate() {
  local variant=$1
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb -f "dv/top/$variant.f" --Mdir "$out/$variant" \
    --coverage-line -fno-inline-funcs-eager \
    --output-split 20000 --output-split-cfuncs 2000 \
    -j "$(((jobs + 1) / 2))" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1"
}

# the tests to run, as lines of top.tests
declare -a lines=()
declare -A chosen=()
status=0
missing=0
for pattern in "$@"; do
  found=0
  while read -r name rest; do
    # shellcheck disable=SC2053
    if [[ $name == $pattern ]]; then
      found=1
      if [ -z "${chosen[$name]:-}" ]; then
        chosen[$name]=1
        lines+=("$name $rest")
      fi
    fi
  done < <(sed 's/#.*//' "${tests_files[@]}" | awk 'NF >= 3')
  if [ $found -eq 0 ]; then
    echo "FAIL $pattern (no test of this name in dv/top/*.tests)"
    missing=$((missing + 1))
    status=1
  fi
done

mkdir -p "$out"
rm -rf "$out/runs" "$out/annotated" "$out/merged.dat" "$out/rtl.dat"
mkdir -p "$out/runs"

echo "== build"
# the two variants build side by side, each with half of the jobs
declare -A built=()
for variant in "${variants[@]}"; do
  rm -rf "${out:?}/$variant"
  (
    start=$SECONDS
    if verilate "$variant" > "$out/build_$variant.log" 2>&1 && [ -x "$out/$variant/Vtb" ]; then
      echo "PASS build $variant $((SECONDS - start))s" > "$out/build_$variant.result"
    else
      echo "FAIL build $variant $((SECONDS - start))s (log $out/build_$variant.log)" > "$out/build_$variant.result"
    fi
  ) &
done
wait
for variant in "${variants[@]}"; do
  cat "$out/build_$variant.result"
  if grep -q '^PASS' "$out/build_$variant.result"; then
    built[$variant]=1
  else
    grep -E '^%Error' "$out/build_$variant.log" | head -n 10 | sed 's/^/    /' || true
    status=1
  fi
done

# one test: NAME VARIANT SEED TIMEOUT PLUSARGS...; writes runs/NAME.result
run_one() {
  local name=$1 variant=$2 seed=$3 limit=$4
  shift 4
  local log=$out/runs/$name.log start=$SECONDS code=0 reason
  timeout "$limit" "$out/$variant/Vtb" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$out/runs/$name.dat" "$@" > "$log" 2>&1 || code=$?
  if [ $code -eq 0 ] && grep -q '^TEST PASSED *$' "$log"; then
    echo "PASS $name $((SECONDS - start))s ($variant, seed $seed, $*)" > "$out/runs/$name.result"
  else
    reason="exit $code"
    [ $code -eq 124 ] && reason="time-out after ${limit}s"
    [ $code -eq 0 ] && reason="no 'TEST PASSED' line"
    {
      echo "FAIL $name $((SECONDS - start))s ($reason) log $log"
      grep -E 'ERROR|Error|Assertion' "$log" | head -n 5 | sed 's/^/    /' || true
    } > "$out/runs/$name.result"
  fi
}

echo "== test"
declare -a ran=()
for line in "${lines[@]}"; do
  read -r -a words <<< "$line"
  name=${words[0]} top=${words[1]} filelist=${words[2]}
  variant=$(basename "$filelist" .f)
  seed=1 limit=$default_timeout plusargs=() problem=""
  for word in "${words[@]:3}"; do
    case $word in
      +*) plusargs+=("$word") ;;
      seed=*) seed=${word#seed=} ;;
      timeout=*) limit=${word#timeout=} ;;
      random_init=*) problem="random_init is an option of the simulator with no verilator equivalent here" ;;
      *) problem="cannot parse '$word'" ;;
    esac
  done
  [ "$top" != tb ] && problem="top $top is not the top-level testbench"
  [ -z "$problem" ] && [ -z "${built[$variant]:-}" ] && problem="no build of the $variant variant"
  if [ -n "$problem" ]; then
    echo "FAIL $name (not run: $problem)" > "$out/runs/$name.result"
  else
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
    run_one "$name" "$variant" "$seed" "$limit" "${plusargs[@]}" &
  fi
  ran+=("$name")
done
wait
for name in "${ran[@]}"; do
  cat "$out/runs/$name.result"
  grep -q '^PASS' "$out/runs/$name.result" || status=1
done
passed=$(cat "$out"/runs/*.result 2> /dev/null | grep -c '^PASS' || true)
echo "$passed passed, $((${#ran[@]} - passed + missing)) failed"

echo "== coverage"
shopt -s nullglob
data=("$out"/runs/*.dat)
if [ ${#data[@]} -eq 0 ]; then
  echo "no coverage data was written"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}"
echo "merged ${#data[@]} runs: $(cd "$out/runs" && echo *.dat)"

# the points of rtl/*.sv alone, annotated against the sources
{
  head -n 1 "$out/merged.dat"
  grep -a "^C '"$'\x01'"f"$'\x02'"rtl/" "$out/merged.dat" || true
} > "$out/rtl.dat"
verilator_coverage --annotate "$out/annotated" --annotate-all --annotate-min 1 "$out/rtl.dat" \
  > "$out/annotate.log" 2>&1 || { cat "$out/annotate.log"; exit 1; }
summary() {
  awk -v kind="$1" '$1 == kind && $2 == ":" { sub(/^[^:]*: */, ""); gsub(/ +\)/, ")"); gsub(/\( +/, "("); gsub(/\/ +/, "/"); print }' \
    "$out/annotate.log"
}
line=$(summary line)
branch=$(summary branch)
if [ -z "$line" ]; then
  echo "no rtl line coverage in $out/annotate.log"
  exit 1
fi
echo "rtl line coverage: $line"
echo "rtl branch coverage: $branch"
grep 'lines with all attached points covered' "$out/annotate.log" | sed 's/^ */rtl source /'
echo "annotated sources in $out/annotated"

exit $status
