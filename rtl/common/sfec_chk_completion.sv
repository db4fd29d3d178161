// Completion records of a ring hold until taken and follow the order of its descriptors.
module sfec_chk_completion
  import sfec_pkg::*;
#(
    parameter int unsigned Depth = 8  // descriptors in flight at most
) (
    input logic        clk,
    input logic        rst_n,
    input logic        desc_valid,
    input logic        desc_ready,
    input ring_index_t desc_index,
    input logic        cpl_valid,
    input logic        cpl_ready,
    input cpl_record_t cpl_record
);

  sfec_chk_handshake #(
      .Width($bits(cpl_record_t))
  ) u_cpl_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cpl_valid),
      .ready  (cpl_ready),
      .payload(cpl_record)
  );

  sfec_chk_ring_order #(
      .Depth(Depth)
  ) u_order_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc_valid(desc_valid),
      .desc_ready(desc_ready),
      .desc_index(desc_index),
      .cpl_valid (cpl_valid),
      .cpl_ready (cpl_ready),
      .cpl_index (cpl_record.desc_index)
  );

endmodule
