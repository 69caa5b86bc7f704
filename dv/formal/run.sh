#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
export TMPDIR=/tmp
[ $# -gt 0 ] || { echo "usage: $0 acl|ct ..." >&2; exit 2; }
cd "$root"

# settings of one block; tasks longest first, and CI runs each default list
settings() {
  case $1 in
    acl)
      out=$root/build/formal
      sby_file=dv/formal/cza_formal.sby
      file_list=rtl/cza_acl.f
      harnesses="dv/formal/cza_formal_reset.sv dv/formal/cza_formal_harness.sv
        dv/formal/cza_bloom_harness.sv dv/formal/cza_bloom_datapath_harness.sv"
      limit=${ACL_FORMAL_TIMEOUT:-3600}
      # bloom_cover (depth 45) is left out of the default list
      tasks=${ACL_FORMAL_TASKS:-bloom generation latency order bloom_datapath_shipped bloom_datapath_cover bloom_datapath}
      label="the lookup engine's formal tasks"
      declare -gA title=(
        [generation]="probe_generation"
        [bloom]="bloom_no_false_negative"
        [bloom_cover]="bloom_check_reached"
        [bloom_datapath]="bloom_datapath_no_negative"
        [bloom_datapath_cover]="bloom_datapath_reached"
        [bloom_datapath_shipped]="bloom_datapath_shipped"
        [order]="one_result_in_order"
        [latency]="latency_bound_64"
      )
      ;;
    ct)
      out=$root/build/ct-formal
      sby_file=dv/ct/formal/cza_ct_formal.sby
      file_list=rtl/ct/cza_ct.f
      harnesses="dv/formal/cza_formal_reset.sv dv/ct/formal/cza_ct_formal_harness.sv
        dv/ct/formal/cza_ct_bank_formal_harness.sv dv/ct/formal/cza_ct_bank_latency_harness.sv
        dv/ct/formal/cza_ct_dispatch_latency_harness.sv dv/ct/formal/cza_ct_resolve_latency_harness.sv"
      limit=${CT_FORMAL_TIMEOUT:-1800}
      # the cover tasks are left out of the default list
      tasks=${CT_FORMAL_TASKS:-events order one_slot occupancy last_write latency latency_dispatch latency_resolve}
      label="the flow table's formal tasks"
      declare -gA title=(
        [order]="one_result_in_order"
        [latency]="bank_head_wait"
        [latency_dispatch]="dispatcher_head_wait"
        [latency_resolve]="resolve_drain_when_ready"
        [latency_cover]="bank_gap_reached"
        [one_slot]="key_in_one_slot"
        [last_write]="no_lost_update"
        [occupancy]="occupancy_and_relocation"
        [events]="no_event_drop_when_ready"
        [bank_cover]="bank_paths_reached"
        [top_cover]="top_paths_reached"
      )
      ;;
    *)
      echo "usage: $0 acl|ct ..." >&2
      exit 2
      ;;
  esac
}

# sources and harnesses of each block, with absolute paths for the sby work folders, and one
# queue of block and task pairs, the blocks' lists interleaved so that the longest start first
queue=()
declare -A position=()
for block in "$@"; do
  settings "$block"
  mkdir -p "$out"
  {
    grep -v '^\s*$' "$file_list"
    printf '%s\n' $harnesses
  } | sed "s|^|$root/|" >"$out/files.f"
  index=0
  for task in $tasks; do
    queue+=("$index $block $task")
    index=$((index + 1))
  done
done
mapfile -t queue < <(printf '%s\n' "${queue[@]}" | sort -s -n -k1,1)
jobs=${FORMAL_JOBS:-$(nproc)}

# wall seconds, and CPU seconds of sby and its solvers
run_task() {
  local block=$1 task=$2 started TIMEFORMAT='%U %S'
  settings "$block"
  started=$(date +%s)
  rm -f "$out/$task.seconds" "$out/$task.cpu"
  { time timeout -k 30 "$limit" sby -f -d "$out/$task" "$sby_file" "$task" \
      >"$out/$task.log" 2>&1; } 2>"$out/$task.times" || true
  echo $(($(date +%s) - started)) >"$out/$task.seconds"
  awk '{printf "%d\n", $1 + $2 + 0.5}' "$out/$task.times" >"$out/$task.cpu"
}

# start in queue order, at most one task per job
for entry in "${queue[@]}"; do
  read -r _ block task <<<"$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  run_task "$block" "$task" &
done
wait

# summary of each block
failed=0
for block in "$@"; do
  settings "$block"
  total=0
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
      esac
    elif [ "$seconds" != "?" ] && [ "$seconds" -ge "$limit" ]; then
      status=TIMEOUT
    fi

    engine=unknown
    mode=unknown
    bound=unknown
    if [ -f "$work/config.sby" ]; then
      engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF && !/^#/ {print; exit}' \
        "$work/config.sby")
      mode=$(awk '$1 == "mode" {print $2; exit}' "$work/config.sby")
      depth=$(awk '$1 == "depth" {print $2; exit}' "$work/config.sby")
      skip=$(awk '$1 == "skip" {print $2; exit}' "$work/config.sby")
      case $mode in
        prove) bound="k=${depth:-20}" ;;
        cover) bound="depth ${depth:-20}" ;;
        *) bound="bounded ${depth:-20}${skip:+ from $skip}" ;;
      esac
    fi

    line=$(printf '%-26s %-9s %-18s %-6s %-18s %6ss wall %6ss CPU' "${title[$task]:-$task}" \
      "$status" "$engine" "$mode" "$bound" "$seconds" "$cpu")
    if [ "$status" != PASS ]; then
      trace=$(find "$work" -name 'trace*.vcd' 2>/dev/null | head -n 1 || true)
      line="$line ${trace:-see $out/$task.log}"
      failed=1
    fi
    report+=("$line")
    total=$((total + $(cat "$out/$task.cpu" 2>/dev/null || echo 0)))
  done
  report+=("total CPU of ${label}: ${total}s")
  printf '%s\n' "${report[@]}" | tee "$out/summary.txt"
done
exit "$failed"
