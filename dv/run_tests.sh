#!/usr/bin/env bash
# builds one testbench per configuration and runs every test of the list
set -euo pipefail
cd "$(dirname "$0")/.."

# one build, started by the generated makefile below
build_step() {
  local name=$1 log=$OUT/$1.build.log args level
  mapfile -d '' args <"$OUT/$name.args"
  level=$(cat "$OUT/$name.level")
  rm -rf "${OUT:?}/$name"
  # the slow files hold only the start-up code, whose largest functions (coverage point
  # registration, variable reset) take minutes to optimise, so they always build at -O0
  if verilator "${args[@]}" >"$log" 2>&1 &&
     make -C "$OUT/$name" -f Vtb.mk OPT_FAST="$level" OPT_GLOBAL="$level" OPT_SLOW=-O0 >>"$log" 2>&1; then
    return 0
  fi
  echo "BUILD FAIL $name (see $log)"
  echo "$name" >"$OUT/$name.build.failed"
  return 1
}

# one test line, its result and figures kept apart until every test is over
run_step() {
  local line=$1 name label sim status=0 started=$SECONDS
  read -r name label sim args < <(sed -n "${line}p" "$OUT/jobs.txt")
  local log=$OUT/$label.log
  read -ra args <<<"${args:-}"
  [ "$COVERAGE" != 1 ] || args+=("+verilator+coverage+file+$OUT/coverage/$label.dat")
  timeout "${TEST_TIMEOUT:-1800}" "$sim" "${args[@]}" >"$log" 2>&1 || status=$?
  {
    if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log" && ! grep -q "^TEST FAIL" "$log"; then
      echo "PASS $name ($label) $((SECONDS - started)) s"
    elif [ "$status" -eq 124 ]; then
      echo "FAIL $name ($label) wall-clock time-out"
    else
      echo "FAIL $name ($label) $((SECONDS - started)) s"
    fi
    grep "^FIGURE" "$log" | sed "s/^/  $label: /" || true
  } >"$OUT/results/$line.txt"
}

case ${1:-} in
  build) build_step "$2"; exit ;;
  run) run_step "$2"; exit ;;
esac

list=${TESTS:-dv/tests/tests.txt}
known=dv/tests/known_failures.txt
times=dv/tests/test_times.txt
[ -f "$times" ] || times=/dev/null
out=${OUT_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
vflags=(--cc --exe --main --timing --prefix Vtb --assert -Wno-fatal -Wno-lint -Wno-style
        --x-assign unique --x-initial unique lint/verilator.vlt dv/tb/cza_tb.vlt)
# a few large compile units per build save the header parsing of many small ones; where a
# compiler cache is installed, mutant runs set OUTPUT_GROUPS=0 to keep the small files it finds
groups=${OUTPUT_GROUPS:-$jobs}
[ "$groups" = 0 ] || vflags+=(--output-groups "$groups")
mkdir -p "$out"

# mutant and range builds differ from each other in a few generated files, so a compiler
# cache shared under build/ saves most of their compile time
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

# coverage: line, branch and cover points, one data file per test; the stamp marks a
# complete run of the default list
coverage=${COVERAGE:-0}
rm -rf "$out/coverage" "$out/results"
mkdir -p "$out/results"
if [ "$coverage" = 1 ]; then
  vflags+=(--coverage-line --coverage-user)
  mkdir -p "$out/coverage"
  date +%s >"$out/coverage/started"
fi

configure() {
  local name=$1
  shift
  echo "$name" >>"$out/built.txt"
  printf '%s\0' "${vflags[@]}" --Mdir "$out/$name" -o sim "$@" >"$out/$name.args"
  echo "${build_opt:-${OPT:--O1}}" >"$out/$name.level"
}

# unit benches
: >"$out/jobs.txt"
: >"$out/built.txt"
rm -f "$out"/*.build.failed "$out"/*.args "$out"/*.level
only=${ONLY:-}
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  [ -z "${SKIP_UNITS:-}" ] || continue
  [ -z "$only" ] || [ "$only" = "unit_$unit" ] || continue
  # a unit bench compiles mostly on one core and runs briefly, so it builds unoptimised
  build_opt=-O0 configure "unit_$unit" -f "$dir/files.f"
  echo "unit_$unit unit_$unit $out/unit_$unit/sim" >>"$out/jobs.txt"
done

# top-level tests, one binary per configuration
while read -r name tuples banks cam args; do
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  # -GNAME=VALUE words set testbench parameters and name their own build
  params=()
  plusargs=()
  for word in $args; do
    case $word in
      -G*) params+=("$word") ;;
      *) plusargs+=("$word") ;;
    esac
  done
  config=top_${tuples}_${banks}_${cam}
  for param in "${params[@]}"; do
    config=${config}_$(echo "${param#-G}" | tr -c 'A-Za-z0-9\n' '_' | tr 'A-Z' 'a-z')
  done
  if ! grep -qx "$config" "$out/built.txt"; then
    # the proof build carries only short runs, so it compiles unoptimised in half the time;
    # the others run four times faster at -O1, which more than repays their longer compile
    build_opt=
    [[ $config != top_4_2_4* ]] || [ -n "${OPT:-}" ] || build_opt=-O0
    configure "$config" -f rtl/cza_acl.f -f dv/tb/cza_tb.f --top-module cza_tb_top \
      -GTUPLES="$tuples" -GBANKS="$banks" -GCAM_ENTRIES="$cam" "${params[@]}"
  fi
  label=$(echo "${name}_${tuples}_${banks}_${cam}_$args" | tr -c 'A-Za-z0-9_\n' '_' | sed -E 's/_+$//')
  args="${plusargs[*]}"
  echo "$name $label $out/$config/sim +TEST=$name +verilator+rand+reset+2 +verilator+seed+1 $args" \
    | sed -E 's/\s+$//' >>"$out/jobs.txt"
done < <({ grep -v '^\s*#' "$list" || true; } | awk 'NF')

[ -s "$out/jobs.txt" ] || { echo "no test ran"; exit 1; }

# the longest tests start first. Make starts every build it can before it returns to a
# test whose build was not ready, so each test also waits for the build of the longest
# test, and the other builds fill the machine meanwhile. A test missing from the times
# file counts as a minute long.
awk -v out="$out" '
  FILENAME == ARGV[1] { if ($1 !~ /^#/ && NF == 2) seconds[$1] = $2; next }
  { sim = $3; sub(/\/sim$/, "", sim); sub(".*/", "", sim)
    print ($2 in seconds ? seconds[$2] : 60), FNR, sim }
