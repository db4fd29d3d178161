[tasks]
bmc four_slots
cover four_slots
bmc_two_slots two_slots
reach_two_slots two_slots

[options]
multiclock on
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24
bmc_two_slots: mode bmc
bmc_two_slots: depth 28
reach_two_slots: mode bmc
reach_two_slots: depth 28
reach_two_slots: expect fail
reach_two_slots: vcd_sim on

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
four_slots: read_slang -DFORMAL sfec_pkg.sv sfec_ram_1r1w.sv sfec_ram_1r1w_group.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_skid.sv sfec_dma_arbiter.sv sfec_dma_read.sv sfec_dma_read_formal.sv --top sfec_dma_read_formal
bmc_two_slots: read_slang -DFORMAL sfec_pkg.sv sfec_ram_1r1w.sv sfec_ram_1r1w_group.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_skid.sv sfec_dma_arbiter.sv sfec_dma_read.sv sfec_dma_read_formal.sv -G NumSlots=2 -GFloors='{1,0} -GCaps='{2,2} --top sfec_dma_read_formal
reach_two_slots: read_slang -DFORMAL -DFORMAL_REACH sfec_pkg.sv sfec_ram_1r1w.sv sfec_ram_1r1w_group.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_skid.sv sfec_dma_arbiter.sv sfec_dma_read.sv sfec_dma_read_formal.sv -G NumSlots=2 -GFloors='{1,0} -GCaps='{2,2} --top sfec_dma_read_formal
prep -flatten -top sfec_dma_read_formal
formalff -clk2ff w:formal_step %x:+[CLK] w:formal_step %d
select -assert-none w:formal_step %x:+[CLK] w:formal_step %d
reach_two_slots: chformal -assert -remove c:* c:*reuse_delivered %d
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
