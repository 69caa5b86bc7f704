# sourced by the flow table's gate-level run scripts from the repository root

: "${CT_GATE_DIR:?}" "${CT_GATE_NETLIST:?}" "${FLOW_HOME:?}"
: "${CT_GATE_BANKS:?}" "${CT_GATE_ROWS:?}" "${CT_GATE_EVENTS:?}" "${CT_GATE_INFLIGHT:?}"

fail() {
  echo "FAIL $*"
  exit 1
}

# a netlist older than the design would check stale logic
netlist_ready() {
  [ -s "$CT_GATE_NETLIST" ] || fail "no netlist at $CT_GATE_NETLIST (make ct-gate-synth)"
  local file
  for file in $(sed -e 's|//.*||' rtl/ct/cza_ct.f) dv/ct/gate/cza_ct_gate_top.sv; do
    [ "$file" -nt "$CT_GATE_NETLIST" ] && fail "$file is newer than the netlist (make ct-gate-synth)"
  done
  grep -q "^module cza_ct_gate_top" "$CT_GATE_NETLIST" || fail "no cza_ct_gate_top in $CT_GATE_NETLIST"
  return 0
}

build_name="$CT_GATE_BANKS/$CT_GATE_ROWS/$CT_GATE_EVENTS/$CT_GATE_INFLIGHT"
macro_models=(dv/gate/fakeram7_256x256.v dv/gate/fakeregfile_128x64.v)
