#!/usr/bin/env bash
# dv/mutants/prove.sh ID
# Proves a surviving mutant equivalent to the design with eqy and dv/mutants/eqy/ID.eqy. The
# configuration reads the design from gold/rtl and the mutated copy from gate/rtl.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
id=${1:?usage: prove.sh ID}
config=$root/dv/mutants/eqy/$id.eqy
folder=build/mutants/proof/$id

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
if TMPDIR=/tmp eqy -f -j "${JOBS:-2}" -d run "$config" > eqy.log 2>&1 && grep -q 'DONE (PASS, rc=0)' eqy.log; then
  echo "$id proved equivalent"
else
  echo "$id not proved (log $folder/eqy.log)"
  exit 1
fi
