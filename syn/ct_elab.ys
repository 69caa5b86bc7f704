read_slang -f rtl/ct/cza_ct.f --top cza_ct_top --unroll-limit=1000000
hierarchy -check -top cza_ct_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
check -assert -initdrv
