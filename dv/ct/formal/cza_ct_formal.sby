[tasks]
order top bmc bmc_abc
latency bank_latency prove
latency_dispatch prove
latency_resolve prove
latency_cover bank_latency cover
events top bmc bmc_abc
one_slot bank bmc bmc_smt
last_write bank bmc bmc_smt
occupancy bank bmc bmc_abc
bank_cover bank cover
top_cover top cover

[options]
bmc: mode bmc
prove: mode prove
cover: mode cover
multiclock off
# bounded and not decided: the largest depths that fit the CI budget, see the verification
# document, Proofs
order: depth 24
# induction lengths
latency: depth 14
latency_dispatch: depth 3
latency_resolve: depth 2
latency_cover: depth 40
events: depth 26
one_slot: depth 12
last_write: depth 9
occupancy: depth 12
bank_cover: depth 10
top_cover: depth 26

[engines]
# the bank tasks one_slot and last_write are faster in smtbmc, which needs no AIG
bmc_abc: abc bmc3
bmc_smt: smtbmc yices
prove: smtbmc yices
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D CZA_CT_PROVE_ORDER -f files.f --top cza_ct_formal_harness
latency: read_slang -D SYNTHESIS -D CZA_CT_PROVE_BANK_WAIT -f files.f --top cza_ct_bank_latency_harness
latency_dispatch: read_slang -D SYNTHESIS -D CZA_CT_PROVE_DISPATCH_WAIT -f files.f --top cza_ct_dispatch_latency_harness
latency_resolve: read_slang -D SYNTHESIS -D CZA_CT_PROVE_RESOLVE_WAIT -f files.f --top cza_ct_resolve_latency_harness
latency_cover: read_slang -D SYNTHESIS -D CZA_CT_COVER_BANK_GAP -f files.f --top cza_ct_bank_latency_harness
events: read_slang -D SYNTHESIS -D CZA_CT_PROVE_EVENTS -D CZA_CT_FORMAL_EVENT_READY -f files.f --top cza_ct_formal_harness
one_slot: read_slang -D SYNTHESIS -D CZA_CT_PROVE_ONE_SLOT -f files.f --top cza_ct_bank_formal_harness
last_write: read_slang -D SYNTHESIS -D CZA_CT_PROVE_LAST_WRITE -f files.f --top cza_ct_bank_formal_harness
occupancy: read_slang -D SYNTHESIS -D CZA_CT_PROVE_OCCUPANCY -f files.f --top cza_ct_bank_formal_harness
top_cover: read_slang -D SYNTHESIS -D CZA_CT_COVER_TOP -D CZA_CT_FORMAL_EVENT_READY -f files.f --top cza_ct_formal_harness
bank_cover: read_slang -D SYNTHESIS -D CZA_CT_COVER_BANK -f files.f --top cza_ct_bank_formal_harness
top: prep -top cza_ct_formal_harness
top: flatten
top: cutpoint w:dut.cmd_valid w:dut.cmd w:dut.u_aging.tick_q w:dut.u_aging.advance_q
# the order checks hold for any row and any table contents, so the hashes and the way ram outputs
# are free values, which leaves the rams and the hash matrix out of the model
order: cutpoint w:dut.hash w:dut.command_hash
order: cutpoint w:dut.g_bank[0].u_bank.read_data w:dut.g_bank[1].u_bank.read_data
bank: prep -top cza_ct_bank_formal_harness
bank: flatten
# the bank's timing depends on its rows only through choices that free values also make, so
# the rows are free values and an upper bound on a wait holds for every table content
bank_latency: prep -top cza_ct_bank_latency_harness
bank_latency: flatten
bank_latency: cutpoint w:dut.read_data w:dut.u_read.u_rows w:dut.source_rows w:dut.w_rows
bank_latency: cutpoint w:dut.far_rows w:dut.near_row w:dut.u_events.batch_rows w:dut.room
bank_latency: cutpoint w:dut.update_entry
latency_dispatch: prep -top cza_ct_dispatch_latency_harness
latency_dispatch: flatten
latency_resolve: prep -top cza_ct_resolve_latency_harness
latency_resolve: flatten
opt -fast
opt_clean
stat

[files]
build/ct-formal/files.f
