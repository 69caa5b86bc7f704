#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/gate/gate_common.sh "${1:-}"
netlist_ready

cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell
shopt -s nullglob
cell_models=("$cell_dir"/*RVT*.v "$cell_dir"/empty.v)
shopt -u nullglob
[ "${#cell_models[@]}" -ge 6 ] || fail "ASAP7 cell models missing from $cell_dir"

out=$GATE_DIR/reset
cycles=${CYCLES:-1000}
mkdir -p "$out"
rm -f "$out/sim.vvp" "$out/${name}_ports.svh"

python3 dv/gate/reset_ports.py "$block" "$GATE_NETLIST" "$out/${name}_ports.svh" || fail "port header"

# Icarus keeps four-valued state, so every flop and macro word starts unknown
SECONDS=0
status=0
timeout "${BUILD_TIMEOUT:-1800}" iverilog -g2012 -o "$out/sim.vvp" -I "$out" \
  -s "${name}_reset_tb" "$folder/${name}_reset_tb.sv" "$GATE_NETLIST" "${cell_models[@]}" \
  "${macro_models[@]}" >"$out/build.log" 2>&1 || status=$?
[ "$status" -ne 124 ] || fail "Icarus build: time-out after ${BUILD_TIMEOUT:-1800}s"
[ "$status" -eq 0 ] || fail "Icarus build (see $out/build.log)"
echo "build ${SECONDS}s"

SECONDS=0
status=0
timeout "${RUN_TIMEOUT:-1800}" vvp -n "$out/sim.vvp" +CYCLES="$cycles" >"$out/reset.log" 2>&1 || status=$?
echo "run ${SECONDS}s"
grep "^ERROR\|rose\|^STATE" "$out/reset.log" || true
[ "$status" -ne 124 ] || fail "reset check: wall-clock time-out (see $out/reset.log)"
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASS" "$out/reset.log" || grep -q "^TEST FAIL" "$out/reset.log"; then
  fail "reset check (see $out/reset.log)"
fi
echo "PASS $(sed -n 's/^TEST PASS [a-z_]*: //p' "$out/reset.log") after reset on the $build_name netlist"