' "$times" "$out/jobs.txt" | sort -k1,1nr -k2,2n >"$out/order.txt"
lead=$(awk 'NR == 1 {print $3}' "$out/order.txt")
{
  printf 'all:'
  awk '{printf " run-%s", $2}' "$out/order.txt"
  printf '\n.PHONY: all'
  awk '{printf " run-%s", $2}' "$out/order.txt"
  sed 's/^/ build-/' "$out/built.txt" | tr -d '\n'
  echo
  while read -r name; do
    printf 'build-%s:\n\t+@bash dv/run_tests.sh build %s\n' "$name" "$name"
  done <"$out/built.txt"
  awk -v lead="$lead" '{
    printf "run-%s: build-%s%s\n\t@bash dv/run_tests.sh run %s\n", $2, $3, ($3 == lead ? "" : " | build-" lead), $2
  }' "$out/order.txt"
} >"$out/run.mk"

# one job pool for the builds, their compiles and the tests
export OUT=$out COVERAGE=$coverage
make_status=0
make -s -j "$jobs" -f "$out/run.mk" || make_status=$?
if grep -q "" "$out"/*.build.failed 2>/dev/null; then
  exit 1
fi

# results in the order of the list
: >"$out/results.txt"
for line in $(seq "$(wc -l <"$out/jobs.txt")"); do
  if [ -f "$out/results/$line.txt" ]; then
    cat "$out/results/$line.txt"
  else
    echo "FAIL $(sed -n "${line}p" "$out/jobs.txt" | awk '{print $1, "(" $2 ")"}') did not run"
  fi
done | tee "$out/results.txt"
# the simulator's own CPU seconds of each test, which the load of the machine does not
# change, for the order of later runs (dv/tests/test_times.txt is a copy of this file)
while read -r name label rest; do
  seconds=$(sed -nE 's/^- Verilator: cpu ([0-9]+).*/\1/p' "$out/$label.log" 2>/dev/null | tail -n 1)
  [ -z "$seconds" ] || echo "$label $seconds"
done <"$out/jobs.txt" >"$out/times.txt"
[ "$make_status" -eq 0 ] || echo "make of $out/run.mk ended with status $make_status"

if [ "$coverage" = 1 ] && [ -z "${TESTS:-}" ] && [ -z "$only" ] && [ -z "${SKIP_UNITS:-}" ]; then
  cp "$out/jobs.txt" "$out/coverage/jobs.txt"
  mv "$out/coverage/started" "$out/coverage/complete"
fi
passed=$(grep -c '^PASS' "$out/results.txt" || true)
failed=0
known_failed=0
while read -r name; do
  if grep -qx "$name" <(grep -v '^\s*#' "$known" 2>/dev/null | awk '{print $1}'); then
    known_failed=$((known_failed + 1))
    echo "known failure: $name (listed in the README's known issues)"
  else
    failed=$((failed + 1))
  fi
done < <(awk '/^FAIL/{gsub(/[()]/, "", $3); print $3}' "$out/results.txt")
[ "$known_failed" -eq 0 ] || echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$make_status" -eq 0 ]
