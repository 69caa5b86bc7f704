#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=$root/build/formal
limit=${FORMAL_TIMEOUT:-3600}
tasks=${FORMAL_TASKS:-generation bloom bloom_cover order latency}
export TMPDIR=/tmp

mkdir -p "$out"
cd "$root"

# sources of the build plus the harness, with absolute paths for the sby work folders
{
  grep -v '^\s*$' rtl/cza_acl.f
  echo dv/formal/cza_formal_harness.sv
} | sed "s|^|$root/|" >"$out/files.f"

declare -A title=(
  [generation]="probe_generation"
  [bloom]="bloom_no_false_negative"
  [bloom_cover]="bloom_check_reached"
  [order]="one_result_in_order"
  [latency]="latency_bound_64"
)

# every task runs in the background under its own time limit
declare -A started
for task in $tasks; do
  started[$task]=$(date +%s)
  (
    timeout -k 30 "$limit" sby -f -d "$out/$task" dv/formal/cza_formal.sby "$task" \
      >"$out/$task.log" 2>&1 || true
    echo $(($(date +%s) - ${started[$task]})) >"$out/$task.seconds"
  ) &
done
wait

failed=0
report=()

for task in $tasks; do
  work=$out/$task
  seconds=$(cat "$out/$task.seconds" 2>/dev/null || echo "?")

  status=UNDECIDED
  if [ -f "$work/status" ]; then
    case $(awk '{print $1; exit}' "$work/status") in
      PASS) status=PASS ;;
      FAIL) status=FAIL ;;
      ERROR) status=FAIL ;;
      *) status=UNDECIDED ;;
    esac
  fi

  engine=unknown
  depth=unknown
  if [ -f "$work/config.sby" ]; then
    engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print; exit}' \
      "$work/config.sby")
    mode=$(awk '$1 == "mode" {print $2; exit}' "$work/config.sby")
    if [ "$mode" = prove ] && [ "$engine" = "abc pdr" ]; then
      depth=unbounded
    else
      depth="depth $(awk '$1 == "depth" {print $2; exit}' "$work/config.sby")"
    fi
  fi

  line=$(printf '%-26s %-9s %-18s %-12s %ss' "${title[$task]:-$task}" "$status" "$engine" \
    "$depth" "$seconds")
  if [ "$status" = FAIL ]; then
    trace=$(find "$work" -name 'trace*.vcd' | head -n 1)
    line="$line ${trace:-see $out/$task.log}"
  fi
  report+=("$line")
  [ "$status" = PASS ] || failed=1
done

printf '%s\n' "${report[@]}"
exit "$failed"
