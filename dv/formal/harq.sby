[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16

[engines]
bmc: abc scleanup; bmc3
cover: smtbmc yices

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_harq_pkg.sv sfec_cb_if.sv sfec_llr_if.sv sfec_dma_rd_if.sv sfec_dma_wr_if.sv sfec_evt_if.sv sfec_status_if.sv sfec_fifo.sv sfec_skid.sv sfec_ram_1r1w.sv sfec_ram_1r1w_grouped_formal.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_ram_fifo.sv sfec_burst_split.sv sfec_harq_front.sv sfec_harq_merge.sv sfec_harq_reader.sv sfec_harq_writer.sv sfec_harq_track.sv sfec_harq.sv sfec_harq_formal.sv --top sfec_harq_formal
prep -flatten -top sfec_harq_formal
setundef -zero -init
opt -full
opt_clean -purge
memory_map
opt -full
opt_clean -purge

[files]
sfec_harq_formal.sv
sfec_ram_1r1w_grouped_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/harq/sfec_harq_pkg.sv
../../rtl/intf/sfec_cb_if.sv
../../rtl/intf/sfec_llr_if.sv
../../rtl/intf/sfec_dma_rd_if.sv
../../rtl/intf/sfec_dma_wr_if.sv
../../rtl/intf/sfec_evt_if.sv
../../rtl/intf/sfec_status_if.sv
../../rtl/common/sfec_fifo.sv
../../rtl/common/sfec_skid.sv
../../rtl/common/sfec_ram_1r1w.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/common/sfec_ram_fifo.sv
../../rtl/common/sfec_burst_split.sv
../../rtl/harq/sfec_harq_front.sv
../../rtl/harq/sfec_harq_merge.sv
../../rtl/harq/sfec_harq_reader.sv
../../rtl/harq/sfec_harq_writer.sv
../../rtl/harq/sfec_harq_track.sv
../../rtl/harq/sfec_harq.sv
