[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -DFORMAL sfec_pkg.sv sfec_host_pkg.sv sfec_dma_wr_if.sv sfec_cpl_if.sv sfec_host_cpl.sv sfec_formal_start.sv sfec_host_cpl_formal.sv --top sfec_host_cpl_formal
prep -flatten -top sfec_host_cpl_formal
opt -full
opt_clean -purge

[files]
sfec_formal_start.sv
sfec_host_cpl_formal.sv
../../rtl/pkg/sfec_pkg.sv
../../rtl/host/sfec_host_pkg.sv
../../rtl/intf/sfec_dma_wr_if.sv
../../rtl/intf/sfec_cpl_if.sv
../../rtl/host/sfec_host_cpl.sv
