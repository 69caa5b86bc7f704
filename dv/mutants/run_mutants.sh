#!/usr/bin/env bash
# applies each enabled mutant to a copy of the tree and runs its test; a survivor fails the run
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
# each block has its own table, list of enabled units, waivers and test lines (BLOCK=ct)
block=${BLOCK:-acl}
if [ "$block" = ct ]; then
  folder=dv/ct/mutants
  out=${MUTANT_DIR:-build/ct-mutants}
else
  folder=dv/mutants
  out=${MUTANT_DIR:-build/mutants}
fi
table=$folder/mutants.tsv
enabled=$folder/enabled.txt
waived=$folder/waived.txt
equivalent=$folder/equivalent.txt
test_lines=$folder/tests.txt
jobs=${JOBS:-$(nproc)}
# each row's CPU seconds are measured, and a missing tool must not read as a kill
[ -x /usr/bin/time ] || { echo "missing tool: /usr/bin/time"; exit 1; }
rm -rf "$out"
mkdir -p "$out"
# one compiler cache for the baselines and every mutant copy
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
# small generated files let the compiler cache find all but the mutated ones; without a cache,
# one file per build compiles in two thirds of the time
groups=1
if command -v ccache >/dev/null; then
  groups=0
  export OBJCACHE=ccache
fi
export groups

# the flow table's copies keep each enabled unit out of line and every generated file apart, so
# that a mutant changes only its own unit's files and the compiler cache holds the rest. They
# also build without the precompiled header, whose file differs from build to build and would
# make every lookup in the cache miss. The lookup engine's builds took longer this way and keep
# Verilator's defaults
options=$root/$out/options.f
: >"$options"
if [ "$block" = ct ]; then
  { echo '`verilator_config'
    grep -v '^\s*#' "$enabled" | awk 'NF {n = split($1, path, "/"); sub(/\.sv$/, "", path[n])
      printf "no_inline -module \"%s\"\n", path[n]}'
  } >"$out/units.vlt"
  echo "$root/$out/units.vlt" >"$options"
  export BUILD_MAKE_ARGS="VK_PCH_I_FAST= VK_PCH_I_SLOW="
fi
export options

# the flow table's top-level tests run long enough at -O0 to repay an optimised build, while a
# mutant recompiles only its own unit; the bank bench and the lookup engine's builds stay at -O0
level_of_test() {
  if [ "$block" = ct ] && [ "$1" != unit_bank ]; then echo -O1; else echo -O0; fi
}

# a copy of the tree, as the baseline and every mutant build it
make_copy() {
  local copy=$1
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/lint" "$copy"/
  if [ "$block" = ct ]; then
    echo "-f $options" >>"$copy/dv/ct/tb/cza_ct_tb.f"
    echo "-f $options" >>"$copy/dv/ct/unit/bank/files.f"
  fi
}

run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  make_copy "$copy"
  # the drawn line, the one line of its file that still holds the same text after edits
  # above it, or the one line of the design that holds it after a file was split
  local current target hits
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  target=$line
  if [ "$current" != "$old" ]; then
    target=$(awk -v old="$old" '{text = $0; sub(/^[ \t]+/, "", text)} text == old {print NR}' \
      "$copy/$file")
    if [ "$(echo "$target" | grep -c .)" -ne 1 ]; then
      hits=$(cd "$copy" && find rtl -name '*.sv' -print0 | xargs -0 awk -v old="$old" \
        '{text = $0; sub(/^[ \t]+/, "", text)} text == old {print FILENAME, FNR}')
      if [ "$(echo "$hits" | grep -c .)" -ne 1 ]; then
        echo "$id GONE $test"
        return
      fi
      file=${hits% *}
      target=${hits##* }
    fi
  fi
  local indent
  indent=$(sed -n "${target}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" LINE="$target" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW_LINE}\n" }' "$copy/$file"
  local verdict
  # a row proved equivalent runs its proof against the copy instead of a test
  if grep -q "^$id\s" "$equivalent" 2>/dev/null; then
    PROOF_DIR="$root/$out/proofs" /usr/bin/time -f '%U %S' -o "$out/$id.time" \
      bash "$folder/prove.sh" "$id" "$copy" >"$out/$id.log" 2>&1 && verdict=PROVED || verdict=NOT_PROVED
    echo "$id $verdict proof $(cpu_seconds "$out/$id.time") s"
    return
  fi
  /usr/bin/time -f '%U %S' -o "$out/$id.time" bash -c 'cd "$1" && JOBS=1 OUTPUT_GROUPS=$groups \
    OPT=$(level_of_test "$3") TEST_TIMEOUT=900 TESTS="$root/$out/$2.list" ONLY="$3" run_suite "$3"' _ \
    "$copy" "$id" "$test" >"$out/$id.log" 2>&1 && verdict=SURVIVED || verdict=KILLED
  if grep -q "^BUILD FAIL" "$out/$id.log"; then
    verdict=NO_BUILD
  elif grep -q "wall-clock time-out" "$out/$id.log"; then
    verdict=TIMEOUT
  fi
  echo "$id $verdict $test $(cpu_seconds "$out/$id.time") s"
}

