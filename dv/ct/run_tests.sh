#!/usr/bin/env bash
# builds the flow-table testbench once per configuration and runs every line of the list
set -euo pipefail
cd "$(dirname "$0")/../.."

list=${TESTS:-dv/ct/tests/tests.txt}
known=dv/ct/tests/known_failures.txt
out=${OUT_DIR:-build/ct-dv/run}
jobs=${JOBS:-$(nproc)}
timeout_seconds=${TEST_TIMEOUT:-900}
only=${ONLY:-}
mkdir -p "$out"
rm -rf "$out/results"
mkdir -p "$out/results"

# range builds differ from the shipped one in a few generated files, so a compiler cache
# shared under build/ saves most of their compile time
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

vflags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
        -j 2)

# coverage: line, branch and cover points, one data file per test; the stamp marks a
# complete run of the default list, and its time is that of the start
coverage=${COVERAGE:-0}
rm -rf "$out/coverage"
if [ "$coverage" = 1 ]; then
  # the start-up code registers every coverage point and takes minutes to optimise, so it
  # builds at -O0
  vflags+=(--coverage-line --coverage-user -MAKEFLAGS "OPT_FAST=${OPT:--O1}"
           -MAKEFLAGS "OPT_GLOBAL=${OPT:--O1}" -MAKEFLAGS OPT_SLOW=-O0)
  mkdir -p "$out/coverage"
  date +%s >"$out/coverage/started"
else
  vflags+=(-CFLAGS "${OPT:--O1}")
fi

build() {
  local name=$1 banks=$2 rows=$3 fifo=$4 inflight=$5 log=$out/$1.build.log
  rm -rf "${out:?}/$name"
  if [ "$name" = selftest ]; then
    verilator "${vflags[@]}" --Mdir "$out/$name" -o sim --top-module cza_ct_model_selftest \
      rtl/ct/cza_ct_pkg.sv dv/ct/model/cza_ct_model_pkg.sv dv/ct/model/cza_ct_model_selftest.sv \
      >"$log" 2>&1 || { echo "BUILD FAIL $name (see $log)"; return 1; }
  else
    verilator "${vflags[@]}" --Mdir "$out/$name" -o sim --top-module cza_ct_tb_top \
      -f "${DUT_FILES:-rtl/ct/cza_ct.f}" -f dv/ct/tb/cza_ct_tb.f \
      -GBANKS="$banks" -GROWS="$rows" -GEVENT_FIFO="$fifo" -GINFLIGHT="$inflight" \
      >"$log" 2>&1 || { echo "BUILD FAIL $name (see $log)"; return 1; }
  fi
}

run() {
  local index=$1 name=$2 label=$3 sim=$4 status=0 started=$SECONDS cpu
  shift 4
  local log=$out/$label.log
  if [ ! -x "$sim" ]; then
    echo "FAIL $name ($label) not built" >"$out/results/$index.txt"
    return
  fi
  [ "$coverage" != 1 ] || set -- "$@" "+verilator+coverage+file+$out/coverage/$label.dat"
  timeout "$timeout_seconds" "$sim" "$@" >"$log" 2>&1 || status=$?
  {
    cpu=$(sed -nE 's/^- Verilator: cpu ([0-9.]+) s.*/\1/p' "$log" | tail -n 1)
    echo "${cpu:-0}" >"$out/results/$index.cpu"
    if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log" && ! grep -q "^TEST FAIL" "$log" \
       && ! grep -q "^%Error" "$log"; then
      echo "PASS $name ($label) $((SECONDS - started)) s"
    elif [ "$status" -eq 124 ]; then
      echo "FAIL $name ($label) wall-clock time-out"
    elif ! grep -q "^TEST \(PASS\|FAIL\)" "$log"; then
      echo "FAIL $name ($label) no verdict, exit status $status"
    else
      echo "FAIL $name ($label) $((SECONDS - started)) s"
    fi
    grep "^FIGURE\|^ERROR\|^TEST FAIL\|^%Error" "$log" | head -n 12 | sed "s/^/  /" || true
  } >"$out/results/$index.txt"
}

# configurations, one build each
declare -A configs=()
lines=()
while read -r name banks rows fifo inflight args; do
  [ -z "$only" ] || [ "$only" = "$name" ] || continue
  if [ "$name" = model_selftest ]; then
    config=selftest
  else
    config=cfg_${banks}_${rows}_${fifo}_${inflight}
  fi
  configs[$config]="$banks $rows $fifo $inflight"
  lines+=("$name $config ${args:-}")
done < <(grep -v '^\s*#' "$list" | awk 'NF')
[ "${#lines[@]}" -gt 0 ] || { echo "no test listed"; exit 1; }

# builds compile with two threads each, so half the job count runs at once
build_jobs=$(( jobs / 2 > 0 ? jobs / 2 : 1 ))
for config in "${!configs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$build_jobs" ]; do wait -n || true; done
  build "$config" ${configs[$config]} &
done
wait || true

# tests in a pool
index=0
: >"$out/jobs.txt"
for line in "${lines[@]}"; do
  index=$((index + 1))
  read -r name config args <<<"$line"
  label=$(echo "${name}_${config}_${args}" | tr -c 'A-Za-z0-9_\n' '_' | sed -E 's/_+$//')
  plusargs=(+TEST="$name" +verilator+rand+reset+2 +verilator+seed+1 +SEED=1)
  [ "$name" != model_selftest ] || plusargs=(+VECTORS=dv/ct/tests/cases/hash_vectors.txt)
  read -ra extra <<<"${args:-}"
  echo "$name $label" >>"$out/jobs.txt"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run "$index" "$name" "$label" "$out/$config/sim" "${plusargs[@]}" ${extra[@]+"${extra[@]}"} &
done
wait || true

# results in list order
passed=0
failed=0
known_failed=0
: >"$out/results.txt"
for i in $(seq "$index"); do
  cat "$out/results/$i.txt" | tee -a "$out/results.txt"
  first=$(head -n 1 "$out/results/$i.txt")
  label=$(echo "$first" | sed -E 's/^[A-Z]+ [^ ]+ \(([^)]*)\).*/\1/')
  name=$(echo "$first" | awk '{print $2}')
  case $first in
    PASS*) passed=$((passed + 1)) ;;
    *)
      if grep -v '^\s*#' "$known" 2>/dev/null | awk '{print $1}' | grep -qx -e "$label" -e "$name"; then
        known_failed=$((known_failed + 1))
        echo "  known failure: $label"
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
done
[ "$known_failed" -eq 0 ] || echo "$known_failed known failures"
if [ "$coverage" = 1 ] && [ -z "${TESTS:-}" ] && [ -z "$only" ] && [ -z "${DUT_FILES:-}" ]; then
  cp "$out/jobs.txt" "$out/coverage/jobs.txt"
  mv "$out/coverage/started" "$out/coverage/complete"
fi
echo "simulation cpu time: $(cat "$out"/results/*.cpu | awk '{s += $1} END {printf "%.0f", s}') s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
