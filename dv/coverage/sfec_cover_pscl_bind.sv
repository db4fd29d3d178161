bind sfec_pscl_paths sfec_cover_pscl_paths u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .update     (update),
    .update_kind(update_kind)
);

bind sfec_pscl_sort sfec_cover_pscl_sort u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .commit         (select_stage),
    .fork_step      (select_fork),
    .metric         (select_metric),
    .valid          (select_valid),
    .rank           (select_rank),
    .smallest       (smallest),
    .survivor_valid (survivor_valid),
    .survivor_source(survivor_source)
);
