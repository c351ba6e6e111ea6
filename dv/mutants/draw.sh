#!/usr/bin/env bash
# dv/mutants/draw.sh UNIT...
# dv/mutants/draw.sh --since REV UNIT:CONTROL:DATA...
# Draws each named unit's share of the one-line faults into mutants.tsv once its unit tests pass.
# A unit that lost rows is topped up to its share. Lines already in the table are never drawn again.
# With --since, the given numbers of rows are added from the lines changed or added since REV.
set -euo pipefail

cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
helper="python3 dv/mutants/mutate.py"
work=build/mutants/draw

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

# the intake is tested inside the stagger buffer testbench, the stage-2 units inside the merge
# unit's testbench, and the reference DMA also by the testbench of its encoder and decoder
declare -A test_prefixes=([msa_rx]=stagger [msa_motion2]=merge [msa_blend2]=merge
  [msa_refdma]="refdma|refcodec")

unit_tests() {
  local short=${test_prefixes[$1]:-${1#msa_}}
  python3 tools/run_tests.py --list | grep -E "^(${short})(_|$)" || true
}

rows_of() {
  awk -F'\t' -v unit="$1" -v kind="$2" '$1 ~ /^M[0-9]+$/ && $2 == unit && $8 == kind { n++ } END { print n + 0 }' "$table"
}

# Candidates whose text is the old text of a row in the same file are dropped, because rows are
# matched by text once their line has moved.
fresh_candidates() {
  $helper candidates "$@" | while IFS=$'\t' read -r file line kind; do
    text=$(sed -n "${line}p" "$file")
    if ! FILE=$file TEXT=$text awk -F'\t' \
      '$1 ~ /^M[0-9]+$/ && $3 == ENVIRON["FILE"] && $5 == ENVIRON["TEXT"] { found = 1 } END { exit !found }' "$table"; then
      printf '%s\t%s\t%s\n' "$file" "$line" "$kind"
    fi
  done
}

# lines of a file changed or added since the revision, one number a line
changed_lines() {
  git diff -U0 "$since" -- "$1" | awk '/^@@/ {
    split($3, range, ","); first = substr(range[1], 2) + 0
    count = (range[2] == "") ? 1 : range[2] + 0
    for (offset = 0; offset < count; offset++) print first + offset }'
}

since=""
if [[ ${1:-} == --since ]]; then
  since=$2
  shift 2
  git rev-parse --verify -q "$since^{commit}" > /dev/null || { echo "no revision $since"; exit 1; }
fi

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate test bugs: one-line faults planted in a copy of the RTL to measure the tests."
    echo "# They are never applied to the product tree. Drawn by dv/mutants/draw.sh, run by run.sh."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\tkind\n'
  } > "$table"
fi

for argument in "$@"; do
  if [[ -n $since ]]; then
    IFS=: read -r unit control data <<< "$argument"
    [[ $control =~ ^[0-9]+$ && $data =~ ^[0-9]+$ ]] || { echo "$argument is not UNIT:CONTROL:DATA"; exit 1; }
  else
    unit=$argument
    [[ -n ${shares[$unit]:-} ]] || { echo "$unit has no share of the mutants"; exit 1; }
    read -r control data <<< "${shares[$unit]}"
    control=$((control - $(rows_of "$unit" control)))
    data=$((data - $(rows_of "$unit" data)))
    if ((control <= 0 && data <= 0)); then
      echo "$unit already has its share"
      continue
    fi
  fi

  mapfile -t files < <(ls rtl/"$unit".sv rtl/"$unit"_*.sv 2> /dev/null || true)
  ((${#files[@]})) || { echo "$unit has no RTL"; exit 1; }
  tests=$(unit_tests "$unit" | paste -sd, -)
  [[ -n $tests ]] || { echo "$unit has no unit test"; exit 1; }
  rm -rf "${work:?}/$unit"
  python3 tools/run_tests.py --out "$work/$unit" --jobs "${JOBS:-$(nproc)}" ${tests//,/ } > /dev/null ||
    { echo "the unit tests of $unit ($tests) do not pass (results in $work/$unit)"; exit 1; }

  candidates=$(fresh_candidates "${files[@]}")
  if [[ -n $since ]]; then
    candidates=$(while IFS=$'\t' read -r file line kind; do
      if changed_lines "$file" | grep -qx "$line"; then printf '%s\t%s\t%s\n' "$file" "$line" "$kind"; fi
    done <<< "$candidates")
  fi

  # ids of rows that left the table stay on comment lines, so that numbering carries on past them
  next=$(awk -F'\t' '
    $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n }
    /^# left M[0-9]+:/ { n = substr($0, 9) + 0; if (n > max) max = n }
    END { print max + 1 }' "$table")
  for kind in control data; do
    count=${!kind}
    ((count > 0)) || continue

    # keyed by unit and kind, and also by the first new id where rows of the kind remain
    key="$unit-$kind"
    if [[ -n $since ]]; then
      key="$key-since-$since"
    elif (($(rows_of "$unit" "$kind"))); then
      key="$key-$(printf 'M%02d' "$next")"
    fi
    source=$(random_source "$key")
    picks=$(grep -P "\t$kind\$" <<< "$candidates" | shuf -n "$count" --random-source="$source" || true)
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
