// Holds a DMA read client that has no unit in this build idle.
module sfec_dma_rd_idle
  import sfec_pkg::*;
(
    sfec_dma_rd_if.client rd
);

  assign rd.req_valid = 1'b0;
  assign rd.req_addr  = '0;
  assign rd.req_len   = '0;
  assign rd.rsp_ready = 1'b1;

endmodule
