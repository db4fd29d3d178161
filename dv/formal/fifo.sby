[tasks]
fifo3
fifo4
skid
ram_fifo
ram_fifo_write_behind

[options]
mode prove

[engines]
abc pdr

[script]
fifo3: read_slang -DFORMAL -G Design="fifo" -G Depth=3 sfec_fifo_formal.sv sfec_fifo.sv --top sfec_fifo_formal
fifo4: read_slang -DFORMAL -G Design="fifo" -G Depth=4 sfec_fifo_formal.sv sfec_fifo.sv --top sfec_fifo_formal
skid: read_slang -DFORMAL -G Design="skid" -G Depth=2 sfec_fifo_formal.sv sfec_skid.sv --top sfec_fifo_formal
ram_fifo: read_slang -DFORMAL -G Design="ram_fifo" -G Width=1 -G Depth=2 -G Capacity=5 -G MaxWait=2 sfec_fifo_formal.sv sfec_ram_1r1w.sv sfec_fifo.sv sfec_ram_fifo.sv --top sfec_fifo_formal
ram_fifo_write_behind: read_slang -DFORMAL -G Design="ram_fifo" -G Width=1 -G Depth=2 -G Capacity=5 -G MaxWait=2 -G WriteBehind=1 sfec_fifo_formal.sv sfec_ram_1r1w.sv sfec_fifo.sv sfec_ram_fifo.sv --top sfec_fifo_formal
prep -top sfec_fifo_formal

[files]
sfec_fifo_formal.sv
../../rtl/common/sfec_fifo.sv
../../rtl/common/sfec_skid.sv
../../rtl/common/sfec_ram_1r1w.sv
../../rtl/common/sfec_ram_fifo.sv
