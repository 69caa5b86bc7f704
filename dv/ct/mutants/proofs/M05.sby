# unit: cza_ct_relocate
# modules: cza_ct_relocate_search cza_ct_relocate_steps cza_ct_relocate_resident cza_ct_relocate_levels cza_ct_relocate_far cza_ct_relocate
[options]
mode prove
depth 1

[engines]
smtbmc --nopresat bitwuzla

# signals of the same name on both sides are merged, so the mutant's logic reads the
# original's nets, and every value the mutant computes for such a signal is asserted equal to
# the original's. The signals in M05_unmatched.txt keep their own copy on each side. Logic that
# is then identical on both sides folds into one, which also gives each register without reset
# a single power-up value.
[script]
read_slang -D SYNTHESIS --allow-hierarchical-const @GOLD@/rtl/ct/cza_ct_pkg.sv @GOLD@/rtl/ct/cza_ct_bank_pkg.sv @UNIT_GOLD@ @UNIT_GATE@ @WORK@/gold/wrapper.sv @WORK@/gate/wrapper.sv --top cza_ct_relocate_from_reset --top cza_ct_relocate_mutant_from_reset
proc
flatten -nocleanup
opt_clean
equiv_make -blacklist @PROOFS@/M05_unmatched.txt cza_ct_relocate_from_reset cza_ct_relocate_mutant_from_reset miter
hierarchy -top miter
techmap -map @PROOFS@/equiv_assert.il t:$equiv
opt -fast
opt_clean
