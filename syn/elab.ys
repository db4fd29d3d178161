read_slang -f build/elab/files.f --top sfec_top
hierarchy -check -top sfec_top

# read_slang lowers every process itself and infers latches as cells, so of a proc pass
# only its closing constant folding is left to run, and a process left over fails the check
select -assert-none p:*
opt_expr -keepdc
check -assert
select -assert-none t:$dlatch t:$sr t:$dlatchsr
