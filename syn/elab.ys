read_slang -f rtl/cza_acl.f --top cza_acl_top --unroll-limit=1000000
hierarchy -check -top cza_acl_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
check -assert -initdrv
