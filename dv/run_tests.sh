#!/usr/bin/env bash
# builds one testbench per configuration of a block (acl or ct) and runs every line of its list
set -euo pipefail
cd "$(dirname "$0")/.."

# user and system CPU seconds of the finished children, from the output of times
cpu_seconds() {
  awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%.1f", total }' "$1"
}

# one build, started by the generated makefile below
build_step() {
  local name=$1 log=$OUT/$1.build.log args level
  mapfile -d '' args <"$OUT/$name.args"
  level=$(cat "$OUT/$name.level")
  rm -rf "${OUT:?}/$name"
  # the slow files hold only the start-up code, whose largest functions (coverage point
  # registration, variable reset) take minutes to optimise, so they always build at -O0
  if verilator "${args[@]}" >"$log" 2>&1; then
    times >"$OUT/$name.front"
    # shellcheck disable=SC2086
    if make -C "$OUT/$name" -f Vtb.mk OPT_FAST="$level" OPT_GLOBAL="$level" OPT_SLOW=-O0 \
         ${BUILD_MAKE_ARGS:-} >>"$log" 2>&1; then
      times >"$OUT/$name.total"
      echo "build $name $level $(cpu_seconds "$OUT/$name.front") $(cpu_seconds "$OUT/$name.total")" \
        >"$OUT/$name.cpu"
      return 0
    fi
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
  [ "$(cat "$OUT/${sim%/sim}.coverage")" != 1 ] ||
    args+=("+verilator+coverage+file+$OUT/coverage/$label.dat")
  timeout "$TEST_TIMEOUT" "$OUT/$sim" "${args[@]}" >"$log" 2>&1 || status=$?
  {
    if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log" && ! grep -q "^TEST FAIL\|^%Error" "$log"; then
      echo "PASS $name ($label) $((SECONDS - started)) s"
    elif [ "$status" -eq 124 ]; then
      echo "FAIL $name ($label) wall-clock time-out"
    elif ! grep -q "^TEST \(PASS\|FAIL\)" "$log"; then
      echo "FAIL $name ($label) no verdict, exit status $status"
    else
      echo "FAIL $name ($label) $((SECONDS - started)) s"
    fi
    grep "^FIGURE" "$log" | sed "s/^/  /" || true
    grep "^ERROR\|^TEST FAIL\|^%Error" "$log" | head -n 12 | sed "s/^/  /" || true
  } >"$OUT/results/$line.txt"
}

case ${1:-} in
  build) build_step "$2"; exit ;;
  run) run_step "$2"; exit ;;
  acl)
    list=${TESTS:-dv/tests/tests.txt}
    known=dv/tests/known_failures.txt
    out=${OUT_DIR:-build/test}
    dut=${DUT_FILES:-rtl/cza_acl.f}
    export TEST_TIMEOUT=${TEST_TIMEOUT:-1800}
    groups=${OUTPUT_GROUPS:-${JOBS:-$(nproc)}}
    ;;
  ct)
    list=${TESTS:-dv/ct/tests/tests.txt}
    known=dv/ct/tests/known_failures.txt
    out=${OUT_DIR:-build/ct-dv/run}
    dut=${DUT_FILES:-rtl/ct/cza_ct.f}
    export TEST_TIMEOUT=${TEST_TIMEOUT:-900}
    # the flow table's C++ is four times as large, and a group of half of it would take
    # gigabytes to compile, so it keeps Verilator's own split unless told otherwise
    groups=${OUTPUT_GROUPS:-0}
    ;;
  *) echo "usage: dv/run_tests.sh acl|ct"; exit 1 ;;
esac
block=$1
times=dv/tests/test_times.txt
[ -f "$times" ] || times=/dev/null
jobs=${JOBS:-$(nproc)}
only=${ONLY:-}
coverage=${COVERAGE:-0}
vflags=(--cc --exe --main --timing --prefix Vtb --assert -Wno-fatal -Wno-lint -Wno-style
        --x-assign unique --x-initial unique)
# a few large compile units per build save the header parsing of many small ones; where a
# compiler cache is installed, mutant runs set OUTPUT_GROUPS=0 to keep the small files it finds
[ "$groups" = 0 ] || vflags+=(--output-groups "$groups")
mkdir -p "$out"

# mutant and range builds differ from each other in a few generated files, so a compiler
# cache shared under build/ saves most of their compile time
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

# coverage: line, branch and cover points, one data file per test; the stamp marks a
# complete run of the default list, and its time is that of the start
rm -rf "$out/coverage" "$out/results"
mkdir -p "$out/results"
if [ "$coverage" = 1 ]; then
  mkdir -p "$out/coverage"
  date +%s >"$out/coverage/started"
