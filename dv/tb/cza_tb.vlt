`verilator_config

// shared entry-compare code
// A module's code is emitted once for all its instances only where the copies are identical.
// The ports stay variables so that no bank's code reads its parent's nets, and the FIFO stays a
// module of its own because its inlined function gets temporaries numbered per bank.
public_flat_rw -module "cza_entry_compare" -var "*_i"
public_flat_rw -module "cza_entry_compare" -var "rst_ni"
no_inline -module "cza_fifo"
