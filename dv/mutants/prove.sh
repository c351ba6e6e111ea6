#!/usr/bin/env bash
# dv/mutants/prove.sh ID
# Proves a surviving mutant equivalent to the design with eqy and dv/mutants/eqy/ID.eqy, or with
# SymbiYosys and dv/mutants/eqy/ID.sby. The configuration reads the design from gold/rtl and the
# mutated copy from gate/rtl.
# for sby the module of the mutated file is renamed NAME_gate in the gate copy, so that a miter
# holds both, and its concurrent assertions are removed from both copies, as the formal front end
# does not read them.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
id=${1:?usage: prove.sh ID}
config=$root/dv/mutants/eqy/$id.eqy
folder=build/mutants/proof/$id

[[ -f $config ]] || config=$root/dv/mutants/eqy/$id.sby
[[ -f $config ]] || { echo "$id has no proof configuration"; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n $row ]] || { echo "$id is not in the table"; exit 1; }
IFS=$'\x1f' read -r _ _ file line old new _ <<< "${row//$'\t'/$'\x1f'}"

rm -rf "$folder"
mkdir -p "$folder/gold" "$folder/gate"
cp -r rtl "$folder/gold/"
cp -r rtl "$folder/gate/"
python3 dv/mutants/mutate.py patch "$folder/gate/$file" "$line" "$old" "$new"

# abc can hang under a long TMPDIR
cd "$folder"
if [[ $config == *.eqy ]]; then
  if TMPDIR=/tmp eqy -f -j "${JOBS:-2}" -d run "$config" > eqy.log 2>&1 && grep -q 'DONE (PASS, rc=0)' eqy.log; then
    echo "$id proved equivalent"
  else
    echo "$id not proved (log $folder/eqy.log)"
    exit 1
  fi
  exit 0
fi

module=$(basename "$file" .sv)
sed -i -E "s/^module $module\b/module ${module}_gate/" "gate/$file"
python3 - "gold/$file" "gate/$file" <<'PY'
import re
import sys

for path in sys.argv[1:]:
    with open(path) as source:
        text = source.read()
    text = re.sub(r'^[ \t]*(\w+[ \t]*:[ \t]*\n)?[ \t]*assert property\b[^;]*;[ \t]*\n', '', text,
                  flags=re.M)
    with open(path, 'w') as source:
        source.write(text)
PY

# every task must pass; an undecided task fails
tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$config")
dirs=run
[[ -z $tasks ]] || dirs=$(printf 'run_%s\n' $tasks)
proved=1
TMPDIR=/tmp sby -f -j "${JOBS:-2}" --prefix run "$config" > sby.log 2>&1 || proved=0
for dir in $dirs; do
  [[ $(cut -d' ' -f1 "$dir/status" 2>/dev/null) == PASS ]] || proved=0
done
if ((proved)); then
  echo "$id proved equivalent"
else
  echo "$id not proved (log $folder/sby.log)"
  exit 1
fi
