# unit: cza_ct_bank_issue
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/ct/cza_ct_pkg.sv @GOLD@/rtl/ct/cza_ct_bank_pkg.sv @GOLD@/rtl/ct/cza_ct_bank_issue.sv @WORK@/gold/wrapper.sv --top cza_ct_bank_issue_from_reset -G CFG=cza_ct_pkg::CT_CFG_PROOF
prep -top cza_ct_bank_issue_from_reset
flatten

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/ct/cza_ct_pkg.sv @GATE@/rtl/ct/cza_ct_bank_pkg.sv @GATE@/rtl/ct/cza_ct_bank_issue.sv @WORK@/gate/wrapper.sv --top cza_ct_bank_issue_from_reset -G CFG=cza_ct_pkg::CT_CFG_PROOF
prep -top cza_ct_bank_issue_from_reset
flatten

# the candidate's valid flag differs while nothing is taken, so only the ports and the registers
# are matched and the outputs are compared as one partition
[match *]
final-gold-match started_q
final-gold-match u_dut.scan_turn
final-gold-match /[a-z0-9_]+_[io]/
gold-nomatch *

[partition *]
merge /[a-z0-9_]+_[io]/

[strategy sat]
use sat
depth 1
