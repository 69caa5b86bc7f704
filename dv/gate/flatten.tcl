# cell functions and flops come from the Liberty files, so the netlist becomes yosys primitives
foreach library $::env(GATE_LIBERTY) {
  yosys read_liberty -ignore_miss_func $library
}

# the macro models are compiled beside the flat netlist
yosys read_verilog -lib dv/gate/fakeram7_256x256.v dv/gate/fakeregfile_128x64.v

yosys read_verilog $::env(GATE_NETLIST)
yosys hierarchy -check -top cza_gate_top

# the flow's hierarchical synthesis marks every module keep_hierarchy, which flatten obeys
yosys setattr -mod -unset keep_hierarchy *
yosys flatten -noscopeinfo
yosys opt_clean

# a cell that the Liberty reader could not model would be left as a black box
yosys select -assert-none t:* t:\$* %d t:fakeram7_256x256 %d t:fakeregfile_128x64 %d

yosys tee -o $::env(GATE_FLAT_STAT) stat
yosys write_verilog -noattr $::env(GATE_FLAT)