fi

# optimisation level of each build: -O1 where the simulation time it saves repays its longer
# compile, by the measured CPU seconds in the times file. A test line missing from the file
# counts as a minute at -O1, and a build missing from it as no cheaper at -O0. The measured
# tests ran about ten times as long at -O0 as at -O1.
slowdown=10
level_of() {
  local config=$1
  if [ -n "${OPT:-}" ]; then
    echo "$OPT"
    return
  fi
  awk -v config="$config" -v slowdown="$slowdown" '
    FILENAME == ARGV[1] {
      if ($1 == "build" && $2 == config) build[$3] = $4
      else if ($1 !~ /^#/ && NF >= 2) seconds[$1] = ($3 == "-O0" ? $2 / slowdown : $2)
      next
    }
    $3 == config "/sim" { sim += ($2 in seconds ? seconds[$2] : 60) }
    END {
      dearer = ("-O0" in build && "-O1" in build) ? build["-O1"] - build["-O0"] : 0
      print (sim * (slowdown - 1) > dearer ? "-O1" : "-O0")
    }
  ' "$times" "$out/jobs.txt"
}

configure() {
  local name=$1 cover=$2
  shift 2
  grep -qx "$name" "$out/built.txt" && return
  echo "$name" >>"$out/built.txt"
  local flags=("${vflags[@]}")
  [ "$cover" != 1 ] || [ "$coverage" != 1 ] || flags+=(--coverage-line --coverage-user)
  printf '%s\0' "${flags[@]}" --Mdir "$out/$name" -o sim "$@" >"$out/$name.args"
  [ "$cover" = 1 ] && echo "$coverage" >"$out/$name.coverage" || echo 0 >"$out/$name.coverage"
}

: >"$out/jobs.txt"
: >"$out/built.txt"
rm -f "$out"/*.build.failed "$out"/*.args "$out"/*.level "$out"/*.coverage "$out"/*.cpu \
  "$out"/*.front "$out"/*.total
seed=(+verilator+rand+reset+2 +verilator+seed+1)
lines() { { grep -v '^\s*#' "$1" || true; } | awk 'NF'; }

# unit benches, each a single test of its own build
if [ -z "${SKIP_UNITS:-}" ] && [ "$block" = acl ]; then
  for dir in dv/unit/*/; do
    unit=unit_$(basename "$dir")
    [ -f "$dir/files.f" ] || continue
    [ -z "$only" ] || [ "$only" = "$unit" ] || continue
    configure "$unit" 1 lint/verilator.vlt dv/tb/cza_tb.vlt -f "$dir/files.f"
    echo "$unit $unit $unit/sim" >>"$out/jobs.txt"
  done
fi

# the bank bench of the flow table, one build per row count; BANK_RTL names another file for
# the bank, which is otherwise looked up in rtl/ct by module name
if [ -z "${SKIP_UNITS:-}" ] && [ "$block" = ct ] && { [ -z "$only" ] || [ "$only" = unit_bank ]; }; then
  while read -r name rows; do
    configure "bank_rows$rows" 0 -f dv/ct/unit/bank/files.f ${BANK_RTL:+"$BANK_RTL"} -GROWS="$rows"
    echo "unit_bank bank_${name}_rows$rows bank_rows$rows/sim +TEST=$name +SEED=${SEED:-9e3779b97f4a7c15} ${seed[*]}" \
      >>"$out/jobs.txt"
  done < <(lines "${UNIT_TESTS:-dv/ct/unit/bank/tests.txt}")
fi

# top-level tests, one build per configuration
if [ "$block" = acl ]; then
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
    configure "$config" 1 lint/verilator.vlt dv/tb/cza_tb.vlt -f "$dut" -f dv/tb/cza_tb.f \
      --top-module cza_tb_top -GTUPLES="$tuples" -GBANKS="$banks" -GCAM_ENTRIES="$cam" "${params[@]}"
    label=$(echo "${name}_${tuples}_${banks}_${cam}_$args" | tr -c 'A-Za-z0-9_\n' '_' | sed -E 's/_+$//')
    echo "$name $label $config/sim +TEST=$name ${seed[*]} ${plusargs[*]}" | sed -E 's/\s+$//' >>"$out/jobs.txt"
  done < <(lines "$list")
else
  while read -r name banks rows fifo inflight args; do
    [ -z "$only" ] || [ "$only" = "$name" ] || continue
    if [ "$name" = model_selftest ]; then
      configure selftest 1 --top-module cza_ct_model_selftest rtl/ct/cza_ct_pkg.sv \
        dv/ct/model/cza_ct_model_pkg.sv dv/ct/model/cza_ct_model_selftest.sv
      label=${name}_selftest
      echo "$name $label selftest/sim +VECTORS=dv/ct/tests/cases/hash_vectors.txt" >>"$out/jobs.txt"
      continue
    fi
    config=cfg_${banks}_${rows}_${fifo}_${inflight}
    configure "$config" 1 -f "$dut" -f dv/ct/tb/cza_ct_tb.f --top-module cza_ct_tb_top \
      -GBANKS="$banks" -GROWS="$rows" -GEVENT_FIFO="$fifo" -GINFLIGHT="$inflight"
    label=$(echo "${name}_${config}_${args:-}" | tr -c 'A-Za-z0-9_\n' '_' | sed -E 's/_+$//')
    echo "$name $label $config/sim +TEST=$name ${seed[*]} +SEED=1 ${args:-}" | sed -E 's/\s+$//' >>"$out/jobs.txt"
  done < <(lines "$list")
fi

[ -s "$out/jobs.txt" ] || { echo "no test listed"; exit 1; }
while read -r config; do
  level_of "$config" >"$out/$config.level"
done <"$out/built.txt"

# the longest jobs start first, a test counting with its build. Make starts every build it
# can before it returns to a test whose build was not ready, so each test also waits for the
# build of the longest test, and the other builds fill the machine meanwhile
awk -v out="$out" -v slowdown="$slowdown" '
  FILENAME == ARGV[1] {
    if ($1 == "build") build[$2, $3] = $4
    else if ($1 !~ /^#/ && NF >= 2) seconds[$1] = ($3 == "-O0" ? $2 / slowdown : $2)
    next
  }
  { config = $3; sub(/\/sim$/, "", config)
    getline level < (out "/" config ".level"); close(out "/" config ".level")
    cost = ($2 in seconds ? seconds[$2] : 60) * (level == "-O0" ? slowdown : 1)
    print cost + build[config, level], FNR, config }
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
export OUT=$out
make_status=0
make -s -k -j "$jobs" -f "$out/run.mk" || make_status=$?

# results in the order of the list
: >"$out/results.txt"
for line in $(seq "$(wc -l <"$out/jobs.txt")"); do
  if [ -f "$out/results/$line.txt" ]; then
    cat "$out/results/$line.txt"
  else
    echo "FAIL $(sed -n "${line}p" "$out/jobs.txt" | awk '{print $1, "(" $2 ")"}') did not run"
  fi
done | tee "$out/results.txt"

# measured CPU seconds of each build and test, for the levels and order of later runs
# (dv/tests/test_times.txt is a copy of the files of both blocks)
{
  cat "$out"/*.cpu 2>/dev/null | awk '{print $1, $2, $3, $5}'
  while read -r name label sim rest; do
    seconds=$(sed -nE 's/^- Verilator: cpu ([0-9.]+) s.*/\1/p' "$out/$label.log" 2>/dev/null | tail -n 1)
    [ -z "$seconds" ] || echo "$label $seconds $(cat "$out/${sim%/sim}.level")"
  done <"$out/jobs.txt"
} >"$out/times.txt"
awk '$1 == "build" {front += $4; total += $5} END {printf "build cpu time: %.0f s, %.0f s of it in verilator\n", total, front}' \
  "$out"/*.cpu 2>/dev/null </dev/null || true
awk '$1 != "build" {s += $2} END {printf "simulation cpu time: %.0f s\n", s}' "$out/times.txt"
[ "$make_status" -eq 0 ] || echo "make of $out/run.mk ended with status $make_status"

if [ "$coverage" = 1 ] && [ -z "${TESTS:-}" ] && [ -z "$only" ] && [ -z "${SKIP_UNITS:-}" ] &&
   [ -z "${DUT_FILES:-}" ]; then
  while read -r name label sim rest; do
    [ "$(cat "$out/${sim%/sim}.coverage")" != 1 ] || echo "$name $label $sim $rest"
  done <"$out/jobs.txt" >"$out/coverage/jobs.txt"
  mv "$out/coverage/started" "$out/coverage/complete"
fi

# verdict
passed=$(grep -c '^PASS' "$out/results.txt" || true)
failed=0
known_failed=0
while read -r name label; do
  if grep -v '^\s*#' "$known" 2>/dev/null | awk '{print $1}' | grep -qx -e "$label" -e "$name"; then
    known_failed=$((known_failed + 1))
    echo "known failure: $label (listed in the README's known issues)"
  else
    failed=$((failed + 1))
  fi
done < <(awk '/^FAIL/ {gsub(/[()]/, "", $3); print $2, $3}' "$out/results.txt")
[ "$known_failed" -eq 0 ] || echo "$known_failed known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$make_status" -eq 0 ]
