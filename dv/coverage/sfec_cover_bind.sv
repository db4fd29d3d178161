bind sfec_fifo sfec_cover_fifo u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready)
);

bind sfec_dma_read sfec_cover_dma_read #(
    .NumSlots  (NumSlots),
    .CountWidth(CountWidth)
) u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_count(free_count_q),
    .r_valid   (r_valid),
    .r_ready   (r_ready),
    .r_resp    (r_resp)
);

bind sfec_host_cpl sfec_cover_host_cpl #(
    .NumRings  (NumRings),
    .CountWidth(WindowCountWidth),
    .Window    (Window)
) u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .window_count(window_count_q),
    .halted      (halted_q)
);

bind sfec_harq_track sfec_cover_harq_track u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .older_overlap(older_overlap)
);

bind sfec_ldctl_sched sfec_cover_ldctl_sched #(
    .PackTwo    (PACK_TWO),
    .PackFour   (PACK_FOUR),
    .BypassDepth(BypassDepth)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .block_take   (block_take),
    .pack         (pack),
    .issue        (issue),
    .waiting      ((state == SCHED_DECODE) && gen_valid),
    .window_hit   (window_hit),
    .bypass       (bypass),
    .bypass_source(bypass_source)
);

bind sfec_ldctl_dispatch sfec_cover_ldctl_dispatch #(
    .PackOne(PACK_ONE)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .full              (full),
    .full_pack         (bank_cmd[beat_engine][beat_bank].pack),
    .close_incompatible(close_incompatible),
    .close_hold        (close_hold)
);

bind sfec_polar_build sfec_cover_polar_build u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .done           (done),
    .mode           (mode_q),
    .parity_check   (pc_q),
    .weighted_parity(weight_pc_q)
);

bind sfec_pfront sfec_cover_pfront u_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .checking    (state_q == PLAN_CHECK),
    .fetch_error (fetch_error_q),
    .invalid     (invalid),
    .two_segments(two_segments)
);

bind sfec_penc sfec_cover_penc u_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (code_start),
    .pbch      (pbch_q),
    .coded_bits(coded_bits_q)
);

bind sfec_ldenc_load sfec_cover_ldenc_load u_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .take (take),
    .cmd  (cmd)
);

bind sfec_tbcrc_enc_seg sfec_cover_tbcrc_enc_seg u_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .job_take(job_valid && job_ready),
    .crc_long(job.crc_long)
);
