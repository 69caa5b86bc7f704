#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
out=$root/build/ct-formal
limit=${CT_FORMAL_TIMEOUT:-1800}
# longest first; the cover tasks are not in the default list, which is what CI runs
tasks=${CT_FORMAL_TASKS:-order events last_write occupancy one_slot}
jobs=${CT_FORMAL_JOBS:-2}
export TMPDIR=/tmp

mkdir -p "$out"
cd "$root"

# sources of the build plus the harnesses, with absolute paths for the sby work folders
{
  grep -v '^\s*$' rtl/ct/cza_ct.f
  echo dv/formal/cza_formal_reset.sv
  echo dv/ct/formal/cza_ct_formal_harness.sv
  echo dv/ct/formal/cza_ct_bank_formal_harness.sv
} | sed "s|^|$root/|" >"$out/files.f"

declare -A title=(
  [order]="one_result_in_order"
  [one_slot]="key_in_one_slot"
  [last_write]="no_lost_update"
  [occupancy]="occupancy_and_relocation"
  [events]="no_event_drop_when_ready"
  [bank_cover]="bank_paths_reached"
  [top_cover]="top_paths_reached"
)

# each task's wall seconds and CPU seconds (user and system of sby and its solvers) are kept
run_task() {
  local task=$1 started TIMEFORMAT='%U %S'
  started=$(date +%s)
  rm -f "$out/$task.seconds" "$out/$task.cpu"
  { time timeout -k 30 "$limit" sby -f -d "$out/$task" dv/ct/formal/cza_ct_formal.sby "$task" \
      >"$out/$task.log" 2>&1; } 2>"$out/$task.times" || true
  echo $(($(date +%s) - started)) >"$out/$task.seconds"
  awk '{printf "%d\n", $1 + $2 + 0.5}' "$out/$task.times" >"$out/$task.cpu"
}

for task in $tasks; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_task "$task" &
done
wait

failed=0
report=()

for task in $tasks; do
  work=$out/$task
  seconds=$(cat "$out/$task.seconds" 2>/dev/null || echo "?")
  cpu=$(cat "$out/$task.cpu" 2>/dev/null || echo "?")

  # only a PASS in the status file counts; a missing file is a time-out or a crash
  status=UNDECIDED
  if [ -f "$work/status" ]; then
    case $(awk '{print $1; exit}' "$work/status") in
      PASS) status=PASS ;;
      FAIL) status=FAIL ;;
      ERROR) status=ERROR ;;
      *) status=UNDECIDED ;;
    esac
  elif [ "$seconds" != "?" ] && [ "$seconds" -ge "$limit" ]; then
    status=TIMEOUT
  fi

  engine=unknown
  mode=unknown
  bound=unknown
  if [ -f "$work/config.sby" ]; then
    engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print; exit}' \
      "$work/config.sby")
    mode=$(awk '$1 == "mode" {print $2; exit}' "$work/config.sby")
    depth=$(awk '$1 == "depth" {print $2; exit}' "$work/config.sby")
    case $mode in
      prove) bound="k=${depth:-20}" ;;
      *) bound="depth ${depth:-20}" ;;
    esac
  fi

  line=$(printf '%-26s %-9s %-20s %-6s %-9s %6ss wall %6ss CPU' "${title[$task]:-$task}" \
    "$status" "$engine" "$mode" "$bound" "$seconds" "$cpu")
  if [ "$status" != PASS ]; then
    trace=$(find "$work" -name 'trace*.vcd' 2>/dev/null | head -n 1 || true)
    line="$line ${trace:-see $out/$task.log}"
  fi
  report+=("$line")
  [ "$status" = PASS ] || failed=1
done

total=0
for task in $tasks; do
  total=$((total + $(cat "$out/$task.cpu" 2>/dev/null || echo 0)))
done
report+=("total CPU of the flow table's formal tasks: ${total}s")

printf '%s\n' "${report[@]}" | tee "$out/summary.txt"
exit "$failed"
