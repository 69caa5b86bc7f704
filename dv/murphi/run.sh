#!/usr/bin/env bash
# checks a block's Murphi models with rumur (apt package rumur): dv/murphi/run.sh acl|ct [name ...]
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
block=${1:-}
shift || true
limit=${MODEL_TIME_LIMIT:-300}
jobs=${MODEL_JOBS:-2}

# name | model file | constants (name=value ...) | covers that this geometry cannot reach
case $block in
  acl)
    out=$root/build/model
    threads=1
    capacity=268435456
    models=(
      "update_protocol|dv/murphi/update_protocol.m||"
      "cleanup_pipeline|dv/murphi/cleanup_pipeline.m||"
    )
    ;;
  ct)
    # the bank pipeline in several small geometries, each generated from one model by
    # replacing its constants; MODEL_SOURCE replaces the model file for mutation checks
    out=$root/build/ct_model
    threads=2
    capacity=1073741824
    bank=${MODEL_SOURCE:-dv/ct/murphi/bank_pipeline.m}
    models=(
      "twostep|$bank|ROWS=4 SLOTS=1 NK=5 MAP0=672 MAP1=836 FMASK=16 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|no path|three-step|third-level"
      "threestep|$bank|ROWS=4 SLOTS=1 NK=5 MAP0=320 MAP1=580 FMASK=16 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|no path"
      "full|$bank|ROWS=1 SLOTS=1 NK=3 MAP0=0 MAP1=0 MODES=1 COMMANDS=3 FLUSHES=false VERSIONS=false|one-step|two-step|three-step|removed instead|flush"
      "relocation|$bank|ROWS=2 SLOTS=1 NK=4 MAP0=80 MAP1=68 MODES=1 COMMANDS=0 FLUSHES=false VERSIONS=false|two-step|three-step|second-level|third-level|no path|flush"
      "flush|$bank|ROWS=2 SLOTS=1 NK=4 MAP0=80 MAP1=68 FMASK=4 MODES=1 COMMANDS=0 AGING=false VERSIONS=false|two-step|three-step|second-level|third-level|no path"
      "pipeline|$bank|ROWS=2 SLOTS=2 NK=2 MAP0=0 MAP1=4 MODES=2 COMMANDS=0 FLUSHES=false VERSIONS=true|replayed|relocation|removed instead|flush"
      "commands|$bank|ROWS=2 SLOTS=2 NK=2 MAP0=0 MAP1=4 MODES=2 COMMANDS=4 AGING=false FLUSHES=false VERSIONS=true|replayed|relocation|removed instead|flush"
    )
    ;;
  *)
    echo "usage: $0 acl|ct [name ...]" >&2
    exit 2
    ;;
esac
mkdir -p "$out"
cd "$root"

for tool in rumur cc timeout stdbuf; do
  command -v "$tool" >/dev/null || { echo "model: $tool not found (apt-get install rumur gcc)" >&2; exit 1; }
done

# one model: constants replaced, unreachable covers dropped, translated, compiled and run. It
# fails unless its verifier exits 0 and prints "No error found" within the time limit
run_one() {
  local name=$1 source=$2 consts=$3 drop=$4
  local model=$out/$name.m script="" pair
  [[ -f $source ]] || { echo "model $name: FAIL, $source missing" >&2; return 1; }
  for pair in $consts; do
    script+="s/^  ${pair%%=*} : [^;]*;/  ${pair%%=*} : ${pair#*=};/;"
  done
  sed -e "$script" "$source" >"$model"
  [[ -z $drop ]] || sed -i -E "/^cover \"[^\"]*($drop)/d" "$model"
  rumur --quiet --threads "$threads" --pack-state off --set-capacity "$capacity" \
    --output "$out/$name.c" "$model"
  cc -O2 -mcx16 -pthread -o "$out/$name" "$out/$name.c"
  local start=$SECONDS rc=0 secs states
  timeout "$limit" stdbuf -oL "$out/$name" >"$out/$name.log" 2>&1 || rc=$?
  secs=$((SECONDS - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -n 1 || true)
  if [[ $rc -eq 0 ]] && grep -q 'No error found' "$out/$name.log"; then
    echo "model $name: PASS, ${states:-?} in ${secs} s"
  elif [[ $rc -eq 124 ]]; then
    echo "model $name: FAIL, not finished in ${limit} s" >&2
    return 1
  else
    echo "model $name: FAIL (exit $rc), see $out/$name.log" >&2
    grep -E 'failed|Assertion|deadlock|not hit|undefined|liveness' "$out/$name.log" | head -n 5 >&2 || true
    return 1
  fi
}

status=0
pids=()
for entry in "${models[@]}"; do
  IFS='|' read -r name source consts _ <<<"$entry"
  [[ $# -eq 0 || " $* " == *" $name "* ]] || continue
  drop=${entry#"$name|$source|$consts"}
  drop=${drop#|}
  run_one "$name" "$source" "$consts" "$drop" &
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
