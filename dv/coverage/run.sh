#!/usr/bin/env bash
# dv/coverage/run.sh [TEST_OR_PATTERN ...], with OUT (build/coverage), JOBS and TIMEOUT (s a test)
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
out=${OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
default_timeout=${TIMEOUT:-1800}
results=$out/results.txt
TIMEFORMAT='%R %U %S'

mkdir -p "$out"
: > "$results"
if [ -f "$out/times.txt" ]; then
  mv "$out/times.txt" "$out/times.last"
fi
rm -rf "$out/runs" "$out/merged.dat" "$out/rtl.dat" "$out/annotated"
mkdir -p "$out/runs"

# a verdict line, echoed and kept as VERDICT NAME
record() {
  local verdict name
  read -r verdict name _ <<< "$1"
  echo "$1"
  echo "$verdict $name" >> "$results"
}

# NAME LOG COMMAND...: runs COMMAND into LOG and appends "NAME WALL USER SYSTEM" to times.txt
timed() {
  local step=$1 log=$2 figures status=0
  shift 2
  figures=$({ time "$@" > "$log" 2>&1; } 2>&1) || status=$?
  echo "$step ${figures##*$'\n'}" >> "$out/times.txt"
  return $status
}

# known failures of the coverage runs: "test NAME reason" or "cover POINT reason"
declare -A known=()
while read -r kind name reason; do
  known[$kind:$name]=$reason
done < <(sed 's/#.*//' dv/coverage/known_failures.txt | awk 'NF >= 3')

# the coverage set
declare -a patterns=()
if [ $# -gt 0 ]; then
  patterns=("$@")
else
  while read -r pattern _; do
    patterns+=("$pattern")
  done < <(sed 's/#.*//' dv/coverage/tests.txt | awk 'NF')
fi
if [ ${#patterns[@]} -eq 0 ]; then
  record "FAIL coverage-set (no test named)"
fi

declare -a lines=()
declare -A chosen=()
for pattern in "${patterns[@]}"; do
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
  done < <(sed 's/#.*//' dv/top/*.tests | awk 'NF >= 3')
  if [ $found -eq 0 ]; then
    record "FAIL $pattern (no test of this name in dv/top/*.tests)"
  fi
done

# only the variants that the chosen tests run on are built
declare -a variants=()
for variant in front companion; do
  for line in "${lines[@]}"; do
    read -r _ _ filelist _ <<< "$line"
    if [ "$filelist" = "dv/top/$variant.f" ]; then
      variants+=("$variant")
      break
    fi
  done
done

# Gate optimization is switched off because on this design with line coverage it took ten minutes
# of the verilation, against half a minute for everything else. The testbench is left out of the
# line points by coverage.vlt, and the C++ is compiled at -O0: a run costs less than the
# compile it would save.
verilate() {
  verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module tb dv/coverage/coverage.vlt -f "dv/top/$1.f" --Mdir "$out/$1" \
    --coverage-line --coverage-user -fno-gate -fno-inline-funcs-eager \
    --output-split 20000 --output-split-cfuncs 2000
}

echo "== build"
start=$SECONDS
declare -A built=()
declare -a verilated=()
for variant in "${variants[@]}"; do
  rm -rf "${out:?}/$variant"
  timed "verilate-$variant" "$out/verilate_$variant.log" verilate "$variant" &
done
wait || true
for variant in "${variants[@]}"; do
  if [ -f "$out/$variant/Vtb.mk" ]; then
    verilated+=("$variant")
  else
    record "FAIL build-$variant (verilation, log $out/verilate_$variant.log)"
    grep -E '^%Error' "$out/verilate_$variant.log" | head -n 5 | sed 's/^/    /' || true
  fi
done

# both compiles draw on one pool of jobs
if [ ${#verilated[@]} -gt 0 ]; then
  {
    echo "SHELL := /bin/bash"
    echo "all: ${verilated[*]}"
    for variant in "${verilated[@]}"; do
      build="\$(MAKE) -C $out/$variant -f Vtb.mk OPT_FAST=-O0 OPT_SLOW=-O0 Vtb > $out/compile_$variant.log 2>&1"
      echo "$variant:"
      echo "	+@TIMEFORMAT='compile-$variant %R %U %S'; { time $build; } 2> $out/compile_$variant.time"
    done
    echo ".PHONY: all ${verilated[*]}"
  } > "$out/compile.mk"
  timed compile "$out/compile.log" make -k -j "$jobs" -f "$out/compile.mk" || true
  cat "$out"/compile_*.time >> "$out/times.txt" 2> /dev/null || true
fi
for variant in "${verilated[@]}"; do
  if [ -x "$out/$variant/Vtb" ]; then
    built[$variant]=1
    record "PASS build-$variant"
  else
    record "FAIL build-$variant (C++, log $out/compile_$variant.log)"
    grep -E 'error' "$out/compile_$variant.log" | head -n 5 | sed 's/^/    /' || true
  fi
done
echo "build $((SECONDS - start))s"

# NAME VARIANT SEED TIMEOUT PLUSARGS...: one test, into runs/NAME.result
run_one() {
  local name=$1 variant=$2 seed=$3 limit=$4 code=0 reason figures
  shift 4
  local log=$out/runs/$name.log
  figures=$({ time timeout "$limit" "$out/$variant/Vtb" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$out/runs/$name.dat" "$@" > "$log" 2>&1; } 2>&1) || code=$?
  figures=${figures##*$'\n'}
  echo "$name $figures" > "$out/runs/$name.time"
  if [ $code -eq 0 ] && grep -q '^TEST PASSED *$' "$log" && [ -s "$out/runs/$name.dat" ]; then
    echo "PASS $name ${figures%% *}s ($variant, seed $seed, $*)" > "$out/runs/$name.result"
  elif [ -n "${known[test:$name]:-}" ]; then
    echo "KNOWN-FAIL $name ${figures%% *}s (exit $code, log $log; ${known[test:$name]})" > "$out/runs/$name.result"
  else
    reason="exit $code"
    [ $code -eq 124 ] && reason="time-out after ${limit}s"
    [ $code -eq 0 ] && reason="no 'TEST PASSED' line"
    [ $code -eq 0 ] && grep -q '^TEST PASSED *$' "$log" && reason="no coverage file"
    {
      echo "FAIL $name ${figures%% *}s ($reason, log $log)"
      grep -E 'ERROR|Error|Assertion' "$log" | head -n 5 | sed 's/^/    /' || true
    } > "$out/runs/$name.result"
  fi
}

# Runs start longest first, by their times in the last coverage run or else by those of the
# simulator's tests beside this folder, so that a long run does not trail the stage.
declare -A hint=()
hints=$out/times.last
[ -f "$hints" ] || hints=$(dirname "$out")/test/.times
if [ -f "$hints" ]; then
  while read -r name seconds _; do
    [[ $seconds =~ ^[0-9.]+$ ]] && hint[$name]=$seconds
  done < "$hints"
fi
mapfile -t lines < <(for line in "${lines[@]}"; do
  read -r name _ <<< "$line"
  echo "${hint[$name]:-0} $line"
done | sort -s -k1,1nr | cut -d' ' -f2-)

echo "== run"
start=$SECONDS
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
      random_init=*) problem="random_init is an option of the simulator with no Verilator equivalent here" ;;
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
wait || true
for name in "${ran[@]}"; do
  result=$(cat "$out/runs/$name.result")
  record "$(head -n 1 <<< "$result")"
  tail -n +2 <<< "$result"
done
cat "$out"/runs/*.time >> "$out/times.txt" 2> /dev/null || true
echo "run $((SECONDS - start))s"

# the data of passing runs only
echo "== figures"
declare -a data=()
for name in "${ran[@]}"; do
  if grep -q '^PASS' "$out/runs/$name.result"; then
    data+=("$out/runs/$name.dat")
  fi
done
if [ ${#data[@]} -eq 0 ]; then
  record "FAIL coverage-data (no run wrote coverage)"
elif ! verilator_coverage --write "$out/merged.dat" "${data[@]}" > "$out/merge.log" 2>&1; then
  record "FAIL coverage-data (merge, log $out/merge.log)"
else
  echo "merged ${#data[@]} runs"
  python3 dv/coverage/figures.py --root . --exclusions dv/coverage/exclusions.txt \
    --known dv/coverage/known_failures.txt --out "$out" "$out/merged.dat" > "$out/figures.log" 2>&1 || true
  grep -v -E '^(PASS|FAIL|KNOWN-FAIL) ' "$out/figures.log" || true
  if ! grep -q -E '^(PASS|FAIL) ' "$out/figures.log"; then
    record "FAIL coverage-data (no verdict, log $out/figures.log)"
  fi
  while read -r verdict; do
    record "$verdict"
  done < <(grep -E '^(PASS|FAIL|KNOWN-FAIL) ' "$out/figures.log")
fi

echo "times, s (wall user system):"
sed 's/^/  /' "$out/times.txt"
awk '$1 == "PASS" { passed++ } $1 == "FAIL" { failed++ } $1 == "KNOWN-FAIL" { known = known (known ? ", " : "") $2 }
  END { if (known) print "known failures: " known
        printf "%d passed, %d failed\n", passed, failed; exit failed > 0 }' "$results"
