# LAYOUT PIECES
# Each piece is named after its build folder and gives the make variables of its layout and
# the flow settings it needs beyond syn/config.mk. Most pieces repair hold to 10 ps over zero,
# because detailed routing took up to 10.3 ps of the 5 ps margin under the present port
# budgets, and 15 or 20 ps where it took more.

# HOST AND DMA
PIECE.sfec_host := SFEC_TOP=sfec_host HOLD_SLACK_MARGIN=10
PIECE.sfec_tbcrc_enc := SFEC_TOP=sfec_tbcrc_enc HOLD_SLACK_MARGIN=10
PIECE.sfec_dma_read := SFEC_TOP=sfec_dma_read HOLD_SLACK_MARGIN=15
PIECE.sfec_dma_write := SFEC_TOP=sfec_dma_write

# TB UNIT
PIECE.sfec_tbcrc_table := SFEC_TOP=sfec_tbcrc_table HOLD_SLACK_MARGIN=10
PIECE.sfec_tbcrc_no_tbcrc_table := SFEC_TOP=sfec_tbcrc SFEC_CUT=sfec_tbcrc_table HOLD_SLACK_MARGIN=10

# RATE RECOVERY
PIECE.sfec_ldrr_transpose := SFEC_TOP=sfec_ldrr_transpose
PIECE.sfec_ldrr_store := SFEC_TOP=sfec_ldrr_store HOLD_SLACK_MARGIN=10
PIECE.sfec_ldrr_align := SFEC_TOP=sfec_ldrr_align HOLD_SLACK_MARGIN=10
PIECE.sfec_ldrr_readout := SFEC_TOP=sfec_ldrr_readout
PIECE.sfec_ldrr_no_ldrr_transpose-ldrr_store-ldrr_align-ldrr_readout := SFEC_TOP=sfec_ldrr \
  SFEC_CUT="sfec_ldrr_transpose sfec_ldrr_store sfec_ldrr_align sfec_ldrr_readout" HOLD_SLACK_MARGIN=15

# HARQ
# The merge's first layout missed WC setup by 39.1 ps, so its repair aims 150 ps over zero.
# Aiming 10 ps over zero for hold, it missed BC hold by 0.5 ps.
PIECE.sfec_harq_merge := SFEC_TOP=sfec_harq_merge SETUP_SLACK_MARGIN=150 HOLD_SLACK_MARGIN=15
PIECE.sfec_harq_track := SFEC_TOP=sfec_harq_track HOLD_SLACK_MARGIN=10
PIECE.sfec_harq_writer_no_u_buffer := SFEC_TOP=sfec_harq_writer SFEC_CUT=u_buffer
PIECE.sfec_ram_fifo_Width_64_Depth_1024_GroupWidth_64_GroupDepth_512_WriteBehind_1 := \
  SFEC_TOP=sfec_ram_fifo SFEC_PARAMETERS="Width 64 Depth 1024 GroupWidth 64 GroupDepth 512 WriteBehind 1"
# The rest overflowed in global routing at 40% utilization and again where the macro placer
# set its tiles 4 um apart beside the pins, so it takes a larger die and 6 um halos.
# Detailed routing took 13 ps of hold from its command-queue inputs after a repair to 10 ps.
PIECE.sfec_harq_no_harq_merge-harq_track-harq_writer := SFEC_TOP=sfec_harq \
  SFEC_CUT="sfec_harq_merge sfec_harq_track sfec_harq_writer" CORE_UTILIZATION=25 \
  PLACE_PINS_ARGS="-min_distance 2 -min_distance_in_tracks" MACRO_PLACE_HALO="6 6" HOLD_SLACK_MARGIN=20

# LDPC CONTROL AND ENGINE
PIECE.sfec_ldctl_engine_Lanes_32 := SFEC_TOP=sfec_ldctl_engine SFEC_PARAMETERS="Lanes 32" HOLD_SLACK_MARGIN=10
# The dispatch's 4,287 ports outnumber the pin positions at 40%, and its hold repair needs
# buffers for about 90% of its instances.
PIECE.sfec_ldctl_32_no_ldctl_engine := SFEC_TOP=sfec_ldctl SFEC_LANES=32 SFEC_CUT=sfec_ldctl_engine \
  CORE_UTILIZATION=25 HOLD_BUFFER_PERCENT=100 HOLD_SLACK_MARGIN=10
