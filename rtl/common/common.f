rtl/common/sfec_crc_pkg.sv
rtl/common/sfec_ram_1r1w.sv
rtl/common/sfec_ram_1r1w_group.sv
rtl/common/sfec_ram_1r1w_grouped.sv
rtl/common/sfec_ram_1p.sv
rtl/common/sfec_ram_1p_group.sv
rtl/common/sfec_fifo.sv
rtl/common/sfec_ram_fifo.sv
rtl/common/sfec_skid.sv
rtl/common/sfec_divider.sv
rtl/common/sfec_shift_modulo.sv
rtl/common/sfec_burst_split.sv
rtl/common/sfec_chk_handshake.sv
rtl/common/sfec_chk_ring_order.sv
rtl/common/sfec_chk_completion.sv
rtl/common/sfec_dma_client_rd_chk.sv
rtl/common/sfec_dma_client_wr_chk.sv
rtl/common/sfec_fifo_chk.sv
rtl/common/sfec_skid_chk.sv
rtl/common/sfec_ram_1r1w_group_chk.sv
rtl/common/sfec_ram_1p_group_chk.sv
