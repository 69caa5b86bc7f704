#!/usr/bin/env bash
# make model: check the Murphi models of the hitless-update protocol with rumur
# (apt package rumur).  Each model is translated, compiled with
# cc -O2 -mcx16 -pthread and run for at most MODEL_TIME_LIMIT seconds (300).
# A model fails unless its verifier exits 0, prints "No error found" (every
# invariant, assertion, liveness property and cover) and finishes in time.
# Build output goes to build/model/ only.
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=$root/build/model
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$out"

command -v rumur > /dev/null || { echo "model: rumur not found (apt-get install rumur)" >&2; exit 1; }

status=0
for m in update_protocol cleanup_pipeline; do
  src=$root/dv/murphi/$m.m
  [[ -f $src ]] || { echo "model $m: FAIL, $src missing" >&2; status=1; continue; }
  rumur --quiet --pack-state off --set-capacity 268435456 --output "$out/$m.c" "$src"
  cc -O2 -mcx16 -pthread -o "$out/$m" "$out/$m.c"
  start=$SECONDS
  rc=0
  timeout "$limit" "$out/$m" > "$out/$m.log" 2>&1 || rc=$?
  secs=$((SECONDS - start))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$m.log" | tail -n 1 || true)
  if [[ $rc -eq 0 ]] && grep -q 'No error found' "$out/$m.log"; then
    echo "model $m: PASS, ${states:-?} in ${secs} s"
  elif [[ $rc -eq 124 ]]; then
    echo "model $m: FAIL, not finished in ${limit} s (cut the model down)" >&2
    status=1
  else
    echo "model $m: FAIL (exit $rc), see $out/$m.log" >&2
    grep -E 'failed|Assertion|deadlock|not hit|read of undefined|liveness' "$out/$m.log" | head -n 5 >&2 || true
    status=1
  fi
done
exit $status