PIECE.sfec_ldcore_32 := SFEC_TOP=sfec_ldcore SFEC_LANES=32 HOLD_SLACK_MARGIN=10

# LDPC ENCODER
PIECE.sfec_ldenc_code_no_ldcore_shifter := SFEC_TOP=sfec_ldenc_code SFEC_CUT=sfec_ldcore_shifter \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_ldcore_shifter_Width_1 := SFEC_TOP=sfec_ldcore_shifter SFEC_PARAMETERS="Width 1" HOLD_SLACK_MARGIN=10
PIECE.sfec_ldenc_out := SFEC_TOP=sfec_ldenc_out PLACE_PINS_ARGS="-min_distance 2 -min_distance_in_tracks" \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_ldenc_load := SFEC_TOP=sfec_ldenc_load HOLD_SLACK_MARGIN=10
PIECE.sfec_ldenc_no_ldenc_code-ldenc_out-ldenc_load := SFEC_TOP=sfec_ldenc \
  SFEC_CUT="sfec_ldenc_code sfec_ldenc_out sfec_ldenc_load" HOLD_SLACK_MARGIN=10

# POLAR FRONT END
PIECE.sfec_polar_build := SFEC_TOP=sfec_polar_build HOLD_SLACK_MARGIN=10
PIECE.sfec_pfront_recover_no_u_columns := SFEC_TOP=sfec_pfront_recover SFEC_CUT=u_columns HOLD_SLACK_MARGIN=10
PIECE.sfec_ram_1r1w_Width_15_Depth_256 := SFEC_TOP=sfec_ram_1r1w SFEC_PARAMETERS="Width 15 Depth 256" \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_pfront_no_polar_build-pfront_recover := SFEC_TOP=sfec_pfront \
  SFEC_CUT="sfec_polar_build sfec_pfront_recover" HOLD_SLACK_MARGIN=10

# LIST DECODER
PIECE.sfec_pscl_llr_path_Lanes_16_MaxLog2N_8 := SFEC_TOP=sfec_pscl_llr_path SFEC_PARAMETERS="Lanes 16 MaxLog2N 8"
PIECE.sfec_pscl_llr_Lanes_8_MaxLog2N_8 := SFEC_TOP=sfec_pscl_llr SFEC_PARAMETERS="Lanes 8 MaxLog2N 8" \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_pscl_paths_Lanes_16_MaxLog2N_8_no_pscl_sort := SFEC_TOP=sfec_pscl_paths \
  SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" SFEC_CUT=sfec_pscl_sort HOLD_SLACK_MARGIN=10
PIECE.sfec_pscl_sort := SFEC_TOP=sfec_pscl_sort
PIECE.sfec_pscl_beta_Lanes_16_MaxLog2N_8 := SFEC_TOP=sfec_pscl_beta SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_pscl_load_Lanes_16_MaxLog2N_8 := SFEC_TOP=sfec_pscl_load SFEC_PARAMETERS="Lanes 16 MaxLog2N 8" \
  HOLD_SLACK_MARGIN=10
PIECE.sfec_pscl_order_Lanes_16 := SFEC_TOP=sfec_pscl_order SFEC_PARAMETERS="Lanes 16"
# The rest's 11,126 ports outnumber the pin positions at 40%.
PIECE.sfec_pscl_16_8_no_pscl_llr-pscl_paths-pscl_beta-pscl_load-pscl_order := SFEC_TOP=sfec_pscl \
  SFEC_PSCL_LANES=16 SFEC_PSCL_LOG2N=8 \
  SFEC_CUT="sfec_pscl_llr sfec_pscl_paths sfec_pscl_beta sfec_pscl_load sfec_pscl_order" \
  CORE_UTILIZATION=20 HOLD_SLACK_MARGIN=10

# POLAR ENCODER
PIECE.sfec_polar_build_MaxLog2N_9_Lanes_16 := SFEC_TOP=sfec_polar_build SFEC_PARAMETERS="MaxLog2N 9 Lanes 16" \
  HOLD_SLACK_MARGIN=15
PIECE.sfec_penc_code_no_polar_build := SFEC_TOP=sfec_penc_code SFEC_CUT=sfec_polar_build HOLD_SLACK_MARGIN=10
PIECE.sfec_penc_no_penc_code := SFEC_TOP=sfec_penc SFEC_CUT=sfec_penc_code
