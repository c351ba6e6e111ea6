#!/usr/bin/env bash
# dv/mutants/run.sh [ID...]
# Applies each mutant of mutants.tsv to its own copy of the tree in build/mutants/ID and runs its
# tests there. A failing test or a testbench watchdog kills the mutant. A build error or a
# wall-clock time-out gives no verdict. A survivor listed in waived.tsv passes as equivalent only
# if its proof passes in the same run, and as waived on its written reason.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waived.tsv
out=build/mutants
jobs=${JOBS:-$(nproc)}

mkdir -p "$out"
if [[ ! -f $table ]]; then
  echo "no mutants drawn yet"
  echo "FAIL mutants (no table)" > "$out/results.txt"
  echo "0 passed, 1 failed"
  exit 1
fi

# Tab is whitespace to read, so runs of tabs would merge and an empty new text (a dropped line)
# would shift the fields. Rows are split on a unit separator instead.
split_row() {
  local IFS=$'\x1f'
  read -r "$@" <<< "${row//$'\t'/$'\x1f'}"
}

declare -A listed=()
if [[ -f $waivers ]]; then
  while IFS= read -r row; do
    [[ $row =~ ^M[0-9]+$'\t' ]] || continue
    split_row id verdict reason
    listed[$id]=$verdict
  done < "$waivers"
fi

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tests=$6
  local folder=$out/$id verdict
  rm -rf "$folder"
  mkdir -p "$folder/tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$folder/tree"

  if ! python3 dv/mutants/mutate.py patch "$folder/tree/$file" "$line" "$old" "$new" > "$folder/run.log" 2>&1; then
    verdict=gone
  else
    # tests run one at a time and the first that does not pass decides
    verdict=survived
    for test in ${tests//,/ }; do
      python3 tools/run_tests.py --root "$folder/tree" --out "$folder/test" --jobs 1 "$test" \
        > "$folder/test.log" 2>&1 || true
      cat "$folder/test.log" >> "$folder/run.log"
      if grep -q '^FAIL .*(build error)' "$folder/test.log"; then
        verdict=no-build
      elif grep -q '^FAIL .*(wall-clock time-out' "$folder/test.log"; then
        verdict=time-out
      elif grep -q -e '^FAIL .*(simulator exit' -e "^FAIL .*(no 'TEST PASSED' line)" "$folder/test.log"; then
        verdict=killed
      elif ! grep -q "^PASS $test " "$folder/test.log"; then
        verdict=no-run
      fi
      [[ $verdict == survived ]] || break
    done
  fi
  rm -rf "$folder/tree" "$folder/test/.cache"

  if [[ $verdict == survived && ${listed[$id]:-} == equivalent ]]; then
    if JOBS=2 bash dv/mutants/prove.sh "$id" > "$folder/proof.log" 2>&1; then
      verdict=equivalent
    else
      verdict=survived-not-proved
    fi
  elif [[ $verdict == survived && ${listed[$id]:-} == waived ]]; then
    verdict=waived
  fi
  echo "$verdict" > "$folder/verdict"
}

selected() {
  (($# == 1)) || [[ " ${*:2} " == *" $1 "* ]]
}

mapfile -t rows < <(awk -F'\t' '$1 ~ /^M[0-9]+$/' "$table")
# The survivors of waived.tsv run every test of their list and the equivalent ones a proof as
# well, so they start first, and then the rows with the longest test lists, so that none trails
# the run.
mapfile -t launch < <(awk -F'\t' -v OFS='\t' -v listed=" ${!listed[*]} " '$1 ~ /^M[0-9]+$/ {
    print (index(listed, " " $1 " ") ? 1 : 0) "\t" gsub(/,/, ",", $7) "\t" $0 }' "$table" |
  sort -t$'\t' -k1,1nr -k2,2nr -s | cut -f3-)
for id in "$@"; do
  grep -q "^$id"$'\t' "$table" || { echo "$id is not in the table"; exit 1; }
done

for row in "${launch[@]}"; do
  split_row id unit file line old new tests kind
  selected "$id" "$@" || continue
  rm -f "$out/$id/verdict"
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n || true
  done
  run_one "$id" "$file" "$line" "$old" "$new" "$tests" &
done
wait

# summary
passed=0
failed=0
printf 'id\tunit\tkind\tverdict\ttests\n' > "$out/results.tsv"
: > "$out/results.txt"
for row in "${rows[@]}"; do
  split_row id unit file line old new tests kind
  selected "$id" "$@" || continue
  verdict=$(cat "$out/$id/verdict" 2> /dev/null || echo no-run)
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$kind" "$verdict" "$tests" >> "$out/results.tsv"
  note=""
  if [[ $verdict == killed && -n ${listed[$id]:-} ]]; then
    note=" (listed as ${listed[$id]} in waived.tsv but killed)"
  fi
  echo "$id $unit $kind $verdict ($file:$line)$note"
  case $verdict in
    killed | equivalent | waived)
      echo "PASS $id" >> "$out/results.txt"
      passed=$((passed + 1))
      ;;
    *)
      # a survivor still under study is listed in dv/known_failures.txt and does not fail the run
      if grep -q "^$id[[:space:]]" dv/known_failures.txt 2> /dev/null; then
        echo "KNOWN-FAIL $id" >> "$out/results.txt"
      else
        echo "FAIL $id" >> "$out/results.txt"
        failed=$((failed + 1))
      fi
      ;;
  esac
done
echo "$passed passed, $failed failed"
((failed == 0))
