#!/usr/bin/env bash
# proves one row of the mutant table equivalent to the unchanged design with eqy
# usage: prove.sh ID [TREE]; TREE holds the mutated rtl/, by default a copy made here
set -euo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD
id=$1
tree=${2:-}
proofs=dv/ct/mutants/proofs
work=${PROOF_DIR:-$root/build/ct-mutants/proofs}/$id
config=$proofs/$id.eqy
[ -f "$config" ] || { echo "no proof for $id"; exit 1; }
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"

# the row applied to a copy, at its drawn line or else the one line that holds its text
if [ -z "$tree" ]; then
  IFS=$'\t' read -r _ file line _ old new _ < <(awk -F'\t' -v id="$id" '$1 == id' dv/ct/mutants/mutants.tsv)
  tree=$work/tree
  mkdir -p "$tree"
  cp -r rtl "$tree"/
  hits=$(awk -v old="$old" -v line="$line" '{text = $0; sub(/^[ \t]+/, "", text)}
    text == old {n++; last = NR; if (NR == line) drawn = NR}
    END {if (drawn) print drawn; else if (n == 1) print last}' "$tree/$file")
  [ -n "$hits" ] || { echo "$id GONE"; exit 1; }
  NEW="$new" LINE="$hits" perl -i -pe \
    'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$tree/$file"
fi
tree=$(cd "$tree" && pwd)

# both sides start in reset through a wrapper made from the unit's own port list
unit=$(sed -n 's/^# unit: *//p' "$config")
for side in gold gate; do
  source=$root
  [ "$side" = gold ] || source=$tree
  python3 $proofs/wrap.py "$source/rtl/ct/$unit.sv" "$proofs/${id}_wrapper.sv" \
    >"$work/$side/wrapper.sv"
done
sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$tree|g" -e "s|@WORK@|$work|g" "$config" \
  >"$work/$id.eqy"

started=$(date +%s)
status=0
(cd "$work" && TMPDIR=/tmp timeout "${PROOF_TIMEOUT:-1200}" eqy -f "$id.eqy" >eqy.log 2>&1) || status=$?
grep -E "Proved|Could not|Failed|DONE" "$work/eqy.log" | sed 's/^EQY *[0-9:]* *//' || true
if [ "$status" -eq 0 ] && [ -f "$work/$id/PASS" ]; then
  echo "$id PROVED in $(($(date +%s) - started)) s"
else
  echo "$id NOT PROVED, eqy status $status (see $work/eqy.log)"
  exit 1
fi
