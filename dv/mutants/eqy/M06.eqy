[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_host_fetch gold/rtl/pkg/sfec_pkg.sv gold/rtl/intf/sfec_dma_rd_if.sv gold/rtl/intf/sfec_desc_if.sv gold/rtl/common/sfec_fifo.sv gold/rtl/host/sfec_host_pkg.sv gold/rtl/host/sfec_host_fetch.sv
blackbox sfec_fifo*
prep -top sfec_host_fetch

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_host_fetch rtl/pkg/sfec_pkg.sv rtl/intf/sfec_dma_rd_if.sv rtl/intf/sfec_desc_if.sv rtl/common/sfec_fifo.sv rtl/host/sfec_host_pkg.sv rtl/host/sfec_host_fetch.sv
blackbox sfec_fifo*
prep -top sfec_host_fetch

[strategy sat]
use sat
depth 5
