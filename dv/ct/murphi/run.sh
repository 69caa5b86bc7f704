#!/usr/bin/env bash
# Check the Murphi model of the connection-tracking bank pipeline with rumur
# (apt package rumur) in several small geometries.  Each one is generated from
# bank_pipeline.m by replacing its constants, translated, compiled with
# cc -O2 -mcx16 and run with two threads.  A geometry passes when its verifier
# reports no error and every cover that it can reach is hit.  Output goes to
# build/ct_model/ only.  Arguments select geometries by name, and MODEL_SOURCE
# replaces the model file (for mutation checks).
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)
src=${MODEL_SOURCE:-$root/dv/ct/murphi/bank_pipeline.m}
out=$root/build/ct_model
limit=${MODEL_TIME_LIMIT:-300}
jobs=${MODEL_JOBS:-2}
mkdir -p "$out"

for tool in rumur cc timeout stdbuf; do
  command -v "$tool" > /dev/null || { echo "model: $tool not found (apt-get install rumur gcc)" >&2; exit 1; }
done
[[ -f $src ]] || { echo "model: $src missing" >&2; exit 1; }

# name | constants (name=value ...) | covers that this geometry cannot reach
configs=(
  "twostep|ROWS=4 SLOTS=1 NK=5 MAP0=672 MAP1=836 FMASK=16 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|no path|three-step|third-level"
  "threestep|ROWS=4 SLOTS=1 NK=5 MAP0=320 MAP1=580 FMASK=16 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|no path"
  "full|ROWS=1 SLOTS=1 NK=3 MAP0=0 MAP1=0 MODES=1 COMMANDS=3 FLUSHES=false VERSIONS=false|one-step|two-step|three-step|removed instead|flush"
  "relocation|ROWS=2 SLOTS=1 NK=4 MAP0=80 MAP1=68 MODES=1 COMMANDS=0 FLUSHES=false VERSIONS=false|two-step|three-step|second-level|third-level|no path|flush"
  "flush|ROWS=2 SLOTS=1 NK=4 MAP0=80 MAP1=68 FMASK=4 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|two-step|three-step|second-level|third-level|no path"
  "pipeline|ROWS=2 SLOTS=2 NK=2 MAP0=0 MAP1=4 MODES=2 COMMANDS=0 FLUSHES=false VERSIONS=true|replayed|relocation|removed instead|flush"
  "commands|ROWS=2 SLOTS=2 NK=2 MAP0=0 MAP1=4 MODES=2 COMMANDS=4 AGING=false FLUSHES=false VERSIONS=true|replayed|relocation|removed instead|flush"
)

run_one() {
  local name=$1 consts=$2 drop=$3
  local model=$out/bank_$name.m
  local script=""
  for pair in $consts; do
    script+="s/^  ${pair%%=*} : [^;]*;/  ${pair%%=*} : ${pair#*=};/;"
  done
  sed -e "$script" "$src" > "$model"
  if [[ -n $drop ]]; then
    sed -i -E "/^cover \"[^\"]*($drop)/d" "$model"
  fi
  rumur --quiet --threads 2 --pack-state off --set-capacity 1073741824 --output "$out/bank_$name.c" "$model"
  cc -O2 -mcx16 -pthread -o "$out/bank_$name" "$out/bank_$name.c"
  local start=$SECONDS rc=0
  timeout "$limit" stdbuf -oL "$out/bank_$name" > "$out/bank_$name.log" 2>&1 || rc=$?
  local secs=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/bank_$name.log" | tail -n 1 || true)
  if [[ $rc -eq 0 ]] && grep -q 'No error found' "$out/bank_$name.log"; then
    echo "model $name: PASS, ${states:-?} in ${secs} s"
  elif [[ $rc -eq 124 ]]; then
    echo "model $name: FAIL, not finished in ${limit} s" >&2
    return 1
  else
    echo "model $name: FAIL (exit $rc), see $out/bank_$name.log" >&2
    grep -E 'failed|Assertion|deadlock|not hit|undefined' "$out/bank_$name.log" | head -n 5 >&2 || true
    return 1
  fi
}

status=0
pids=()
for entry in "${configs[@]}"; do
  IFS='|' read -r name consts drop <<< "$entry"
  if [[ $# -gt 0 && " $* " != *" $name "* ]]; then
    continue
  fi
  drop=${entry#"$name|$consts"}
  drop=${drop#|}
  run_one "$name" "$consts" "$drop" &
  pids+=($!)
  if [[ ${#pids[@]} -ge $jobs ]]; then
    wait "${pids[0]}" || status=1
    pids=("${pids[@]:1}")
  fi
done
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status
