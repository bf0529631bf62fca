read_slang -f rtl/chn_acl.f syn/fakeregfile_128x64_bb.sv --top chn_acl_top
hierarchy -check -top chn_acl_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
check -assert
