#!/usr/bin/env bash
# dv/mutants/run.sh [ID...]
# Applies each mutant of mutants.tsv to its own copy of the tree in build/mutants/ID and runs its
# tests there. A failing test or a testbench watchdog kills the mutant. A build error or a
# wall-clock time-out gives no verdict.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
jobs=${JOBS:-$(nproc)}

[[ -f $table ]] || { echo "no mutants drawn yet"; echo "0 passed, 1 failed"; exit 1; }

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local folder=$out/$id verdict
  rm -rf "$folder"
  mkdir -p "$folder/tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$folder/tree"

  if ! python3 dv/mutants/mutate.py patch "$folder/tree/$file" "$line" "$old" "$new" > "$folder/run.log" 2>&1; then
    verdict=gone
  else
    python3 tools/run_tests.py --root "$folder/tree" --out "$folder/test" --jobs 1 ${tests//,/ } \
      > "$folder/run.log" 2>&1 || true
    if grep -q '^FAIL .*(build error)' "$folder/run.log"; then
      verdict=no-build
    elif grep -q '^FAIL .*(wall-clock time-out' "$folder/run.log"; then
      verdict=time-out
    elif grep -q -e '^FAIL .*(simulator exit' -e "^FAIL .*(no 'TEST PASSED' line)" "$folder/run.log"; then
      verdict=killed
    elif grep -q '^PASS ' "$folder/run.log"; then
      verdict=survived
    else
      verdict=no-run
    fi
  fi
  rm -rf "$folder/tree"
  echo "$verdict" > "$folder/verdict"
}

mapfile -t rows < <(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line old new tests kind <<< "$row"
  if (($#)) && [[ ! " $* " =~ " $id " ]]; then
    continue
  fi
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n || true
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$tests" &
done
wait

killed=0
other=0
printf 'id\tunit\tkind\tverdict\ttests\n' > "$out/results.tsv"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line old new tests kind <<< "$row"
  [[ -f $out/$id/verdict ]] || continue
  verdict=$(cat "$out/$id/verdict")
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$verdict" "$tests" >> "$out/results.tsv"
  echo "$id $unit $kind $verdict ($file:$line)"
  if [[ $verdict == killed ]]; then
    killed=$((killed + 1))
  else
    other=$((other + 1))
  fi
done
echo "$killed passed, $other failed"
((other == 0))
