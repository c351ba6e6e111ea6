#!/usr/bin/env bash
# dv/mutants/draw.sh UNIT...
# Draws the share of one-line faults of each unit named and adds them to mutants.tsv. A unit is
# drawn once, after its unit tests pass; rows already in the table are never redrawn.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
helper="python3 dv/mutants/mutate.py"

# share of the 30 faults: unit, control lines, data lines
declare -A shares=(
  [msa_stagger]="3 2" [msa_rx]="1 2" [msa_ctrl]="2 2" [msa_lbuf]="2 1" [msa_pwl]="1 1"
  [msa_sat]="1 1" [msa_blend]="0 2" [msa_motion]="1 1" [msa_tnr]="1 1" [msa_refdma]="2 1"
  [msa_stats]="1 1"
)

# a stream of bytes fixed by its key, for shuf
random_source() {
  local key=$1 file
  file=$(mktemp)
  for count in $(seq 1 400); do
    printf '%s-%s' "$key" "$count" | sha256sum | cut -c1-64
  done > "$file"
  echo "$file"
}

unit_tests() {
  local short=${1#msa_}
  python3 tools/run_tests.py --list | grep -E "^${short}(_|$)" || true
}

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs: one-line faults planted in a copy of the RTL to measure the tests."
    echo "# They are never applied to the product tree. Drawn by dv/mutants/draw.sh, run by run.sh."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tkind\n'
  } > "$table"
fi

for unit in "$@"; do
  [[ -n ${shares[$unit]:-} ]] || { echo "$unit has no share of the mutants"; exit 1; }
  if awk -F'\t' -v unit="$unit" '$2 == unit { found = 1 } END { exit !found }' "$table"; then
    echo "$unit is already drawn"
    continue
  fi
  mapfile -t files < <(ls rtl/"$unit".sv rtl/"$unit"_*.sv 2> /dev/null || true)
  ((${#files[@]})) || { echo "$unit has no RTL"; exit 1; }
  tests=$(unit_tests "$unit" | paste -sd, -)
  [[ -n $tests ]] || { echo "$unit has no unit test"; exit 1; }
  make --no-print-directory test TESTS="${tests//,/ }" > /dev/null ||
    { echo "the unit tests of $unit ($tests) do not pass"; exit 1; }

  read -r control data <<< "${shares[$unit]}"
  candidates=$($helper candidates "${files[@]}")
  next=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
  for kind in control data; do
    count=${!kind}
    ((count)) || continue
    source=$(random_source "$unit-$kind")
    picks=$(grep -P "\t$kind\$" <<< "$candidates" | shuf -n "$count" --random-source="$source")
    rm -f "$source"
    (($(grep -c . <<< "$picks") == count)) || { echo "$unit has too few $kind lines"; exit 1; }
    while IFS=$'\t' read -r file line _; do
      id=$(printf 'M%02d' "$next")
      source=$(random_source "$id")
      operator=$($helper operators "$file" "$line" | shuf -n 1 --random-source="$source")
      rm -f "$source"
      old=$(sed -n "${line}p" "$file")
      new=$($helper apply "$file" "$line" "$operator")
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "$tests" "$kind" >> "$table"
      echo "$id $unit $file:$line $operator"
      next=$((next + 1))
    done <<< "$picks"
  done
done
