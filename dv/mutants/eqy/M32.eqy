[gold]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_harq_front gold/rtl/pkg/sfec_pkg.sv gold/rtl/common/sfec_fifo.sv gold/rtl/intf/sfec_cb_if.sv gold/rtl/intf/sfec_llr_if.sv gold/rtl/harq/sfec_harq_pkg.sv gold/rtl/harq/sfec_harq_front.sv
blackbox sfec_fifo*
prep -top sfec_harq_front

[gate]
read_slang --best-effort-hierarchy --allow-toplevel-iface-ports --top sfec_harq_front rtl/pkg/sfec_pkg.sv rtl/common/sfec_fifo.sv rtl/intf/sfec_cb_if.sv rtl/intf/sfec_llr_if.sv rtl/harq/sfec_harq_pkg.sv rtl/harq/sfec_harq_front.sv
blackbox sfec_fifo*
prep -top sfec_harq_front

[strategy sat]
use sat
depth 5

[collect *]
group *
