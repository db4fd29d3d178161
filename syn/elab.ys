read_slang -f build/elab/files.f --top sfec_top
hierarchy -check -top sfec_top
proc
check -assert
select -assert-none t:$dlatch t:$sr t:$dlatchsr
