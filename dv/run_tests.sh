#!/usr/bin/env bash
# builds one testbench per configuration and runs every test of the list
set -euo pipefail
cd "$(dirname "$0")/.."
list=${TESTS:-dv/tests/tests.txt}
known=dv/tests/known_failures.txt
out=${OUT_DIR:-build/test}
jobs=${JOBS:-$(nproc)}
vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique
        --x-initial unique -CFLAGS "${OPT:--O1}" -j "$jobs" --build-jobs "$jobs" lint/verilator.vlt)
mkdir -p "$out"

# mutant and range builds differ from each other in a few generated files, so a compiler
# cache shared under build/ saves most of their compile time
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

build() {
  local name=$1 log=$out/$1.build.log
  shift
  if ! verilator "${vflags[@]}" ${build_opt:+-CFLAGS "$build_opt"} --Mdir "$out/$name" -o sim \
       "$@" >"$log" 2>&1; then
    echo "BUILD FAIL $name (see $log)"
    echo "$name" >"$out/$name.build.failed"
    return 1
  fi
}

# coverage: line, branch and cover points, one data file per test; the stamp marks a
# complete run of the default list
coverage=${COVERAGE:-0}
rm -rf "$out/coverage"
if [ "$coverage" = 1 ]; then
  vflags+=(--coverage-line --coverage-user)
  mkdir -p "$out/coverage"
  date +%s >"$out/coverage/started"
fi

# unit benches
: >"$out/jobs.txt"
: >"$out/built.txt"
rm -f "$out"/*.build.failed
only=${ONLY:-}
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -f "$dir/files.f" ] || continue
  [ -z "${SKIP_UNITS:-}" ] || continue
  [ -z "$only" ] || [ "$only" = "unit_$unit" ] || continue
  # a unit bench compiles mostly on one core and runs briefly, so it builds unoptimised
  # beside the top-level builds
  build_opt=-O0 build "unit_$unit" -f "$dir/files.f" </dev/null &
  echo "unit_$unit unit_$unit $out/unit_$unit/sim" >>"$out/jobs.txt"
done

# top-level tests, one binary per configuration
{ grep -v '^\s*#' "$list" || true; } | awk 'NF' | while read -r name tuples banks cam args; do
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
    echo "$config" >>"$out/built.txt"
    # only the shipped build carries long runs, so the others compile unoptimised in about
    # half the time
    build_opt=
    [ "$config" = top_32_16_64 ] || [ -n "${OPT:-}" ] || build_opt=-O0
    build "$config" </dev/null -f rtl/cza_acl.f -f dv/tb/cza_tb.f --top-module cza_tb_top \
      -GTUPLES="$tuples" -GBANKS="$banks" -GCAM_ENTRIES="$cam" "${params[@]}" || exit 1
  fi
  label=$(echo "${name}_${tuples}_${banks}_${cam}_$args" | tr -c 'A-Za-z0-9_\n' '_' | sed -E 's/_+$//')
  args="${plusargs[*]}"
  echo "$name $label $out/$config/sim +TEST=$name +verilator+rand+reset+2 +verilator+seed+1 $args" \
    | sed -E 's/\s+$//' >>"$out/jobs.txt"
done

wait
if grep -q "" "$out"/*.build.failed 2>/dev/null; then
  exit 1
fi

run_one() {
  local name=$1 label=$2 sim=$3
  shift 3
  local log=$OUT/$label.log status=0 started=$SECONDS
  [ "$COVERAGE" != 1 ] || set -- "$@" "+verilator+coverage+file+$OUT/coverage/$label.dat"
  timeout "${TEST_TIMEOUT:-1800}" "$sim" "$@" >"$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log" && ! grep -q "^TEST FAIL" "$log"; then
    echo "PASS $name ($label) $((SECONDS - started)) s"
  elif [ "$status" -eq 124 ]; then
    echo "FAIL $name ($label) wall-clock time-out"
  else
    echo "FAIL $name ($label) $((SECONDS - started)) s"
  fi
  grep "^FIGURE" "$log" | sed "s/^/  $label: /" || true
}
export OUT=$out COVERAGE=$coverage
export -f run_one
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$out/jobs.txt" | tee "$out/results.txt"

[ -s "$out/results.txt" ] || { echo "no test ran"; exit 1; }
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
[ "$failed" -eq 0 ]
