// 512-bit AXI4 master shared by every read and write client of the block.
module sfec_dma
  import sfec_pkg::*;
#(
    parameter int unsigned NumSlots = 32,
    parameter int unsigned SlotFloor[NumReadClients] = '{2, 2, 2, 1, 1},
    parameter int unsigned SlotCap[NumReadClients] = '{4, 20, 16, 12, 8},
    parameter int unsigned MaxWrites = 32
) (
    input logic              clk,
    input logic              rst_n,
          sfec_axi_if.master axi,
          sfec_dma_rd_if.dma rd_host,
          sfec_dma_rd_if.dma rd_llr,
          sfec_dma_rd_if.dma rd_harq,
          sfec_dma_rd_if.dma rd_enc,
          sfec_dma_rd_if.dma rd_polar,
          sfec_dma_wr_if.dma wr_host,
          sfec_dma_wr_if.dma wr_harq,
          sfec_dma_wr_if.dma wr_payload,
          sfec_dma_wr_if.dma wr_enc,
          sfec_dma_wr_if.dma wr_pdec,
          sfec_dma_wr_if.dma wr_penc
);

  // PARAMETER CHECKS
  function automatic int unsigned floor_total();
    int unsigned total = 0;
    for (int unsigned c = 0; c < NumReadClients; c++) begin
      total += SlotFloor[c];
    end
    return total;
  endfunction

  function automatic bit caps_legal();
    for (int unsigned c = 0; c < NumReadClients; c++) begin
      if (SlotCap[c] == 0 || SlotCap[c] > NumSlots || SlotCap[c] < SlotFloor[c]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (floor_total() > NumSlots) begin : g_floor_check
    $error("sfec_dma: slot floors exceed the slot count");
  end
  if (!caps_legal()) begin : g_cap_check
    $error("sfec_dma: every slot cap must lie between its floor and the slot count");
  end
  if ((NumSlots & (NumSlots - 1)) != 0 || (MaxWrites & (MaxWrites - 1)) != 0) begin : g_size_check
    $error("sfec_dma: slot and write counts must be powers of two");
  end

  // READ CLIENTS
  logic       [NumReadClients-1:0]                    rd_req_valid;
  logic       [NumReadClients-1:0]                    rd_req_ready;
  beat_addr_t [NumReadClients-1:0]                    rd_req_addr;
  logic       [NumReadClients-1:0][BurstLenWidth-1:0] rd_req_len;
  logic       [NumReadClients-1:0]                    rd_rsp_valid;
  logic       [NumReadClients-1:0]                    rd_rsp_ready;
  beat_t      [NumReadClients-1:0]                    rd_rsp_data;
  logic       [NumReadClients-1:0]                    rd_rsp_last;
  logic       [NumReadClients-1:0]                    rd_rsp_error;

  assign rd_req_valid[RdClientHost]   = rd_host.req_valid;
  assign rd_req_addr[RdClientHost]    = rd_host.req_addr;
  assign rd_req_len[RdClientHost]     = rd_host.req_len;
  assign rd_rsp_ready[RdClientHost]   = rd_host.rsp_ready;
  assign rd_host.req_ready            = rd_req_ready[RdClientHost];
  assign rd_host.rsp_valid            = rd_rsp_valid[RdClientHost];
  assign rd_host.rsp_data             = rd_rsp_data[RdClientHost];
  assign rd_host.rsp_last             = rd_rsp_last[RdClientHost];
  assign rd_host.rsp_error            = rd_rsp_error[RdClientHost];

  assign rd_req_valid[RdClientLlr]    = rd_llr.req_valid;
  assign rd_req_addr[RdClientLlr]     = rd_llr.req_addr;
  assign rd_req_len[RdClientLlr]      = rd_llr.req_len;
  assign rd_rsp_ready[RdClientLlr]    = rd_llr.rsp_ready;
  assign rd_llr.req_ready             = rd_req_ready[RdClientLlr];
  assign rd_llr.rsp_valid             = rd_rsp_valid[RdClientLlr];
  assign rd_llr.rsp_data              = rd_rsp_data[RdClientLlr];
  assign rd_llr.rsp_last              = rd_rsp_last[RdClientLlr];
  assign rd_llr.rsp_error             = rd_rsp_error[RdClientLlr];

  assign rd_req_valid[RdClientHarq]   = rd_harq.req_valid;
  assign rd_req_addr[RdClientHarq]    = rd_harq.req_addr;
  assign rd_req_len[RdClientHarq]     = rd_harq.req_len;
  assign rd_rsp_ready[RdClientHarq]   = rd_harq.rsp_ready;
  assign rd_harq.req_ready            = rd_req_ready[RdClientHarq];
  assign rd_harq.rsp_valid            = rd_rsp_valid[RdClientHarq];
  assign rd_harq.rsp_data             = rd_rsp_data[RdClientHarq];
  assign rd_harq.rsp_last             = rd_rsp_last[RdClientHarq];
  assign rd_harq.rsp_error            = rd_rsp_error[RdClientHarq];

  assign rd_req_valid[RdClientEncode] = rd_enc.req_valid;
  assign rd_req_addr[RdClientEncode]  = rd_enc.req_addr;
  assign rd_req_len[RdClientEncode]   = rd_enc.req_len;
  assign rd_rsp_ready[RdClientEncode] = rd_enc.rsp_ready;
  assign rd_enc.req_ready             = rd_req_ready[RdClientEncode];
  assign rd_enc.rsp_valid             = rd_rsp_valid[RdClientEncode];
  assign rd_enc.rsp_data              = rd_rsp_data[RdClientEncode];
  assign rd_enc.rsp_last              = rd_rsp_last[RdClientEncode];
  assign rd_enc.rsp_error             = rd_rsp_error[RdClientEncode];

  assign rd_req_valid[RdClientPolar]  = rd_polar.req_valid;
  assign rd_req_addr[RdClientPolar]   = rd_polar.req_addr;
  assign rd_req_len[RdClientPolar]    = rd_polar.req_len;
  assign rd_rsp_ready[RdClientPolar]  = rd_polar.rsp_ready;
  assign rd_polar.req_ready           = rd_req_ready[RdClientPolar];
  assign rd_polar.rsp_valid           = rd_rsp_valid[RdClientPolar];
  assign rd_polar.rsp_data            = rd_rsp_data[RdClientPolar];
  assign rd_polar.rsp_last            = rd_rsp_last[RdClientPolar];
  assign rd_polar.rsp_error           = rd_rsp_error[RdClientPolar];

  // WRITE CLIENTS
  logic       [NumWriteClients-1:0]                    wr_aw_valid;
  logic       [NumWriteClients-1:0]                    wr_aw_ready;
  beat_addr_t [NumWriteClients-1:0]                    wr_aw_addr;
  logic       [NumWriteClients-1:0][BurstLenWidth-1:0] wr_aw_len;
  dma_tag_t   [NumWriteClients-1:0]                    wr_aw_tag;
  logic       [NumWriteClients-1:0]                    wr_w_valid;
  logic       [NumWriteClients-1:0]                    wr_w_ready;
  beat_t      [NumWriteClients-1:0]                    wr_w_data;
  strb_t      [NumWriteClients-1:0]                    wr_w_strb;
  logic       [NumWriteClients-1:0]                    wr_b_valid;
  dma_tag_t                                            wr_b_tag;
  logic                                                wr_b_error;

  assign wr_aw_valid[WrClientHost]     = wr_host.aw_valid;
  assign wr_aw_addr[WrClientHost]      = wr_host.aw_addr;
  assign wr_aw_len[WrClientHost]       = wr_host.aw_len;
  assign wr_aw_tag[WrClientHost]       = wr_host.aw_tag;
  assign wr_w_valid[WrClientHost]      = wr_host.w_valid;
  assign wr_w_data[WrClientHost]       = wr_host.w_data;
  assign wr_w_strb[WrClientHost]       = wr_host.w_strb;
  assign wr_host.aw_ready              = wr_aw_ready[WrClientHost];
  assign wr_host.w_ready               = wr_w_ready[WrClientHost];
  assign wr_host.b_valid               = wr_b_valid[WrClientHost];
  assign wr_host.b_tag                 = wr_b_tag;
  assign wr_host.b_error               = wr_b_error;

  assign wr_aw_valid[WrClientHarq]     = wr_harq.aw_valid;
  assign wr_aw_addr[WrClientHarq]      = wr_harq.aw_addr;
  assign wr_aw_len[WrClientHarq]       = wr_harq.aw_len;
  assign wr_aw_tag[WrClientHarq]       = wr_harq.aw_tag;
  assign wr_w_valid[WrClientHarq]      = wr_harq.w_valid;
  assign wr_w_data[WrClientHarq]       = wr_harq.w_data;
  assign wr_w_strb[WrClientHarq]       = wr_harq.w_strb;
  assign wr_harq.aw_ready              = wr_aw_ready[WrClientHarq];
  assign wr_harq.w_ready               = wr_w_ready[WrClientHarq];
  assign wr_harq.b_valid               = wr_b_valid[WrClientHarq];
  assign wr_harq.b_tag                 = wr_b_tag;
  assign wr_harq.b_error               = wr_b_error;

  assign wr_aw_valid[WrClientPayload]  = wr_payload.aw_valid;
  assign wr_aw_addr[WrClientPayload]   = wr_payload.aw_addr;
  assign wr_aw_len[WrClientPayload]    = wr_payload.aw_len;
  assign wr_aw_tag[WrClientPayload]    = wr_payload.aw_tag;
  assign wr_w_valid[WrClientPayload]   = wr_payload.w_valid;
  assign wr_w_data[WrClientPayload]    = wr_payload.w_data;
  assign wr_w_strb[WrClientPayload]    = wr_payload.w_strb;
  assign wr_payload.aw_ready           = wr_aw_ready[WrClientPayload];
  assign wr_payload.w_ready            = wr_w_ready[WrClientPayload];
  assign wr_payload.b_valid            = wr_b_valid[WrClientPayload];
  assign wr_payload.b_tag              = wr_b_tag;
  assign wr_payload.b_error            = wr_b_error;

  assign wr_aw_valid[WrClientEncode]   = wr_enc.aw_valid;
  assign wr_aw_addr[WrClientEncode]    = wr_enc.aw_addr;
  assign wr_aw_len[WrClientEncode]     = wr_enc.aw_len;
  assign wr_aw_tag[WrClientEncode]     = wr_enc.aw_tag;
  assign wr_w_valid[WrClientEncode]    = wr_enc.w_valid;
  assign wr_w_data[WrClientEncode]     = wr_enc.w_data;
  assign wr_w_strb[WrClientEncode]     = wr_enc.w_strb;
  assign wr_enc.aw_ready               = wr_aw_ready[WrClientEncode];
  assign wr_enc.w_ready                = wr_w_ready[WrClientEncode];
  assign wr_enc.b_valid                = wr_b_valid[WrClientEncode];
  assign wr_enc.b_tag                  = wr_b_tag;
  assign wr_enc.b_error                = wr_b_error;

  assign wr_aw_valid[WrClientPolarDec] = wr_pdec.aw_valid;
  assign wr_aw_addr[WrClientPolarDec]  = wr_pdec.aw_addr;
  assign wr_aw_len[WrClientPolarDec]   = wr_pdec.aw_len;
  assign wr_aw_tag[WrClientPolarDec]   = wr_pdec.aw_tag;
  assign wr_w_valid[WrClientPolarDec]  = wr_pdec.w_valid;
  assign wr_w_data[WrClientPolarDec]   = wr_pdec.w_data;
  assign wr_w_strb[WrClientPolarDec]   = wr_pdec.w_strb;
  assign wr_pdec.aw_ready              = wr_aw_ready[WrClientPolarDec];
  assign wr_pdec.w_ready               = wr_w_ready[WrClientPolarDec];
  assign wr_pdec.b_valid               = wr_b_valid[WrClientPolarDec];
  assign wr_pdec.b_tag                 = wr_b_tag;
  assign wr_pdec.b_error               = wr_b_error;

  assign wr_aw_valid[WrClientPolarEnc] = wr_penc.aw_valid;
  assign wr_aw_addr[WrClientPolarEnc]  = wr_penc.aw_addr;
  assign wr_aw_len[WrClientPolarEnc]   = wr_penc.aw_len;
  assign wr_aw_tag[WrClientPolarEnc]   = wr_penc.aw_tag;
  assign wr_w_valid[WrClientPolarEnc]  = wr_penc.w_valid;
  assign wr_w_data[WrClientPolarEnc]   = wr_penc.w_data;
  assign wr_w_strb[WrClientPolarEnc]   = wr_penc.w_strb;
  assign wr_penc.aw_ready              = wr_aw_ready[WrClientPolarEnc];
  assign wr_penc.w_ready               = wr_w_ready[WrClientPolarEnc];
  assign wr_penc.b_valid               = wr_b_valid[WrClientPolarEnc];
  assign wr_penc.b_tag                 = wr_b_tag;
  assign wr_penc.b_error               = wr_b_error;

  // READ ENGINE
  sfec_dma_read #(
      .NumClients(NumReadClients),
      .NumSlots  (NumSlots),
      .SlotFloor (SlotFloor),
      .SlotCap   (SlotCap)
  ) u_read (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr (rd_req_addr),
      .req_len  (rd_req_len),
      .rsp_valid(rd_rsp_valid),
      .rsp_ready(rd_rsp_ready),
      .rsp_data (rd_rsp_data),
      .rsp_last (rd_rsp_last),
      .rsp_error(rd_rsp_error),
      .ar_valid (axi.arvalid),
      .ar_ready (axi.arready),
      .ar_id    (axi.arid),
      .ar_addr  (axi.araddr),
      .ar_len   (axi.arlen),
      .r_valid  (axi.rvalid),
      .r_ready  (axi.rready),
      .r_id     (axi.rid),
      .r_data   (axi.rdata),
      .r_resp   (axi.rresp)
  );

  assign axi.arsize  = AxiSizeBeat;
  assign axi.arburst = AxiBurstIncr;

  // WRITE ENGINE
  sfec_dma_write #(
      .NumClients(NumWriteClients),
      .MaxWrites (MaxWrites)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .aw_valid    (wr_aw_valid),
      .aw_ready    (wr_aw_ready),
      .aw_addr     (wr_aw_addr),
      .aw_len      (wr_aw_len),
      .aw_tag      (wr_aw_tag),
      .w_valid     (wr_w_valid),
      .w_ready     (wr_w_ready),
      .w_data      (wr_w_data),
      .w_strb      (wr_w_strb),
      .b_valid     (wr_b_valid),
      .b_tag       (wr_b_tag),
      .b_error     (wr_b_error),
      .axi_aw_valid(axi.awvalid),
      .axi_aw_ready(axi.awready),
      .axi_aw_id   (axi.awid),
      .axi_aw_addr (axi.awaddr),
      .axi_aw_len  (axi.awlen),
      .axi_w_valid (axi.wvalid),
      .axi_w_ready (axi.wready),
      .axi_w_data  (axi.wdata),
      .axi_w_strb  (axi.wstrb),
      .axi_w_last  (axi.wlast),
      .axi_b_valid (axi.bvalid),
      .axi_b_ready (axi.bready),
      .axi_b_id    (axi.bid),
      .axi_b_resp  (axi.bresp)
  );

  assign axi.awsize  = AxiSizeBeat;
  assign axi.awburst = AxiBurstIncr;

endmodule
