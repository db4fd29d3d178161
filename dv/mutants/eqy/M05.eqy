[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_host_fetch gold/rtl/pkg/sfec_pkg.sv gold/rtl/intf/sfec_dma_rd_if.sv gold/rtl/intf/sfec_desc_if.sv gold/rtl/common/sfec_fifo.sv gold/rtl/common/sfec_ram_1r1w.sv gold/rtl/common/macros/fakeregfile_32x46.sv gold/rtl/common/macros/fakeregfile_64x64.sv gold/rtl/common/macros/fakeregfile_128x64.sv gold/rtl/host/sfec_host_pkg.sv gold/rtl/host/sfec_host_queue.sv gold/rtl/host/sfec_host_fetch.sv
blackbox sfec_fifo* sfec_host_queue*
prep -top sfec_host_fetch

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_host_fetch rtl/pkg/sfec_pkg.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_desc_if.sv rtl/common/sfec_fifo.sv rtl/common/sfec_ram_1r1w.sv rtl/common/macros/fakeregfile_32x46.sv rtl/common/macros/fakeregfile_64x64.sv rtl/common/macros/fakeregfile_128x64.sv rtl/host/sfec_host_pkg.sv rtl/host/sfec_host_queue.sv rtl/host/sfec_host_fetch.sv
blackbox sfec_fifo* sfec_host_queue*
prep -top sfec_host_fetch

[match sfec_host_fetch]
gold-nomatch limit_queue_q*
gold-nomatch limit_wrap_q*

[strategy sat]
use sat
depth 5

[collect *]
group *
