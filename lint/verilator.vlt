`verilator_config

// the package holds constants and types for every unit and build; each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*cza_pkg.sv"

// assertions sample the asynchronous reset in their disable iff clause
lint_off -rule SYNCASYNCNET
