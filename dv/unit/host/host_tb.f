rtl/pkg/sfec_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_sim.f
rtl/intf/sfec_axil_if.sv
rtl/intf/sfec_dma_rd_if.sv
rtl/intf/sfec_dma_wr_if.sv
rtl/intf/sfec_desc_if.sv
rtl/intf/sfec_cpl_if.sv
rtl/intf/sfec_status_if.sv
-f rtl/host/host.f
dv/unit/host/sfec_host_tb.sv
