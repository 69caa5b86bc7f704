#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
source dv/gate/gate_common.sh "${1:-}"
netlist_ready

out=$GATE_DIR/sim
mkdir -p "$out"
rm -f "$out/sim" "$out/flat.v" "$out/cells.v" "$out/inlined.v"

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

# cell functions come from the Liberty files
SECONDS=0
status=0
case $block in
  acl)
    netlist=$out/flat.v
    GATE_LIBERTY="${libraries[*]}" GATE_FLAT=$netlist GATE_FLAT_STAT=$out/flat_stat.txt \
      timeout "${FLATTEN_TIMEOUT:-1800}" yosys -q -l "$out/flatten.log" -c dv/gate/flatten.tcl \
      >/dev/null 2>&1 || status=$?
    [ "$status" -ne 124 ] || fail "flat netlist: time-out after ${FLATTEN_TIMEOUT:-1800}s"
    [ "$status" -eq 0 ] && [ -s "$netlist" ] || fail "flat netlist (see $out/flatten.log)"
    echo "flatten ${SECONDS}s" ;;
  ct)
    # every cell instance is written out as its own statements, because yosys had reached
    # 5 GB unfinished when flattening this netlist, and Verilator had not finished after 19
    # minutes with the cells as module instances
    netlist=$out/inlined.v
    GATE_LIBERTY="${libraries[*]}" GATE_CELLS=$out/cells.v \
      timeout 600 yosys -q -l "$out/cells.log" -c dv/ct/gate/cells.tcl >/dev/null 2>&1 || status=$?
    [ "$status" -eq 0 ] && [ -s "$out/cells.v" ] || fail "cell models (see $out/cells.log)"
    python3 dv/ct/gate/inline_cells.py "$out/cells.v" "$GATE_NETLIST" "$netlist" \
      >"$out/inline.log" 2>&1 || fail "cell expansion ($(tail -n 1 "$out/inline.log"))"
    cells=$(awk '/ cells of / {print $1}' "$out/inline.log")
    [ -n "$cells" ] && [ "$cells" -gt 0 ] || fail "no ASAP7 cell in $GATE_NETLIST"
    echo "cell expansion ${SECONDS}s, $cells cells" ;;
esac

# the lookup engine's testbench with two banks starts from the proof build, so the fields
# that the gate top keeps at their shipped values are given as testbench parameters. the
# flow table's C++ builds at -O0 in smaller files, the settings that were measured
case $block in
  acl)
    shipped=$(awk '/CZA_CFG_SHIPPED = /{inside = 1; next} inside && /}/{exit}
                   inside {gsub(/[ ,]/, ""); split($0, pair, ":"); print pair[1], pair[2]}' rtl/pkg/cza_pkg.sv)
    for field in rows bloom_words touched_records relocation_depth default_sets cmd_fifo_words \
                 rsp_fifo_entries; do
      value=$(awk -v field="$field" '$1 == field {print $2}' <<<"$shipped")
      [[ $value =~ ^[0-9]+$ ]] || fail "no shipped $field in rtl/pkg/cza_pkg.sv"
      params+=("-G${field^^}=$value")
    done
    tb_top=cza_tb_top
    options=(-CFLAGS "${OPT:--O1}")
    test=${TEST:-line_rate}
    plusargs=(+RULES="${RULES:-64}") ;;
  ct)
    tb_top=cza_ct_tb_top
    options=(-CFLAGS "${OPT:--O0}" --output-split "${OUTPUT_SPLIT:-5000}")
    test=${TEST:-established}
    plusargs=(+SEED=1) ;;
esac

# the shim stops a build whose testbench configuration differs from the netlist with an
# elaboration $fatal, which Verilator reports as a warning unless it is made an error
build_jobs=${BUILD_JOBS:-2}
SECONDS=0
status=0
timeout "${BUILD_TIMEOUT:-3600}" verilator --binary --timing --assert -Wno-fatal -Werror-USERFATAL \
  -Wno-lint -Wno-style --x-assign unique --x-initial unique --timescale 1ns/1ps \
  "${options[@]}" -j "$build_jobs" --build-jobs "$build_jobs" ${VERILATOR_FLAGS:-} \
  --Mdir "$out" -o sim --top-module "$tb_top" "${params[@]}" \
  -f "$folder/${name}_tb.f" "$netlist" "${macro_models[@]}" \
  >"$out/build.log" 2>&1 || status=$?
[ "$status" -ne 124 ] || fail "gate-level build: time-out after ${BUILD_TIMEOUT:-3600}s"
[ "$status" -eq 0 ] || fail "gate-level build (see $out/build.log)"
echo "build ${SECONDS}s"

# the plusargs of the RTL run of the test list
SECONDS=0
status=0
timeout "${RUN_TIMEOUT:-3600}" "$out/sim" +TEST="$test" "${plusargs[@]}" +verilator+rand+reset+2 \
  +verilator+seed+1 >"$out/$test.log" 2>&1 || status=$?
echo "run ${SECONDS}s"
grep "^FIGURE\|^rules loaded\|^keys\|^ERROR\|^%Error" "$out/$test.log" | head -n 20 || true
[ "$status" -ne 124 ] || fail "$test on the netlist: wall-clock time-out (see $out/$test.log)"
if [ "$status" -ne 0 ] || ! grep -q "^TEST PASS" "$out/$test.log" || grep -q "^TEST FAIL" "$out/$test.log" \
   || grep -q "^%Error" "$out/$test.log"; then
  fail "$test on the netlist (see $out/$test.log)"
fi
echo "PASS $test ${plusargs[*]} on the $build_name netlist"
