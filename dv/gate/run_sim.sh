#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/gate/gate_common.sh
netlist_ready

out=$GATE_DIR/sim
rules=${RULES:-64}
mkdir -p "$out"
rm -f "$out/sim" "$out/flat.v"

# testbench parameters for the fields that the wrapper keeps at their shipped values, given
# explicitly because a testbench with two banks starts from the proof build
shipped=$(awk '/CZA_CFG_SHIPPED = /{inside = 1; next} inside && /}/{exit}
               inside {gsub(/[ ,]/, ""); split($0, pair, ":"); print pair[1], pair[2]}' rtl/pkg/cza_pkg.sv)
params=()
for field in rows bloom_words touched_records relocation_depth default_sets cmd_fifo_words \
             rsp_fifo_entries; do
  value=$(awk -v field="$field" '$1 == field {print $2}' <<<"$shipped")
  [[ $value =~ ^[0-9]+$ ]] || fail "no shipped $field in rtl/pkg/cza_pkg.sv"
  params+=("-G${field^^}=$value")
done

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

SECONDS=0
status=0
GATE_LIBERTY="${libraries[*]}" GATE_FLAT=$out/flat.v GATE_FLAT_STAT=$out/flat_stat.txt \
  timeout "${FLATTEN_TIMEOUT:-1800}" yosys -q -l "$out/flatten.log" -c dv/gate/flatten.tcl \
  >/dev/null 2>&1 || status=$?
[ "$status" -ne 124 ] || fail "flat netlist: time-out after ${FLATTEN_TIMEOUT:-1800}s"
[ "$status" -eq 0 ] && [ -s "$out/flat.v" ] || fail "flat netlist (see $out/flatten.log)"
echo "flatten ${SECONDS}s"

# the shim stops a build whose testbench configuration differs from the netlist with an
# elaboration $fatal, which Verilator reports as a warning unless it is made an error
SECONDS=0
status=0
timeout "${BUILD_TIMEOUT:-3600}" verilator --binary --timing --assert -Wno-fatal -Werror-USERFATAL \
  -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -CFLAGS -O1 -j 2 --build-jobs 2 \
  --Mdir "$out" -o sim --top-module cza_tb_top \
  +define+CZA_GATE_TUPLES="$GATE_TUPLES" +define+CZA_GATE_BANKS="$GATE_BANKS" \
  +define+CZA_GATE_CAM="$GATE_CAM" \
  -GTUPLES="$GATE_TUPLES" -GBANKS="$GATE_BANKS" -GCAM_ENTRIES="$GATE_CAM" "${params[@]}" \
  -f dv/gate/cza_gate_tb.f "$out/flat.v" "${macro_models[@]}" \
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
