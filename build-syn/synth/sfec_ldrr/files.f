/work/main/rtl/pkg/sfec_pkg.sv
/work/main/rtl/pkg/sfec_tables_pkg.sv
/work/main/rtl/common/sfec_crc_pkg.sv
/work/main/rtl/common/sfec_ram_1r1w.sv
/work/main/rtl/common/sfec_ram_1r1w_group.sv
/work/main/rtl/common/sfec_ram_1r1w_grouped.sv
/work/main/rtl/common/sfec_ram_1p.sv
/work/main/rtl/common/sfec_ram_1p_group.sv
/work/main/rtl/common/sfec_fifo.sv
/work/main/rtl/common/sfec_ram_fifo.sv
/work/main/rtl/common/sfec_skid.sv
/work/main/rtl/common/sfec_divider.sv
/work/main/rtl/common/sfec_shift_modulo.sv
/work/main/rtl/common/sfec_burst_split.sv
/work/main/rtl/intf/sfec_axil_if.sv
/work/main/rtl/intf/sfec_axi_if.sv
/work/main/rtl/intf/sfec_desc_if.sv
/work/main/rtl/intf/sfec_cpl_if.sv
/work/main/rtl/intf/sfec_dma_rd_if.sv
/work/main/rtl/intf/sfec_dma_wr_if.sv
/work/main/rtl/intf/sfec_cb_if.sv
/work/main/rtl/intf/sfec_llr_if.sv
/work/main/rtl/intf/sfec_hd_if.sv
/work/main/rtl/intf/sfec_evt_if.sv
/work/main/rtl/intf/sfec_status_if.sv
/work/main/rtl/intf/sfec_polar_if.sv
/work/main/rtl/host/sfec_host_pkg.sv
/work/main/rtl/host/sfec_host_regs.sv
/work/main/rtl/host/sfec_host_queue.sv
/work/main/rtl/host/sfec_host_fetch.sv
/work/main/rtl/host/sfec_host_cpl.sv
/work/main/rtl/host/sfec_host.sv
/work/main/rtl/dma/sfec_dma_arbiter.sv
/work/main/rtl/dma/sfec_dma_read.sv
/work/main/rtl/dma/sfec_dma_write.sv
/work/main/rtl/dma/sfec_dma.sv
/work/main/rtl/tbcrc/sfec_tbcrc_pkg.sv
/work/main/rtl/tbcrc/sfec_tbcrc_lift.sv
/work/main/rtl/tbcrc/sfec_tbcrc_plan.sv
/work/main/rtl/tbcrc/sfec_tbcrc_emit.sv
/work/main/rtl/tbcrc/sfec_tbcrc_table.sv
/work/main/rtl/tbcrc/sfec_tbcrc_deseg.sv
/work/main/rtl/tbcrc/sfec_tbcrc_combine.sv
/work/main/rtl/tbcrc/sfec_tbcrc_wbuf.sv
/work/main/rtl/tbcrc/sfec_tbcrc.sv
/work/main/rtl/ldrr/sfec_ldrr_pkg.sv
/work/main/rtl/ldrr/sfec_ldrr_fetch.sv
/work/main/rtl/ldrr/sfec_ldrr_setup.sv
/work/main/rtl/ldrr/sfec_ldrr_align.sv
/work/main/rtl/ldrr/sfec_ldrr_transpose.sv
/work/main/rtl/ldrr/sfec_ldrr_walk.sv
/work/main/rtl/ldrr/sfec_ldrr_accum.sv
/work/main/rtl/ldrr/sfec_ldrr_store.sv
/work/main/rtl/ldrr/sfec_ldrr_readout.sv
/work/main/rtl/ldrr/sfec_ldrr.sv
/work/main/rtl/harq/sfec_harq_pkg.sv
/work/main/rtl/harq/sfec_harq_front.sv
/work/main/rtl/harq/sfec_harq_merge.sv
/work/main/rtl/harq/sfec_harq_reader.sv
/work/main/rtl/harq/sfec_harq_writer.sv
/work/main/rtl/harq/sfec_harq_track.sv
/work/main/rtl/harq/sfec_harq.sv
/work/main/rtl/ldctl/sfec_ld_pkg.sv
/work/main/rtl/ldctl/sfec_order_pkg.sv
/work/main/rtl/ldctl/sfec_eng_if.sv
/work/main/rtl/ldctl/sfec_ldctl_gen.sv
/work/main/rtl/ldctl/sfec_ldctl_sched.sv
/work/main/rtl/ldctl/sfec_ldctl_crc.sv
/work/main/rtl/ldctl/sfec_ldctl_out.sv
/work/main/rtl/ldctl/sfec_ldctl_dispatch.sv
/work/main/rtl/ldctl/sfec_ldctl_engine.sv
/work/main/rtl/ldctl/sfec_ldctl.sv
/work/main/rtl/ldcore/sfec_ldcore_shifter.sv
/work/main/rtl/ldcore/sfec_ldcore_bank.sv
/work/main/rtl/ldcore/sfec_ldcore_store.sv
/work/main/rtl/ldcore/sfec_ldcore_cnu.sv
/work/main/rtl/ldcore/sfec_ldcore_update.sv
/work/main/rtl/ldcore/sfec_ldcore.sv
/work/main/rtl/ldenc/sfec_ldenc_pkg.sv
/work/main/rtl/ldenc/sfec_enc_if.sv
/work/main/rtl/ldenc/sfec_ldenc_load.sv
/work/main/rtl/ldenc/sfec_ldenc_code.sv
/work/main/rtl/ldenc/sfec_ldenc_ser.sv
/work/main/rtl/ldenc/sfec_ldenc_out.sv
/work/main/rtl/ldenc/sfec_ldenc_wr.sv
/work/main/rtl/ldenc/sfec_ldenc.sv
/work/main/rtl/tbcrc/sfec_tbcrc_enc_read.sv
/work/main/rtl/tbcrc/sfec_tbcrc_enc_seg.sv
/work/main/rtl/tbcrc/sfec_tbcrc_enc.sv
/work/main/rtl/pscl/sfec_pscl_pkg.sv
/work/main/rtl/pscl/sfec_pscl_load.sv
/work/main/rtl/pscl/sfec_pscl_llr_path.sv
/work/main/rtl/pscl/sfec_pscl_llr.sv
/work/main/rtl/pscl/sfec_pscl_sort.sv
/work/main/rtl/pscl/sfec_pscl_order.sv
/work/main/rtl/pscl/sfec_pscl_paths.sv
/work/main/rtl/pscl/sfec_pscl_beta.sv
/work/main/rtl/pscl/sfec_pscl_out.sv
/work/main/rtl/pscl/sfec_pscl_walk.sv
/work/main/rtl/pscl/sfec_pscl.sv
/work/main/rtl/common/sfec_polar_pkg.sv
/work/main/rtl/common/sfec_polar_build.sv
/work/main/rtl/common/sfec_polar_writer.sv
/work/main/rtl/pfront/sfec_pfront_pkg.sv
/work/main/rtl/pfront/sfec_pfront_fetch.sv
/work/main/rtl/pfront/sfec_pfront_recover.sv
/work/main/rtl/pfront/sfec_pfront_out.sv
/work/main/rtl/pfront/sfec_pfront.sv
/work/main/rtl/penc/sfec_penc_code.sv
/work/main/rtl/penc/sfec_penc.sv
/work/main/rtl/top/sfec_top.sv
