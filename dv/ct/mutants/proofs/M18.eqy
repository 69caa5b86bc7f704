# unit: cza_ct_control_regs
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/ct/cza_ct_pkg.sv @GOLD@/rtl/ct/cza_ct_control_regs.sv @WORK@/gold/wrapper.sv --top cza_ct_control_regs_from_reset
prep -top cza_ct_control_regs_from_reset
flatten

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/ct/cza_ct_pkg.sv @GATE@/rtl/ct/cza_ct_control_regs.sv @WORK@/gate/wrapper.sv --top cza_ct_control_regs_from_reset
prep -top cza_ct_control_regs_from_reset
flatten

# the idle flag differs only until the first clock edge after reset, so every register and the
# reset start stay unmatched, both sides are compared from reset as one partition, and the
# clock is matched because eqy needs one net
[match *]
final-gold-match u_dut.clk_i
gold-nomatch *

[strategy pdr]
use sby
engine abc pdr
