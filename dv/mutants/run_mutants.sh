#!/usr/bin/env bash
# applies each enabled mutant to a copy of the tree and runs its test; a survivor fails the run
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
enabled=dv/mutants/enabled.txt
waived=dv/mutants/waived.txt
out=build/mutants
jobs=${JOBS:-$(nproc)}
rm -rf "$out"
mkdir -p "$out"

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  mkdir -p "$copy"
  cp -r rtl dv lint "$copy"/
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    echo "$id GONE $test"
    return
  fi
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"
  local verdict
  (cd "$copy" && JOBS=2 OPT=-O0 TEST_TIMEOUT=900 TESTS="$root/$out/$id.list" ONLY="$test" \
     bash dv/run_tests.sh >"$root/$out/$id.log" 2>&1) && verdict=SURVIVED || verdict=KILLED
  if grep -q "^BUILD FAIL" "$out/$id.log"; then
    verdict=NO_BUILD
  fi
  echo "$id $verdict $test"
}
export -f run_mutant
export out root

# every named test must pass on the unchanged tree first, or no kill means anything
baseline_ok=1
for test in $(grep -v '^\s*#' "$enabled" | awk 'NF{print $1}'); do
  grep -E "^$test\s" dv/mutants/tests.txt >"$out/baseline_$test.list" || true
  if TESTS="$root/$out/baseline_$test.list" ONLY="$test" OPT=-O0 bash dv/run_tests.sh \
       >"$out/baseline_$test.log" 2>&1; then
    echo "baseline $test PASS"
  else
    echo "baseline $test FAIL (see $out/baseline_$test.log)"
    baseline_ok=0
  fi
done
[ "$baseline_ok" -eq 1 ] || exit 1

# one test list per mutant: the top-level test's own line, or none for a unit bench
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file line kind old new test; do
  grep -qx "$test" <(grep -v '^\s*#' "$enabled" | awk 'NF{print $1}') || continue
  grep -E "^$test\s" dv/mutants/tests.txt >"$out/$id.list" || true
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$((jobs / 2 > 0 ? jobs / 2 : 1))" bash -c 'run_mutant "$@"' _ | sort | tee "$out/results.txt"

total=$(wc -l <"$out/results.txt")
killed=$(grep -c ' KILLED ' "$out/results.txt" || true)
survivors=$(awk '$2 == "SURVIVED" {print $1}' "$out/results.txt" | grep -vxFf <(awk 'NF{print $1}' "$waived" 2>/dev/null) || true)
echo "mutants: $total run, $killed killed, survivors not waived: ${survivors:-none}"
[ "$total" -gt 0 ] || { echo "no mutant ran"; exit 1; }
[ -z "$survivors" ]
