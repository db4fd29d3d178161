[tasks]
bmc
cover

[options]
multiclock on
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_ram_1r1w.sv sfec_ram_1r1w_group.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_skid.sv sfec_dma_arbiter.sv sfec_dma_read.sv sfec_dma_read_formal.sv --top sfec_dma_read_formal
prep -flatten -top sfec_dma_read_formal
formalff -clk2ff w:formal_step %x:+[CLK] w:formal_step %d
select -assert-none w:formal_step %x:+[CLK] w:formal_step %d
splitcells
opt -full
opt_clean -purge
opt_mem
memory_collect
opt -full

[files]
sfec_dma_read_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/common/sfec_ram_1r1w.sv
../../rtl/common/sfec_ram_1r1w_group.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/sfec_skid.sv
../../rtl/dma/sfec_dma_arbiter.sv
../../rtl/dma/sfec_dma_read.sv
