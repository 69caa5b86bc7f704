#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=$root/build/formal
limit=${FORMAL_TIMEOUT:-3600}
# longest first, by the CPU seconds measured for each task; bloom_cover (depth 45) is not in
# the default list, which is what CI runs
tasks=${FORMAL_TASKS:-generation bloom latency order bloom_datapath_shipped bloom_datapath_cover bloom_datapath}
jobs=${FORMAL_JOBS:-$(nproc)}
export TMPDIR=/tmp

mkdir -p "$out"
cd "$root"

# sources of the build plus the harnesses, with absolute paths for the sby work folders
{
  grep -v '^\s*$' rtl/cza_acl.f
  echo dv/formal/cza_formal_reset.sv
  echo dv/formal/cza_formal_harness.sv
  echo dv/formal/cza_bloom_harness.sv
  echo dv/formal/cza_bloom_datapath_harness.sv
} | sed "s|^|$root/|" >"$out/files.f"

declare -A title=(
  [generation]="probe_generation"
  [bloom]="bloom_no_false_negative"
  [bloom_cover]="bloom_check_reached"
  [bloom_datapath]="bloom_datapath_no_negative"
  [bloom_datapath_cover]="bloom_datapath_reached"
  [bloom_datapath_shipped]="bloom_datapath_shipped"
  [order]="one_result_in_order"
  [latency]="latency_bound_64"
)

sby_file=dv/formal/cza_formal.sby
# shellcheck source=dv/formal/sby_tasks.sh
source dv/formal/sby_tasks.sh
run_tasks "the formal tasks"
