# unit: cza_ct_maint_slot
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/ct/cza_ct_pkg.sv @GOLD@/rtl/ct/cza_ct_maint_slot.sv @WORK@/gold/wrapper.sv --top cza_ct_maint_slot_from_reset
prep -top cza_ct_maint_slot_from_reset
flatten

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/ct/cza_ct_pkg.sv @GATE@/rtl/ct/cza_ct_maint_slot.sv @WORK@/gate/wrapper.sv --top cza_ct_maint_slot_from_reset
prep -top cza_ct_maint_slot_from_reset
flatten

# the slot, its premise counter and the reset start stay unmatched, so that both sides are
# compared from reset as one partition, and the clock is matched because eqy needs one net
[match *]
final-gold-match u_dut.clk_i
gold-nomatch *

[strategy pdr]
use sby
engine abc pdr
