read_slang -f build/elab/files.f --top sfec_top
hierarchy -check -top sfec_top

# read_slang lowers every process itself and infers latches as cells, so no proc pass is
# run over the flattened design, and a process left over fails the check
select -assert-none p:*
check -assert
select -assert-none t:$dlatch t:$sr t:$dlatchsr
