#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
out=$root/build/ct-formal
limit=${CT_FORMAL_TIMEOUT:-1800}
# longest first; the cover tasks are not in the default list, which is what CI runs
tasks=${CT_FORMAL_TASKS:-latency order events last_write occupancy one_slot latency_dispatch latency_resolve}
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
  echo dv/ct/formal/cza_ct_bank_latency_harness.sv
  echo dv/ct/formal/cza_ct_dispatch_latency_harness.sv
  echo dv/ct/formal/cza_ct_resolve_latency_harness.sv
} | sed "s|^|$root/|" >"$out/files.f"

declare -A title=(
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

sby_file=dv/ct/formal/cza_ct_formal.sby
# shellcheck source=dv/formal/sby_tasks.sh
source dv/formal/sby_tasks.sh
run_tasks "the flow table's formal tasks"
