[tasks]
bmc four
cover four
bmc_wrap wrap
reach_wrap wrap
progress

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
bmc_wrap: mode bmc
bmc_wrap: depth 20
reach_wrap: mode bmc
reach_wrap: depth 20
reach_wrap: expect fail
reach_wrap: vcd_sim on
progress: mode bmc
progress: depth 26

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
four: read_slang -DFORMAL sfec_pkg.sv sfec_host_pkg.sv sfec_dma_rd_if.sv sfec_desc_if.sv sfec_fifo.sv sfec_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_host_queue.sv sfec_host_fetch.sv sfec_formal_start.sv sfec_host_fetch_formal.sv --top sfec_host_fetch_formal
bmc_wrap: read_slang -DFORMAL sfec_pkg.sv sfec_host_pkg.sv sfec_dma_rd_if.sv sfec_desc_if.sv sfec_fifo.sv sfec_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_host_queue.sv sfec_host_fetch.sv sfec_formal_start.sv sfec_host_fetch_formal.sv -G SizeLog2Top=1 -G RingsUsed=4'b0001 -G QueueDepth=2 -G RouteDepth=2 --top sfec_host_fetch_formal
progress: read_slang -DFORMAL sfec_pkg.sv sfec_host_pkg.sv sfec_dma_rd_if.sv sfec_desc_if.sv sfec_fifo.sv sfec_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_host_queue.sv sfec_host_fetch.sv sfec_formal_start.sv sfec_host_fetch_formal.sv -G RingsUsed=4'b0111 --top sfec_host_fetch_formal
reach_wrap: read_slang -DFORMAL -DFORMAL_REACH sfec_pkg.sv sfec_host_pkg.sv sfec_dma_rd_if.sv sfec_desc_if.sv sfec_fifo.sv sfec_ram_1r1w.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv sfec_host_queue.sv sfec_host_fetch.sv sfec_formal_start.sv sfec_host_fetch_formal.sv -G SizeLog2Top=1 -G RingsUsed=4'b0001 -G QueueDepth=2 -G RouteDepth=2 --top sfec_host_fetch_formal
prep -flatten -top sfec_host_fetch_formal
reach_wrap: chformal -assert -remove c:* c:*wrap_delivered %d
progress: chformal -assert -remove c:* c:*ring_progress %d
memory_map
opt -full
opt_clean -purge

[files]
sfec_formal_start.sv
sfec_host_fetch_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/host/sfec_host_pkg.sv
../../rtl/intf/sfec_dma_rd_if.sv
../../rtl/intf/sfec_desc_if.sv
../../rtl/common/sfec_fifo.sv
../../rtl/common/sfec_ram_1r1w.sv
../../rtl/common/macros/fakeregfile_128x64.sv
../../rtl/common/macros/fakeregfile_64x64.sv
../../rtl/common/macros/fakeregfile_32x46.sv
../../rtl/host/sfec_host_queue.sv
../../rtl/host/sfec_host_fetch.sv
