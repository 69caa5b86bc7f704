[tasks]
order top bmc
latency top bmc
events top bmc
one_slot bank bmc
last_write bank bmc
occupancy bank bmc
bank_cover bank cover
top_cover top cover

[options]
bmc: mode bmc
cover: mode cover
multiclock off
# bounded and not decided: the largest depths that fit the CI budget, see the verification
# document, Proofs
order: depth 24
# no request can pass the latency bound of 2,055 before step 2,065, and a run that deep needs
# about 39 GB at 19 MB a step, so the latency depth is held far below it
latency: depth 100
events: depth 26
one_slot: depth 12
last_write: depth 9
occupancy: depth 12
bank_cover: depth 10
top_cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D CZA_CT_PROVE_ORDER -f files.f --top cza_ct_formal_harness
latency: read_slang -D SYNTHESIS -D CZA_CT_PROVE_LATENCY -D CZA_CT_FORMAL_RESULT_READY -f files.f --top cza_ct_formal_harness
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
# are free values, which leaves the rams and the hash matrix out of the model; free contents
# only add traces, so an upper bound on the latency holds for the real rams as well
order: cutpoint w:dut.hash w:dut.u_cmd_proc.hash
order: cutpoint w:dut.g_bank[0].u_bank.read_data w:dut.g_bank[1].u_bank.read_data
latency: cutpoint w:dut.hash w:dut.u_cmd_proc.hash
latency: cutpoint w:dut.g_bank[0].u_bank.read_data w:dut.g_bank[1].u_bank.read_data
bank: prep -top cza_ct_bank_formal_harness
bank: flatten
opt -fast
opt_clean
stat

[files]
build/ct-formal/files.f
