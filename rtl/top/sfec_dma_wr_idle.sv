// Holds a DMA write client that has no unit in this build idle.
module sfec_dma_wr_idle
  import sfec_pkg::*;
(
    sfec_dma_wr_if.client wr
);

  assign wr.aw_valid = 1'b0;
  assign wr.aw_addr  = '0;
  assign wr.aw_len   = '0;
  assign wr.aw_tag   = '0;
  assign wr.w_valid  = 1'b0;
  assign wr.w_data   = '0;
  assign wr.w_strb   = '0;
  assign wr.w_last   = 1'b0;

endmodule
