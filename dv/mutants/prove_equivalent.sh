#!/usr/bin/env bash
# proves with eqy that a mutant row leaves its module equivalent to the original; fails on
# anything but a proof of every partition
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
export TMPDIR=/tmp

# signals that the mutation changes and that only the proof may see as state
declare -A unmatched=(
  [M11]="hash_wait"
)
declare -A grouped=(
  [M11]="tuple_cfg access_req status_o rsp_o append_record entry_count command"
)

ids=${*:-${!unmatched[*]}}
failed=0
for id in $ids; do
  [ -n "${unmatched[$id]:-}" ] || { echo "$id: no proof set up"; failed=1; continue; }
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$id: not in the table"; failed=1; continue; }
  IFS=$'\t' read -r _ file line _ old new _ <<<"$row"
  out=$root/build/equivalence/$id
  rm -rf "$out"
  mkdir -p "$out"

  # the drawn line, found by its text when edits above it or a split moved it
  target=$line
  if [ "$(sed -n "${line}p" "$file" | sed -E 's/^\s+//')" != "$old" ]; then
    target=$(awk -v old="$old" '{text = $0; sub(/^[ \t]+/, "", text)} text == old {print NR}' "$file")
    if [ "$(echo "$target" | grep -c .)" -ne 1 ]; then
      hits=$(find rtl -name '*.sv' -print0 | xargs -0 awk -v old="$old" \
        '{text = $0; sub(/^[ \t]+/, "", text)} text == old {print FILENAME, FNR}')
      if [ "$(echo "$hits" | grep -c .)" -ne 1 ]; then
        echo "$id: drawn line not found exactly once"
        failed=1
        continue
      fi
      file=${hits% *}
      target=${hits##* }
    fi
  fi
  cp "$file" "$out/gate.sv"
  indent=$(sed -n "${target}p" "$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" LINE="$target" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_LINE}\n" }' \
    "$out/gate.sv"

  # the module of that file against its own copy, every other module a black box
  module=$(awk '/^module /{print $2; exit}' "$file")
  sources=$(grep -E '^rtl/.*\.sv$' rtl/cza_acl.f | sed "s|^|$root/|" | tr '\n' ' ')
  gate_sources=${sources/$root\/$file/$out/gate.sv}
  others=$(grep -h '^module ' $(grep -E '^rtl/.*\.sv$' rtl/cza_acl.f) | awk '{print $2}' \
    | grep -vx "$module" | sed 's/$/$*/' | tr '\n' ' ')
  {
    echo "[gold]"
    echo "read_slang -D SYNTHESIS --best-effort-hierarchy $sources --top $module"
    echo "blackbox $others"
    echo "prep -top $module"
    echo
    echo "[gate]"
    echo "read_slang -D SYNTHESIS --best-effort-hierarchy $gate_sources --top $module"
    echo "blackbox $others"
    echo "prep -top $module"
    echo
    echo "[match $module]"
    for signal in ${unmatched[$id]}; do
      echo "gold-nomatch $signal"
      echo "gate-nomatch $signal"
    done
    echo
    # one partition per wide signal, because a partition per bit repeats the same large cone
    echo "[collect $module]"
    for signal in ${grouped[$id]}; do
      echo "group $signal*"
    done
    echo
    echo "[strategy shallow]"
    echo "use sat"
    echo "depth 2"
    echo
    echo "[strategy deep]"
    echo "use sat"
    echo "depth 10"
  } >"$out/proof.eqy"

  if ! diff -q "$file" "$out/gate.sv" >/dev/null; then
    (cd "$out" && eqy -f -j "${JOBS:-2}" proof.eqy >eqy.log 2>&1) || true
  else
    echo "$id: mutation changed nothing in $file" >"$out/eqy.log"
  fi
  if grep -q "DONE (PASS" "$out/eqy.log"; then
    echo "$id EQUIVALENT $module (build/equivalence/$id/eqy.log)"
  else
    echo "$id NOT PROVEN $module (build/equivalence/$id/eqy.log)"
    failed=1
  fi
done
exit "$failed"
