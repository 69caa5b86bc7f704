#!/usr/bin/env bash
# builds the bank testbench for each row count of the list and runs its tests
set -euo pipefail
cd "$(dirname "$0")/../../../.."

list=${TESTS:-dv/ct/unit/bank/tests.txt}
out=${OUT_DIR:-build/ct-unit-bank}
jobs=${JOBS:-2}
timeout_seconds=${TEST_TIMEOUT:-900}
only=${ONLY:-}
seed=${SEED:-9e3779b97f4a7c15}
mkdir -p "$out"
rm -rf "$out/results"
mkdir -p "$out/results"

# the bank is looked up in rtl/ct by module name; BANK_RTL names another file for it
extra=()
[ -z "${BANK_RTL:-}" ] || extra+=("$BANK_RTL")
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique
        --x-initial unique -CFLAGS "${OPT:--O0}" -j 2)

build() {
  local rows=$1 log=$out/rows$1.build.log
  rm -rf "${out:?}/rows$rows"
  verilator "${vflags[@]}" --Mdir "$out/rows$rows" -o sim -f dv/ct/unit/bank/files.f \
    "${extra[@]}" -GROWS="$rows" >"$log" 2>&1 || { echo "BUILD FAIL rows $rows (see $log)"; return 1; }
}

run() {
  local index=$1 name=$2 rows=$3 status=0 started=$SECONDS
  local log=$out/${name}_rows$rows.log sim=$out/rows$rows/sim
  if [ ! -x "$sim" ]; then
    echo "FAIL $name rows $rows not built" >"$out/results/$index.txt"
    return
  fi
  timeout "$timeout_seconds" "$sim" +TEST="$name" +SEED="$seed" +verilator+rand+reset+2 \
    +verilator+seed+1 >"$log" 2>&1 || status=$?
  {
    if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log" && ! grep -q "^TEST FAIL\|^%Error" "$log"; then
      echo "PASS $name rows $rows $((SECONDS - started)) s"
    elif [ "$status" -eq 124 ]; then
      echo "FAIL $name rows $rows wall-clock time-out"
    elif ! grep -q "^TEST \(PASS\|FAIL\)" "$log"; then
      echo "FAIL $name rows $rows no verdict, exit status $status"
    else
      echo "FAIL $name rows $rows $((SECONDS - started)) s"
    fi
    grep "^FIGURE\|^ERROR\|^TEST FAIL\|^%Error" "$log" | head -n 12 | sed "s/^/  /" || true
  } >"$out/results/$index.txt"
}

lines=()
declare -A row_counts=()
while read -r name rows; do
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  lines+=("$name $rows")
  row_counts[$rows]=1
done < <(grep -v '^\s*#' "$list" | awk 'NF')
[ "${#lines[@]}" -gt 0 ] || { echo "no test listed"; exit 1; }

# one build at a time, each compiling with two threads; the testbench's C++ is large and its
# tests are short, so it compiles unoptimised
for rows in "${!row_counts[@]}"; do
  build "$rows" || true
done

index=0
for line in "${lines[@]}"; do
  index=$((index + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run "$index" $line &
done
wait || true

passed=0
failed=0
for index in $(seq "${#lines[@]}"); do
  cat "$out/results/$index.txt"
  if grep -q "^PASS" "$out/results/$index.txt"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
