#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/gate/gate_common.sh
netlist_ready

out=$GATE_DIR/sim
rules=${RULES:-64}
mkdir -p "$out"
rm -f "$out/sim"

SECONDS=0
status=0
timeout "${BUILD_TIMEOUT:-3600}" verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -CFLAGS -O1 -j 2 --build-jobs 2 \
  --Mdir "$out" -o sim --top-module cza_tb_top \
  +define+CZA_GATE_TUPLES="$GATE_TUPLES" +define+CZA_GATE_BANKS="$GATE_BANKS" \
  +define+CZA_GATE_CAM="$GATE_CAM" \
  -GTUPLES="$GATE_TUPLES" -GBANKS="$GATE_BANKS" -GCAM_ENTRIES="$GATE_CAM" \
  -f dv/gate/cza_gate_tb.f "$GATE_NETLIST" "${cell_models[@]}" "${macro_models[@]}" \
  >"$out/build.log" 2>&1 || status=$?
[ "$status" -ne 124 ] || fail "gate-level build: time-out after ${BUILD_TIMEOUT:-3600}s"
[ "$status" -eq 0 ] || fail "gate-level build (see $out/build.log)"
echo "build ${SECONDS}s"

SECONDS=0
status=0
timeout "${RUN_TIMEOUT:-3600}" "$out/sim" +TEST=line_rate +RULES="$rules" \
  +verilator+rand+reset+2 +verilator+seed+1 >"$out/line_rate.log" 2>&1 || status=$?
echo "run ${SECONDS}s"
grep "^FIGURE\|^rules loaded\|^keys" "$out/line_rate.log" || true
[ "$status" -ne 124 ] || fail "line_rate on the netlist: wall-clock time-out (see $out/line_rate.log)"
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASS" "$out/line_rate.log" || grep -q "^TEST FAIL" "$out/line_rate.log"; then
  fail "line_rate on the netlist (see $out/line_rate.log)"
fi
echo "PASS line_rate +RULES=$rules on the $GATE_TUPLES/$GATE_BANKS/$GATE_CAM netlist"
