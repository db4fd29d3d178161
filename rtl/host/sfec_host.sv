// Host interface with the registers, descriptor fetch and completion writes of the four rings.
module sfec_host
  import sfec_pkg::*;
  import sfec_host_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           sfec_axil_if.slave          axil,
           sfec_dma_rd_if.client       fetch_rd,
           sfec_dma_wr_if.client       cpl_wr,
           sfec_desc_if.source         desc_dec,
           sfec_desc_if.source         desc_enc,
           sfec_desc_if.source         desc_pdec,
           sfec_desc_if.source         desc_penc,
           sfec_cpl_if.sink            cpl_dec,
           sfec_cpl_if.sink            cpl_enc,
           sfec_cpl_if.sink            cpl_pdec,
           sfec_cpl_if.sink            cpl_penc,
           sfec_status_if.host         status,
    output logic                 [3:0] irq
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned RouteDepth = 16;
  localparam int unsigned WindowLog2 = 4;

  logic        [NumRings-1:0] ring_enable;
  weight_t     [NumRings-1:0] ring_weight;
  size_log2_t  [NumRings-1:0] ring_size_log2;
  beat_addr_t  [NumRings-1:0] desc_base;
  beat_addr_t  [NumRings-1:0] cpl_base;
  ring_index_t [NumRings-1:0] desc_prod;
  ring_index_t [NumRings-1:0] desc_cons;
  ring_index_t [NumRings-1:0] cpl_prod;
  ring_index_t [NumRings-1:0] cpl_cons;
  ring_index_t [NumRings-1:0] cpl_taken;
  logic        [NumRings-1:0] limit_write;
  logic        [NumRings-1:0] ring_clear;
  logic        [NumRings-1:0] ring_halted;
  logic        [NumRings-1:0] cpl_writes_pending;
  logic        [NumRings-1:0] cpl_write_error;

  // REGISTERS
  sfec_host_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .axil              (axil),
      .status            (status),
      .irq               (irq),
      .ring_enable       (ring_enable),
      .ring_weight       (ring_weight),
      .ring_size_log2    (ring_size_log2),
      .desc_base         (desc_base),
      .cpl_base          (cpl_base),
      .desc_prod         (desc_prod),
      .cpl_cons          (cpl_cons),
      .limit_write       (limit_write),
      .ring_clear        (ring_clear),
      .desc_cons         (desc_cons),
      .cpl_prod          (cpl_prod),
      .cpl_taken         (cpl_taken),
      .ring_halted       (ring_halted),
      .cpl_writes_pending(cpl_writes_pending),
      .cpl_write_error   (cpl_write_error)
  );

  // DESCRIPTOR FETCH
  sfec_host_fetch #(
      .QueueDepth(QueueDepth),
      .RouteDepth(RouteDepth)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .fetch_rd      (fetch_rd),
      .desc_dec      (desc_dec),
      .desc_enc      (desc_enc),
      .desc_pdec     (desc_pdec),
      .desc_penc     (desc_penc),
      .ring_enable   (ring_enable),
      .ring_weight   (ring_weight),
      .ring_size_log2(ring_size_log2),
      .desc_base     (desc_base),
      .desc_prod     (desc_prod),
      .cpl_cons      (cpl_cons),
      .limit_write   (limit_write),
      .ring_clear    (ring_clear),
      .ring_halted   (ring_halted),
      .desc_cons     (desc_cons)
  );

  // COMPLETION WRITER
  sfec_host_cpl #(
      .WindowLog2(WindowLog2)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .cpl_wr        (cpl_wr),
      .cpl_dec       (cpl_dec),
      .cpl_enc       (cpl_enc),
      .cpl_pdec      (cpl_pdec),
      .cpl_penc      (cpl_penc),
      .ring_size_log2(ring_size_log2),
      .cpl_base      (cpl_base),
      .ring_clear    (ring_clear),
      .cpl_prod      (cpl_prod),
      .cpl_taken     (cpl_taken),
      .ring_halted   (ring_halted),
      .writes_pending(cpl_writes_pending),
      .write_error   (cpl_write_error)
  );

endmodule
