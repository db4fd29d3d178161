// The DMA testbench takes this copy of the read-side bind, because sfec_cover_bind.sv
// binds units it does not contain.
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
