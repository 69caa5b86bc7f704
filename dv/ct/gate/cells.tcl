# cell functions and flops come from the Liberty files, one module per cell
foreach library $::env(GATE_LIBERTY) {
  yosys read_liberty -ignore_miss_func $library
}

yosys write_verilog -noattr $::env(GATE_CELLS)
