# sourced by the gate-level run scripts from the repository root, with the block as $1

: "${GATE_DIR:?}" "${GATE_NETLIST:?}" "${GATE_PARAMS:?}" "${FLOW_HOME:?}"

fail() {
  echo "FAIL $*"
  exit 1
}

block=${1:-}
case $block in
  acl)
    name=cza_gate
    folder=dv/gate
    design=rtl/cza_acl.f
    target=gate ;;
  ct)
    name=cza_ct_gate
    folder=dv/ct/gate
    design=rtl/ct/cza_ct.f
    target=ct-gate ;;
  *) fail "block acl or ct, not '$block'" ;;
esac
top=${name}_top

# each NAME=VALUE of GATE_PARAMS is a top parameter and the shim's define of the same name
params=()
values=()
for pair in $GATE_PARAMS; do
  [[ $pair =~ ^[A-Z_]+=[0-9]+$ ]] || fail "GATE_PARAMS word '$pair' is not NAME=VALUE"
  params+=("-G$pair" "+define+${name^^}_$pair")
  values+=("${pair#*=}")
done
build_name=$(IFS=/; echo "${values[*]}")

# a netlist older than the design would check stale logic
netlist_ready() {
  [ -s "$GATE_NETLIST" ] || fail "no netlist at $GATE_NETLIST (make $target-synth)"
  local file
  for file in $(sed -e 's|//.*||' "$design") "$folder/$top.sv"; do
    [ "$file" -nt "$GATE_NETLIST" ] && fail "$file is newer than the netlist (make $target-synth)"
  done
  grep -q "^module $top" "$GATE_NETLIST" || fail "no $top in $GATE_NETLIST"
  return 0
}

macro_models=(dv/gate/fakeram7_256x256.v dv/gate/fakeregfile_128x64.v)
