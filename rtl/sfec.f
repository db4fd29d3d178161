rtl/pkg/sfec_pkg.sv
rtl/pkg/sfec_tables_pkg.sv
-f rtl/common/common.f
rtl/intf/sfec_axil_if.sv
rtl/intf/sfec_axi_if.sv
rtl/intf/sfec_desc_if.sv
rtl/intf/sfec_cpl_if.sv
rtl/intf/sfec_dma_rd_if.sv
rtl/intf/sfec_dma_wr_if.sv
rtl/intf/sfec_cb_if.sv
rtl/intf/sfec_llr_if.sv
rtl/intf/sfec_hd_if.sv
rtl/intf/sfec_evt_if.sv
rtl/intf/sfec_status_if.sv
rtl/intf/sfec_polar_if.sv
-f rtl/host/host.f
-f rtl/dma/dma.f
-f rtl/tbcrc/tbcrc.f
-f rtl/ldrr/ldrr.f
-f rtl/harq/harq.f
-f rtl/ldctl/ldctl.f
-f rtl/ldcore/ldcore.f
-f rtl/ldenc/ldenc.f
-f rtl/tbcrc/tbcrc_enc.f
-f rtl/pscl/pscl.f
-f rtl/pfront/pfront.f
-f rtl/penc/penc.f
rtl/top/sfec_top.sv
rtl/top/sfec_top_chk.sv
