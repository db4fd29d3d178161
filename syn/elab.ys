read_slang -f build/elab/files.f --top sfec_top
hierarchy -check -top sfec_top

# read_slang lowers every process itself and infers latches as cells, so of a proc pass
# only its closing constant folding is left to run, and a process left over fails the check
select -assert-none p:*
opt_expr -keepdc

# check copies a cell's whole port for each bit-level edge it records, so its time grows with
# the square of the width. Wide buffers and multiplexers are cut into 64-bit slices first,
# which keep every bit's drivers, loads and edges.
techmap -map dv/scripts/elab_split.v
check -assert
select -assert-none t:$dlatch t:$sr t:$dlatchsr
