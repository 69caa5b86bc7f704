`verilator_config

// the package holds constants and types for every unit and build, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*cza_ct_pkg.sv"

// the synchronised reset clears the flops and also drives the disable iff of the assertions
lint_off -rule SYNCASYNCNET -file "*cza_reset_sync.sv"
