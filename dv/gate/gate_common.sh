# sourced by the gate-level run scripts from the repository root

: "${GATE_DIR:?}" "${GATE_NETLIST:?}" "${FLOW_HOME:?}"
: "${GATE_TUPLES:?}" "${GATE_BANKS:?}" "${GATE_CAM:?}"

fail() {
  echo "FAIL $*"
  exit 1
}

# a netlist older than the design would check stale logic
netlist_ready() {
  [ -s "$GATE_NETLIST" ] || fail "no netlist at $GATE_NETLIST (make gate-synth)"
  local file
  for file in $(sed -e 's|//.*||' rtl/cza_acl.f) dv/gate/cza_gate_top.sv; do
    [ "$file" -nt "$GATE_NETLIST" ] && fail "$file is newer than the netlist (make gate-synth)"
  done
  grep -q "^module cza_gate_top" "$GATE_NETLIST" || fail "no cza_gate_top in $GATE_NETLIST"
  return 0
}

macro_models=(dv/gate/fakeram7_256x256.v dv/gate/fakeregfile_128x64.v)
