#!/usr/bin/env bash
# proves one row of the mutant table equivalent to the unchanged design, with eqy or with a
# SymbiYosys miter of the row's unit
# usage: prove.sh ID [TREE]; TREE holds the mutated rtl/, by default a copy made here
set -euo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD
id=$1
tree=${2:-}
proofs=dv/ct/mutants/proofs
work=${PROOF_DIR:-$root/build/ct-mutants/proofs}/$id
tool=eqy
[ -f "$proofs/$id.sby" ] && tool=sby
config=$proofs/$id.$tool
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
gate=$tree
if [ "$tool" = eqy ]; then
  for side in gold gate; do
    source=$root
    [ "$side" = gold ] || source=$tree
    python3 $proofs/wrap.py "$source/rtl/ct/$unit.sv" "$proofs/${id}_wrapper.sv" \
      >"$work/$side/wrapper.sv"
  done
else
  # the miter reads the packages of the unchanged tree, so the copy may differ only in the
  # unit's modules (the unit and its submodules, "# modules:" in the config), which are
  # renamed to sit beside the originals and read through @UNIT_GOLD@ and @UNIT_GATE@
  modules=$(sed -n 's/^# modules: *//p' "$config")
  modules=${modules:-$unit}
  changed=$(diff -rq "$root/rtl" "$tree/rtl" | awk '{print $2}' | sed "s|^$root/||" || true)
  for file in $changed; do
    case " $modules " in
      *" $(basename "$file" .sv) "*) ;;
      *) echo "$id NOT PROVED, the copy differs in $file, outside the unit's modules"; exit 1 ;;
    esac
  done
  [ -n "$changed" ] || { echo "$id NOT PROVED, the copy does not differ"; exit 1; }
  gate=$work/gate
  rename=""
  for module in $modules; do
    rename="$rename -e s/\\b$module\\b/${module}_mutant/g"
  done
  unit_gold=""
  unit_gate=""
  for module in $modules; do
    sed -E $rename "$tree/rtl/ct/$module.sv" >"$gate/$module.sv"
    unit_gold="$unit_gold $root/rtl/ct/$module.sv"
    unit_gate="$unit_gate $gate/$module.sv"
  done
  for side in gold gate; do
    name=$unit
    [ "$side" = gold ] || name=${unit}_mutant
    python3 $proofs/wrap.py "$root/rtl/ct/$unit.sv" "$proofs/${id}_wrapper.sv" \
      | sed "s/@UNIT@/$name/g" >"$work/$side/wrapper.sv"
  done
fi
sed -e "s|@GOLD@|$root|g" -e "s|@GATE@|$gate|g" -e "s|@WORK@|$work|g" \
  -e "s|@PROOFS@|$root/$proofs|g" -e "s|@UNIT_GOLD@|${unit_gold:-}|g" \
  -e "s|@UNIT_GATE@|${unit_gate:-}|g" "$config" >"$work/$id.$tool"

started=$(date +%s)
status=0
(cd "$work" && TMPDIR=/tmp timeout "${PROOF_TIMEOUT:-1200}" $tool -f "$id.$tool" >$tool.log 2>&1) \
  || status=$?
if [ "$tool" = eqy ]; then
  grep -E "Proved|Could not|Failed|DONE" "$work/eqy.log" | sed 's/^EQY *[0-9:]* *//' || true
else
  grep -E "summary: (engine|successful|Elapsed process|  failed)|DONE" "$work/sby.log" \
    | sed 's/^SBY *[0-9:]* *//' || true
fi
if [ "$status" -eq 0 ] && [ -f "$work/$id/PASS" ]; then
  echo "$id PROVED in $(($(date +%s) - started)) s"
else
  echo "$id NOT PROVED, $tool status $status (see $work/$tool.log)"
  exit 1
fi
