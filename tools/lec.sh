#!/usr/bin/env bash
# usage: tools/lec.sh TOP FILELIST NETLIST STAGES SOURCE_NETLIST WORK THREADS BUDGET LIBRARY...
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
source_netlist=$5
work=$6
threads=$7
budget=$8
shift 8
libraries=("$@")
gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
golden_x=${GOLDEN_X:-dont_care}
template=$(dirname "$0")/lec_job.yaml

test -f "$netlist" || { echo "netlist $netlist is missing"; exit 1; }
test -f "$file_list" || { echo "file list $file_list is missing"; exit 1; }

# inputs one folder below the working folder, as real files, because eqcheck refuses links and
# inputs in its own folder
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"

# reference
library_options=()
for library in "${libraries[@]}"; do
  library_options+=(--lib "$library")
done
"$gatesyn" ref --top "$top" "${library_options[@]}" --threads "$threads" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$file_list"
echo "findings of the reference other than names:"
grep -v -E '^(wire|memory|module|file) ' "$work/in/findings.txt" | sed 's/^/  /' || true

# stages of the synthesis, which only guide the search
hints=""
if test -d "$stages"; then
  cp -rl "$stages" "$work/in/stages" 2> /dev/null || cp -r "$stages" "$work/in/stages"
  hints="'in/stages'"
  stage_netlist=$(dirname "$stages")/$top.v
  if test -f "$source_netlist" && ! cmp -s "$source_netlist" "$stage_netlist"; then
    echo "note: the stages come from another synthesis than $source_netlist, so they guide the search less"
  fi
else
  echo "note: no stages in $stages, so the search runs without hints"
fi

# job
library_list=$(printf "'%s', " "${libraries[@]}")
sed -e "s|@TOP@|$top|" -e "s|@LIBS@|${library_list%, }|" -e "s|@HINTS@|$hints|" \
  -e "s|@GOLDEN_X@|$golden_x|" -e "s|@THREADS@|$threads|" -e "s|@BUDGET@|$budget|" "$template" > "$work/job.yaml"

cd "$work"
start=$SECONDS
code=0
"$eqcheck" --config job.yaml || code=$?
echo "eqcheck exit $code after $((SECONDS - start)) s on $netlist"
grep -h -i 'verdict' eqcheck.log | tail -n 1 || true
exit "$code"
