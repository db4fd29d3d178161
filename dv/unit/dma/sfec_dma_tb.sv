// Flat-port wrapper that lets the C++ testbench drive sfec_dma.
module sfec_dma_tb
  import sfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [NumReadClients-1:0]                    rd_req_valid,
    output logic       [NumReadClients-1:0]                    rd_req_ready,
    input  beat_addr_t [NumReadClients-1:0]                    rd_req_addr,
    input  logic       [NumReadClients-1:0][BurstLenWidth-1:0] rd_req_len,
    output logic       [NumReadClients-1:0]                    rd_rsp_valid,
    input  logic       [NumReadClients-1:0]                    rd_rsp_ready,
    output beat_t      [NumReadClients-1:0]                    rd_rsp_data,
    output logic       [NumReadClients-1:0]                    rd_rsp_last,
    output logic       [NumReadClients-1:0]                    rd_rsp_error,

    input  logic       [NumWriteClients-1:0]                    wr_aw_valid,
    output logic       [NumWriteClients-1:0]                    wr_aw_ready,
    input  beat_addr_t [NumWriteClients-1:0]                    wr_aw_addr,
    input  logic       [NumWriteClients-1:0][BurstLenWidth-1:0] wr_aw_len,
    input  dma_tag_t   [NumWriteClients-1:0]                    wr_aw_tag,
    input  logic       [NumWriteClients-1:0]                    wr_w_valid,
    output logic       [NumWriteClients-1:0]                    wr_w_ready,
    input  beat_t      [NumWriteClients-1:0]                    wr_w_data,
    input  strb_t      [NumWriteClients-1:0]                    wr_w_strb,
    input  logic       [NumWriteClients-1:0]                    wr_w_last,
    output logic       [NumWriteClients-1:0]                    wr_b_valid,
    output dma_tag_t   [NumWriteClients-1:0]                    wr_b_tag,
    output logic       [NumWriteClients-1:0]                    wr_b_error,

    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic  [AxiIdWidth-1:0] m_axi_awid,
    output addr_t                  m_axi_awaddr,
    output logic  [           7:0] m_axi_awlen,
    output logic  [           2:0] m_axi_awsize,
    output logic  [           1:0] m_axi_awburst,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output beat_t                  m_axi_wdata,
    output strb_t                  m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic  [AxiIdWidth-1:0] m_axi_bid,
    input  logic  [           1:0] m_axi_bresp,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic  [AxiIdWidth-1:0] m_axi_arid,
    output addr_t                  m_axi_araddr,
    output logic  [           7:0] m_axi_arlen,
    output logic  [           2:0] m_axi_arsize,
    output logic  [           1:0] m_axi_arburst,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic  [AxiIdWidth-1:0] m_axi_rid,
    input  beat_t                  m_axi_rdata,
    input  logic  [           1:0] m_axi_rresp,
    input  logic                   m_axi_rlast
);

  sfec_axi_if axi ();
  sfec_dma_rd_if rd[NumReadClients] ();
  sfec_dma_wr_if wr[NumWriteClients] ();

  // AXI
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready   = m_axi_arready;
  assign m_axi_arid    = axi.arid;
  assign m_axi_araddr  = axi.araddr;
  assign m_axi_arlen   = axi.arlen;
  assign m_axi_arsize  = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign axi.rvalid    = m_axi_rvalid;
  assign m_axi_rready  = axi.rready;
  assign axi.rid       = m_axi_rid;
  assign axi.rdata     = m_axi_rdata;
  assign axi.rresp     = m_axi_rresp;
  assign axi.rlast     = m_axi_rlast;

  // CLIENTS
  for (genvar c = 0; c < NumReadClients; c++) begin : g_read
    assign rd[c].req_valid = rd_req_valid[c];
    assign rd[c].req_addr  = rd_req_addr[c];
    assign rd[c].req_len   = rd_req_len[c];
    assign rd[c].rsp_ready = rd_rsp_ready[c];
    assign rd_req_ready[c] = rd[c].req_ready;
    assign rd_rsp_valid[c] = rd[c].rsp_valid;
    assign rd_rsp_data[c]  = rd[c].rsp_data;
    assign rd_rsp_last[c]  = rd[c].rsp_last;
    assign rd_rsp_error[c] = rd[c].rsp_error;
  end

  for (genvar c = 0; c < NumWriteClients; c++) begin : g_write
    assign wr[c].aw_valid = wr_aw_valid[c];
    assign wr[c].aw_addr  = wr_aw_addr[c];
    assign wr[c].aw_len   = wr_aw_len[c];
    assign wr[c].aw_tag   = wr_aw_tag[c];
    assign wr[c].w_valid  = wr_w_valid[c];
    assign wr[c].w_data   = wr_w_data[c];
    assign wr[c].w_strb   = wr_w_strb[c];
    assign wr[c].w_last   = wr_w_last[c];
    assign wr_aw_ready[c] = wr[c].aw_ready;
    assign wr_w_ready[c]  = wr[c].w_ready;
    assign wr_b_valid[c]  = wr[c].b_valid;
    assign wr_b_tag[c]    = wr[c].b_tag;
    assign wr_b_error[c]  = wr[c].b_error;
  end

  sfec_dma u_dma (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi       (axi),
      .rd_host   (rd[RdClientHost]),
      .rd_llr    (rd[RdClientLlr]),
      .rd_harq   (rd[RdClientHarq]),
      .rd_enc    (rd[RdClientEncode]),
      .rd_polar  (rd[RdClientPolar]),
      .wr_host   (wr[WrClientHost]),
      .wr_harq   (wr[WrClientHarq]),
      .wr_payload(wr[WrClientPayload]),
      .wr_enc    (wr[WrClientEncode]),
      .wr_pdec   (wr[WrClientPolarDec]),
      .wr_penc   (wr[WrClientPolarEnc])
  );

endmodule
