// Soltau-FEC channel-coding offload, top level with flat AXI ports.
module sfec_top
  import sfec_pkg::*;
#(
    parameter int unsigned Lanes        = NumLanes,
    parameter int unsigned PsclLanes    = sfec_pscl_pkg::DefaultLanes,
    parameter int unsigned PsclMaxLog2N = sfec_pscl_pkg::DefaultMaxLog2N
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // REGISTER PORT
    input  logic  [  RegAddrWidth-1:0] s_axil_awaddr,
    input  logic                       s_axil_awvalid,
    output logic                       s_axil_awready,
    input  logic  [  RegDataWidth-1:0] s_axil_wdata,
    input  logic  [RegDataWidth/8-1:0] s_axil_wstrb,
    input  logic                       s_axil_wvalid,
    output logic                       s_axil_wready,
    output logic  [               1:0] s_axil_bresp,
    output logic                       s_axil_bvalid,
    input  logic                       s_axil_bready,
    input  logic  [  RegAddrWidth-1:0] s_axil_araddr,
    input  logic                       s_axil_arvalid,
    output logic                       s_axil_arready,
    output logic  [  RegDataWidth-1:0] s_axil_rdata,
    output logic  [               1:0] s_axil_rresp,
    output logic                       s_axil_rvalid,
    input  logic                       s_axil_rready,
    // MEMORY PORT
    output logic  [    AxiIdWidth-1:0] m_axi_awid,
    output addr_t                      m_axi_awaddr,
    output logic  [               7:0] m_axi_awlen,
    output logic  [               2:0] m_axi_awsize,
    output logic  [               1:0] m_axi_awburst,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output beat_t                      m_axi_wdata,
    output strb_t                      m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic  [    AxiIdWidth-1:0] m_axi_bid,
    input  logic  [               1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic  [    AxiIdWidth-1:0] m_axi_arid,
    output addr_t                      m_axi_araddr,
    output logic  [               7:0] m_axi_arlen,
    output logic  [               2:0] m_axi_arsize,
    output logic  [               1:0] m_axi_arburst,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic  [    AxiIdWidth-1:0] m_axi_rid,
    input  beat_t                      m_axi_rdata,
    input  logic  [               1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    // INTERRUPTS
    output logic  [      NumRings-1:0] irq
);

  // SIZE CHECKS
  // The list decoder checks its own sizes
  if (Lanes % GroupLanes != 0 || Lanes < GroupLanes || Lanes > NumLanes) begin : g_lanes_check
    $error("Lanes must be a multiple of %0d from %0d to %0d", GroupLanes, GroupLanes, NumLanes);
  end

  // REGISTER PORT
  sfec_axil_if axil ();

  assign axil.awaddr    = s_axil_awaddr;
  assign axil.awvalid   = s_axil_awvalid;
  assign s_axil_awready = axil.awready;
  assign axil.wdata     = s_axil_wdata;
  assign axil.wstrb     = s_axil_wstrb;
  assign axil.wvalid    = s_axil_wvalid;
  assign s_axil_wready  = axil.wready;
  assign s_axil_bresp   = axil.bresp;
  assign s_axil_bvalid  = axil.bvalid;
  assign axil.bready    = s_axil_bready;
  assign axil.araddr    = s_axil_araddr;
  assign axil.arvalid   = s_axil_arvalid;
  assign s_axil_arready = axil.arready;
  assign s_axil_rdata   = axil.rdata;
  assign s_axil_rresp   = axil.rresp;
  assign s_axil_rvalid  = axil.rvalid;
  assign axil.rready    = s_axil_rready;

  // MEMORY PORT
  sfec_axi_if axi ();

  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;

  // UNIT CONNECTIONS
  sfec_desc_if desc_dec ();
  sfec_desc_if desc_enc ();
  sfec_desc_if desc_pdec ();
  sfec_desc_if desc_penc ();
  sfec_cpl_if cpl_dec ();
  sfec_cpl_if cpl_enc ();
  sfec_cpl_if cpl_pdec ();
  sfec_cpl_if cpl_penc ();

  sfec_dma_rd_if rd_host ();
  sfec_dma_rd_if rd_llr ();
  sfec_dma_rd_if rd_harq ();
  sfec_dma_rd_if rd_enc ();
  sfec_dma_rd_if rd_polar ();
  sfec_dma_wr_if wr_host ();
  sfec_dma_wr_if wr_harq ();
  sfec_dma_wr_if wr_payload ();
  sfec_dma_wr_if wr_enc ();
  sfec_dma_wr_if wr_pdec ();
  sfec_dma_wr_if wr_penc ();

  sfec_cb_if cb ();
  sfec_cb_if cb_next ();
  sfec_llr_if llr_recovered ();
  sfec_llr_if llr_combined ();
  sfec_hd_if hd0 ();
  sfec_hd_if hd1 ();
  sfec_evt_if evt_llr ();
  sfec_evt_if evt_harq ();
  sfec_status_if status ();
  sfec_polar_if pol ();
  sfec_eng_if #(.Lanes(Lanes)) eng0 ();
  sfec_eng_if #(.Lanes(Lanes)) eng1 ();

  // HOST AND DMA
  sfec_host u_host (
      .clk      (clk),
      .rst_n    (rst_n),
      .axil     (axil),
      .fetch_rd (rd_host),
      .cpl_wr   (wr_host),
      .desc_dec (desc_dec),
      .desc_enc (desc_enc),
      .desc_pdec(desc_pdec),
      .desc_penc(desc_penc),
      .cpl_dec  (cpl_dec),
      .cpl_enc  (cpl_enc),
      .cpl_pdec (cpl_pdec),
      .cpl_penc (cpl_penc),
      .status   (status),
      .irq      (irq)
  );

  sfec_dma u_dma (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi       (axi),
      .rd_host   (rd_host),
      .rd_llr    (rd_llr),
      .rd_harq   (rd_harq),
      .rd_enc    (rd_enc),
      .rd_polar  (rd_polar),
      .wr_host   (wr_host),
      .wr_harq   (wr_harq),
      .wr_payload(wr_payload),
      .wr_enc    (wr_enc),
      .wr_pdec   (wr_pdec),
      .wr_penc   (wr_penc)
  );

  // LDPC DECODE PATH
  sfec_tbcrc #(
      .Lanes(Lanes)
  ) u_tbcrc (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (desc_dec),
      .cpl       (cpl_dec),
      .cb        (cb),
      .hd0       (hd0),
      .hd1       (hd1),
      .payload_wr(wr_payload),
      .evt_llr   (evt_llr),
      .evt_harq  (evt_harq)
  );

  sfec_ldrr u_ldrr (
      .clk    (clk),
      .rst_n  (rst_n),
      .cb     (cb),
      .cb_next(cb_next),
      .llr_rd (rd_llr),
      .llr_out(llr_recovered),
      .evt    (evt_llr)
  );

  sfec_harq u_harq (
      .clk    (clk),
      .rst_n  (rst_n),
      .cb_next(cb_next),
      .llr_in (llr_recovered),
      .llr_out(llr_combined),
      .harq_rd(rd_harq),
      .harq_wr(wr_harq),
      .evt    (evt_harq),
      .status (status)
  );

  sfec_ldctl #(
      .Lanes(Lanes)
  ) u_ldctl (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_in(llr_combined),
      .hd0   (hd0),
      .hd1   (hd1),
      .status(status),
      .eng0  (eng0),
      .eng1  (eng1)
  );

  sfec_ldcore #(
      .Lanes(Lanes)
  ) u_ldcore0 (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng0)
  );

  sfec_ldcore #(
      .Lanes(Lanes)
  ) u_ldcore1 (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng1)
  );

  // LDPC ENCODE PATH
  sfec_enc_if enc ();

  sfec_tbcrc_enc u_tbcrc_enc (
      .clk       (clk),
      .rst_n     (rst_n),
      .desc      (desc_enc),
      .cpl       (cpl_enc),
      .payload_rd(rd_enc),
      .enc       (enc)
  );

  sfec_ldenc u_ldenc (
      .clk     (clk),
      .rst_n   (rst_n),
      .enc     (enc),
      .coded_wr(wr_enc)
  );

  // POLAR DECODE PATH
  sfec_pfront #(
      .PsclMaxLog2N(PsclMaxLog2N)
  ) u_pfront (
      .clk      (clk),
      .rst_n    (rst_n),
      .desc     (desc_pdec),
      .cpl      (cpl_pdec),
      .llr_rd   (rd_polar),
      .result_wr(wr_pdec),
      .pol      (pol)
  );

  sfec_pscl #(
      .Lanes   (PsclLanes),
      .MaxLog2N(PsclMaxLog2N)
  ) u_pscl (
      .clk  (clk),
      .rst_n(rst_n),
      .pol  (pol)
  );

  // POLAR ENCODE PATH
  sfec_penc u_penc (
      .clk   (clk),
      .rst_n (rst_n),
      .desc  (desc_penc),
      .cpl   (cpl_penc),
      .out_wr(wr_penc)
  );

endmodule