# user and system seconds of one timed command
cpu_seconds() {
  awk 'NF == 2 {printf "%.0f", $1 + $2}' "$1"
}
# the runner of a test line; the bank unit bench of the connection-tracking block takes the
# whole list of its rows-4 build
run_suite() {
  if [ "$block" != ct ]; then
    bash dv/run_tests.sh acl
  elif [ "$1" = unit_bank ]; then
    UNIT_TESTS=dv/ct/mutants/unit_bank.txt ONLY=unit_bank bash dv/run_tests.sh ct
  else
    SKIP_UNITS=1 bash dv/run_tests.sh ct
  fi
}
export -f run_mutant run_suite make_copy cpu_seconds level_of_test
export out root block folder equivalent

# every named test must pass on the unchanged tree first, or no kill means anything; one
# run builds each configuration once for all of them
units=$(grep -v '^\s*#' "$enabled" | awk 'NF{print $1}')
proved=$(grep -v '^\s*#' "$equivalent" 2>/dev/null | awk 'NF{print $1}' || true)
tests=$(grep -v '^#' "$table" | tail -n +2 | awk -F'\t' -v units="$units" -v proved="$proved" '
  BEGIN {n = split(units, list, /[ \n]+/); for (i = 1; i <= n; i++) wanted[list[i]] = 1
         n = split(proved, list, /[ \n]+/); for (i = 1; i <= n; i++) skip[list[i]] = 1}
  $2 in wanted && !($1 in skip) && (ids == "" || index(" " ids " ", " " $1 " ")) {print $7}' ids="${IDS:-}" | sort -u)
: >"$out/baseline.list"
for test in $tests; do
  grep -E "^$test\s" "$test_lines" >>"$out/baseline.list" || true
done
skip_units=1
grep -q '^unit_' <<<"$tests" && skip_units=
# the baseline builds in a copy of its own, with the build folders of the mutant copies, so that
# the compiler cache it fills serves every mutant build
base=$out/baseline
make_copy "$base"
if [ "$block" = ct ]; then
  # Verilator's makefile adds OPT to every compile, so the baselines take it from the same
  # function as the mutant runs, or no object is found in the cache
  if grep -qx unit_bank <<<"$tests"; then
    (cd "$base" && UNIT_TESTS=dv/ct/mutants/unit_bank.txt ONLY=unit_bank \
      OPT=$(level_of_test unit_bank) JOBS="$jobs" bash dv/run_tests.sh ct) >"$out/baseline_unit.log" 2>&1 || true
  fi
  (cd "$base" && TESTS="$root/$out/baseline.list" SKIP_UNITS=1 OPT=$(level_of_test top) JOBS="$jobs" \
    bash dv/run_tests.sh ct) >"$out/baseline.log" 2>&1 || true
  results=$base/build/ct-dv/run/results.txt
else
  (cd "$base" && TESTS="$root/$out/baseline.list" SKIP_UNITS=$skip_units OPT=$(level_of_test top) JOBS="$jobs" \
    OUTPUT_GROUPS=$groups bash dv/run_tests.sh acl) >"$out/baseline.log" 2>&1 || true
  results=$base/build/test/results.txt
fi
for test in $tests; do
  if [ "$block" = ct ] && [ "$test" = unit_bank ]; then
    lines=$(grep -E '^[0-9]+ passed, 0 failed$' "$out/baseline_unit.log" | sed 's/^/PASS /' || true)
  else
    lines=$(awk -v test="$test" '/^(PASS|FAIL) / && $2 == test' "$results" 2>/dev/null)
  fi
  if [ -n "$lines" ] && ! grep -q '^FAIL' <<<"$lines"; then
    echo "baseline $test PASS"
  else
    echo "baseline $test FAIL (see $out/baseline.log)"
  fi
done | tee "$out/baseline.txt"
grep -q "FAIL" "$out/baseline.txt" && exit 1

# one test list per mutant: the top-level test's own line, or none for a unit bench. A kill
# needs only the first error, so the mutant runs stop there
grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id file line kind old new test; do
  grep -qx "$file" <(echo "$units") || continue
  [ -z "${IDS:-}" ] || grep -qw "$id" <<<"$IDS" || continue
  { grep -E "^$test\s" "$test_lines" || true; } | sed 's/$/ +STOP_ON_ERROR/' >"$out/$id.list"
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_mutant "$@"' _ | sort | tee "$out/results.txt"

total=$(wc -l <"$out/results.txt")
killed=$(grep -c ' KILLED ' "$out/results.txt" || true)
survivors=$(awk '$2 == "SURVIVED" || $2 == "TIMEOUT" {print $1}' "$out/results.txt" | grep -vxFf <(awk 'NF{print $1}' "$waived" 2>/dev/null) || true)
proven=$(grep -c ' PROVED ' "$out/results.txt" || true)
echo "mutants: $total run, $killed killed, $proven proved equivalent, survivors not waived: ${survivors:-none}"
[ "$total" -gt 0 ] || { echo "no mutant ran"; exit 1; }
broken=$(awk '$2 == "GONE" || $2 == "NO_BUILD" || $2 == "NOT_PROVED" {print $1}' "$out/results.txt")
[ -z "$broken" ] || echo "rows whose line is gone, that do not build or whose proof fails: $broken"
[ -z "$survivors" ] && [ -z "$broken" ]
