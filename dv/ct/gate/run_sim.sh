#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../../.."
source dv/ct/gate/gate_common.sh
netlist_ready

out=$CT_GATE_DIR/sim
test=${TEST:-established}
mkdir -p "$out"
rm -f "$out/sim" "$out/cells.v" "$out/inlined.v"

# the gzipped Liberty files are unpacked outside the work tree
libraries=()
library_dir=$(mktemp -d)
trap 'rm -rf "$library_dir"' EXIT
for group in AO INVBUF OA SEQ SIMPLE; do
  shopt -s nullglob
  found=("$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
  shopt -u nullglob
  [ "${#found[@]}" -eq 1 ] || fail "no single ASAP7 $group RVT SS Liberty file"
  case ${found[0]} in
    *.gz)
      zcat "${found[0]}" >"$library_dir/$group.lib" || fail "unpacking ${found[0]}"
      libraries+=("$library_dir/$group.lib") ;;
    *) libraries+=("${found[0]}") ;;
  esac
done

# every cell instance is written out as its own statements, because yosys had reached 5 GB
# unfinished when flattening this netlist, and Verilator had not finished after 19 minutes
# with the cells as module instances
SECONDS=0
status=0
GATE_LIBERTY="${libraries[*]}" GATE_CELLS=$out/cells.v \
  timeout 600 yosys -q -l "$out/cells.log" -c dv/ct/gate/cells.tcl >/dev/null 2>&1 || status=$?
[ "$status" -eq 0 ] && [ -s "$out/cells.v" ] || fail "cell models (see $out/cells.log)"
python3 dv/ct/gate/inline_cells.py "$out/cells.v" "$CT_GATE_NETLIST" "$out/inlined.v" \
  >"$out/inline.log" 2>&1 || fail "cell expansion ($(tail -n 1 "$out/inline.log"))"
cells=$(awk '/ cells of / {print $1}' "$out/inline.log")
[ -n "$cells" ] && [ "$cells" -gt 0 ] || fail "no ASAP7 cell in $CT_GATE_NETLIST"
echo "cell expansion ${SECONDS}s, $cells cells"

# the shim stops a build whose testbench configuration differs from the netlist with an
# elaboration $fatal, which Verilator reports as a warning unless it is made an error. the
# C++ of this netlist builds at -O0 in smaller files, the settings that were measured
build_timeout=${BUILD_TIMEOUT:-3600}
build_jobs=${BUILD_JOBS:-2}
SECONDS=0
status=0
timeout "$build_timeout" verilator --binary --timing --assert -Wno-fatal -Werror-USERFATAL \
  -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -CFLAGS "${OPT:--O0}" \
  -j "$build_jobs" --build-jobs "$build_jobs" --output-split "${OUTPUT_SPLIT:-5000}" ${VERILATOR_FLAGS:-} \
  --Mdir "$out" -o sim --top-module cza_ct_tb_top \
  +define+CZA_CT_GATE_BANKS="$CT_GATE_BANKS" +define+CZA_CT_GATE_ROWS="$CT_GATE_ROWS" \
  +define+CZA_CT_GATE_EVENTS="$CT_GATE_EVENTS" +define+CZA_CT_GATE_INFLIGHT="$CT_GATE_INFLIGHT" \
  -GBANKS="$CT_GATE_BANKS" -GROWS="$CT_GATE_ROWS" -GEVENT_FIFO="$CT_GATE_EVENTS" \
  -GINFLIGHT="$CT_GATE_INFLIGHT" \
  -f dv/ct/gate/cza_ct_gate_tb.f "$out/inlined.v" "${macro_models[@]}" \
  >"$out/build.log" 2>&1 || status=$?
[ "$status" -ne 124 ] || fail "gate-level build: time-out after ${build_timeout}s on $cells cells"
[ "$status" -eq 0 ] || fail "gate-level build (see $out/build.log)"
echo "build ${SECONDS}s"

# the same plusargs as the RTL run of the test list
SECONDS=0
status=0
timeout "${RUN_TIMEOUT:-3600}" "$out/sim" +TEST="$test" +verilator+rand+reset+2 +verilator+seed+1 \
  +SEED=1 >"$out/$test.log" 2>&1 || status=$?
echo "run ${SECONDS}s"
grep "^FIGURE\|^ERROR\|^%Error" "$out/$test.log" | head -n 20 || true
[ "$status" -ne 124 ] || fail "$test on the netlist: wall-clock time-out (see $out/$test.log)"
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASS" "$out/$test.log" || grep -q "^TEST FAIL" "$out/$test.log" \
   || grep -q "^%Error" "$out/$test.log"; then
  fail "$test on the netlist (see $out/$test.log)"
fi
echo "PASS $test on the $build_name netlist"
