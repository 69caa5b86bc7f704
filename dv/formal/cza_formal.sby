[tasks]
generation lookup bmc
bloom load bmc
bloom_cover load cover
bloom_datapath datapath prove
bloom_datapath_cover datapath cover
bloom_datapath_shipped datapath prove
order lookup bmc
latency lookup bmc

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
multiclock off
generation: depth 24
# bounded and not decided: the largest depth that fits the CI budget, see doc/verification.rst
bloom: depth 15
bloom_cover: depth 45
bloom_datapath: depth 3
bloom_datapath_cover: depth 16
bloom_datapath_shipped: depth 3
order: depth 30
latency: depth 75
# the watched age counts from zero at reset and cannot pass 64 before step 66, so the
# earlier steps are unrolled without a check
latency: skip 64

[engines]
lookup: smtbmc bitwuzla
load: smtbmc yices
datapath: smtbmc yices

[script]
generation: read_slang -D SYNTHESIS -D CZA_PROVE_GENERATION -f files.f --top cza_formal_harness
bloom: read_slang -D SYNTHESIS -D CZA_PROVE_BLOOM -f files.f --top cza_bloom_harness
bloom_cover: read_slang -D SYNTHESIS -D CZA_COVER_BLOOM -f files.f --top cza_bloom_harness
bloom_datapath: read_slang -D SYNTHESIS -f files.f --top cza_bloom_datapath_harness
bloom_datapath_cover: read_slang -D SYNTHESIS -D CZA_COVER_BLOOM -f files.f --top cza_bloom_datapath_harness
bloom_datapath_shipped: read_slang -D SYNTHESIS -f files.f --top cza_bloom_datapath_harness -G CFG=cza_pkg::CZA_CFG_SHIPPED
order: read_slang -D SYNTHESIS -D CZA_PROVE_ORDER -f files.f --top cza_formal_harness
latency: read_slang -D SYNTHESIS -D CZA_PROVE_LATENCY -D CZA_FORMAL_READY -D CZA_FORMAL_WORST -f files.f --top cza_formal_harness
lookup: prep -top cza_formal_harness
lookup: flatten
lookup: cutpoint w:dut.generation w:dut.init_busy w:dut.tuple_cfg w:dut.positive w:dut.hash
lookup: cutpoint w:dut.bloom_write_valid w:dut.default_write_valid w:dut.cam_write_valid
lookup: cutpoint w:dut.cam_write w:dut.default_write w:dut.bank_req_valid w:dut.bank_req
lookup: cutpoint w:dut.cam_result w:dut.default_action
load: prep -top cza_bloom_harness
load: cutpoint w:u_update_engine.cmd_valid w:u_update_engine.cmd w:u_update_engine.rsp_ready
load: cutpoint w:u_update_engine.init_busy w:u_update_engine.init_bloom_valid
load: cutpoint w:u_update_engine.counter_clear_valid w:u_update_engine.init_default_valid
load: cutpoint w:u_update_engine.u_processor.u_table_update.hash
datapath: prep -top cza_bloom_datapath_harness
# the datapath proofs keep their RAMs as memories, which smtbmc gives the solver as arrays
lookup: memory_map
load: memory_map
bloom_datapath_cover: memory_map
opt -fast
splitcells
opt -fast
opt_clean
stat

[files]
build/formal/files.f
