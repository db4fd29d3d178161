// AXI master and DMA client rules, bound into sfec_dma.
module sfec_dma_chk
  import sfec_pkg::*;
#(
    parameter int unsigned NumSlots = 32,
    parameter int unsigned SlotFloor[NumReadClients] = '{2, 2, 2, 1, 1},
    parameter int unsigned SlotCap[NumReadClients] = '{4, 20, 16, 12, 8},
    parameter int unsigned MaxWrites = 32,
    localparam int unsigned CountWidth = $clog2(NumSlots + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
          sfec_axi_if.master                      axi,
          sfec_dma_rd_if.dma                      rd_host,
          sfec_dma_rd_if.dma                      rd_llr,
          sfec_dma_rd_if.dma                      rd_harq,
          sfec_dma_rd_if.dma                      rd_enc,
          sfec_dma_rd_if.dma                      rd_polar,
          sfec_dma_wr_if.dma                      wr_host,
          sfec_dma_wr_if.dma                      wr_harq,
          sfec_dma_wr_if.dma                      wr_payload,
          sfec_dma_wr_if.dma                      wr_enc,
          sfec_dma_wr_if.dma                      wr_pdec,
          sfec_dma_wr_if.dma                      wr_penc,
    input logic              [      NumSlots-1:0] slot_free,
    input logic              [    CountWidth-1:0] slots_held  [NumReadClients],
    input logic              [NumReadClients-1:0] issue_grant,
    input logic              [NumReadClients-1:0] return_grant
);

  localparam int unsigned ListDepth = 64;
  localparam int unsigned ListWidth = $clog2(ListDepth);
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned PageBeats = 64;
  localparam int unsigned MaxDataWait = 3;  // cycles a write client may keep W waiting

  typedef logic [ListWidth-1:0] list_ptr_t;
  typedef logic signed [ListWidth+1:0] lead_t;

  function automatic logic within_page(logic [5:0] page_offset, logic [7:0] len);
    return 8'(page_offset) + len < 8'(PageBeats);
  endfunction

  function automatic logic ranges_overlap(addr_t a_addr, logic [7:0] a_len, addr_t b_addr,
                                          logic [7:0] b_len);
    logic [AddrWidth:0] a_end;
    logic [AddrWidth:0] b_end;
    a_end = (AddrWidth + 1)'(a_addr) + (((AddrWidth + 1)'(a_len) + 1'b1) << BeatBytesLog2);
    b_end = (AddrWidth + 1)'(b_addr) + (((AddrWidth + 1)'(b_len) + 1'b1) << BeatBytesLog2);
    return ((AddrWidth + 1)'(a_addr) < b_end) && ((AddrWidth + 1)'(b_addr) < a_end);
  endfunction


  // CLIENT SIGNALS
  logic       [ NumReadClients-1:0]                    rd_req_valid;
  logic       [ NumReadClients-1:0]                    rd_req_ready;
  beat_addr_t [ NumReadClients-1:0]                    rd_req_addr;
  logic       [ NumReadClients-1:0][BurstLenWidth-1:0] rd_req_len;
  logic       [ NumReadClients-1:0]                    rd_rsp_valid;
  logic       [ NumReadClients-1:0]                    rd_rsp_ready;
  beat_t      [ NumReadClients-1:0]                    rd_rsp_data;
  logic       [ NumReadClients-1:0]                    rd_rsp_last;
  logic       [ NumReadClients-1:0]                    rd_rsp_error;
  logic       [NumWriteClients-1:0]                    wr_aw_valid;
  logic       [NumWriteClients-1:0]                    wr_aw_ready;
  beat_addr_t [NumWriteClients-1:0]                    wr_aw_addr;
  logic       [NumWriteClients-1:0][BurstLenWidth-1:0] wr_aw_len;
  dma_tag_t   [NumWriteClients-1:0]                    wr_aw_tag;
  logic       [NumWriteClients-1:0]                    wr_w_valid;
  logic       [NumWriteClients-1:0]                    wr_w_ready;
  logic       [NumWriteClients-1:0]                    wr_w_last;
  logic       [NumWriteClients-1:0]                    wr_b_valid;
  dma_tag_t   [NumWriteClients-1:0]                    wr_b_tag;

  assign rd_req_valid = {
    rd_polar.req_valid, rd_enc.req_valid, rd_harq.req_valid, rd_llr.req_valid, rd_host.req_valid
  };
  assign rd_req_ready = {
    rd_polar.req_ready, rd_enc.req_ready, rd_harq.req_ready, rd_llr.req_ready, rd_host.req_ready
  };
  assign rd_req_addr = {
    rd_polar.req_addr, rd_enc.req_addr, rd_harq.req_addr, rd_llr.req_addr, rd_host.req_addr
  };
  assign rd_req_len = {
    rd_polar.req_len, rd_enc.req_len, rd_harq.req_len, rd_llr.req_len, rd_host.req_len
  };
  assign rd_rsp_valid = {
    rd_polar.rsp_valid, rd_enc.rsp_valid, rd_harq.rsp_valid, rd_llr.rsp_valid, rd_host.rsp_valid
  };
  assign rd_rsp_ready = {
    rd_polar.rsp_ready, rd_enc.rsp_ready, rd_harq.rsp_ready, rd_llr.rsp_ready, rd_host.rsp_ready
  };
  assign rd_rsp_data = {
    rd_polar.rsp_data, rd_enc.rsp_data, rd_harq.rsp_data, rd_llr.rsp_data, rd_host.rsp_data
  };
  assign rd_rsp_last = {
    rd_polar.rsp_last, rd_enc.rsp_last, rd_harq.rsp_last, rd_llr.rsp_last, rd_host.rsp_last
  };
  assign rd_rsp_error = {
    rd_polar.rsp_error, rd_enc.rsp_error, rd_harq.rsp_error, rd_llr.rsp_error, rd_host.rsp_error
  };

  assign wr_aw_valid = {
    wr_penc.aw_valid,
    wr_pdec.aw_valid,
    wr_enc.aw_valid,
    wr_payload.aw_valid,
    wr_harq.aw_valid,
    wr_host.aw_valid
  };
  assign wr_aw_ready = {
    wr_penc.aw_ready,
    wr_pdec.aw_ready,
    wr_enc.aw_ready,
    wr_payload.aw_ready,
    wr_harq.aw_ready,
    wr_host.aw_ready
  };
  assign wr_aw_addr = {
    wr_penc.aw_addr,
    wr_pdec.aw_addr,
    wr_enc.aw_addr,
    wr_payload.aw_addr,
    wr_harq.aw_addr,
    wr_host.aw_addr
  };
  assign wr_aw_len = {
    wr_penc.aw_len, wr_pdec.aw_len, wr_enc.aw_len, wr_payload.aw_len, wr_harq.aw_len, wr_host.aw_len
  };
  assign wr_aw_tag = {
    wr_penc.aw_tag, wr_pdec.aw_tag, wr_enc.aw_tag, wr_payload.aw_tag, wr_harq.aw_tag, wr_host.aw_tag
  };
  assign wr_w_valid = {
    wr_penc.w_valid,
    wr_pdec.w_valid,
    wr_enc.w_valid,
    wr_payload.w_valid,
    wr_harq.w_valid,
    wr_host.w_valid
  };
  assign wr_w_ready = {
    wr_penc.w_ready,
    wr_pdec.w_ready,
    wr_enc.w_ready,
    wr_payload.w_ready,
    wr_harq.w_ready,
    wr_host.w_ready
  };
  assign wr_w_last = {
    wr_penc.w_last, wr_pdec.w_last, wr_enc.w_last, wr_payload.w_last, wr_harq.w_last, wr_host.w_last
  };
  assign wr_b_valid = {
    wr_penc.b_valid,
    wr_pdec.b_valid,
    wr_enc.b_valid,
    wr_payload.b_valid,
    wr_harq.b_valid,
    wr_host.b_valid
  };
  assign wr_b_tag = {
    wr_penc.b_tag, wr_pdec.b_tag, wr_enc.b_tag, wr_payload.b_tag, wr_harq.b_tag, wr_host.b_tag
  };

  // RESET
  // The memory port is gated with rst_n, and the client handshakes are not: their valids
  // are low from the cycle after a reset cycle, once the flops behind them have cleared.
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi.arvalid && !axi.awvalid && !axi.wvalid)
  else $error("transfer offered during reset");

  a_clients_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> rd_rsp_valid == '0 && wr_b_valid == '0)
  else $error("client response valid after a reset cycle");

  a_ready_high :
  assert property (@(posedge clk) rst_n |-> axi.rready && axi.bready)
  else $error("RREADY or BREADY low outside reset");

  // AXI REQUEST CHANNELS
  sfec_chk_handshake #(
      .Width(AxiIdWidth + AddrWidth + 8 + 3 + 2)
  ) u_ar_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi.arvalid),
      .ready  (axi.arready),
      .payload({axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst})
  );

  sfec_chk_handshake #(
      .Width(AxiIdWidth + AddrWidth + 8 + 3 + 2)
  ) u_aw_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi.awvalid),
      .ready  (axi.awready),
      .payload({axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst})
  );

  sfec_chk_handshake #(
      .Width(DataWidth + StrbWidth + 1)
  ) u_w_handshake (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axi.wvalid),
      .ready  (axi.wready),
      .payload({axi.wdata, axi.wstrb, axi.wlast})
  );

  a_ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n) axi.arvalid |->
      axi.arsize == AxiSizeBeat && axi.arburst == AxiBurstIncr && axi.arlen < 8'(MaxBurstBeats)
      && axi.araddr[BeatBytesLog2-1:0] == '0 && within_page(
      axi.araddr[BeatBytesLog2+:6], axi.arlen
  ) && axi.arid < AxiIdWidth'(NumReadClients))
  else $error("illegal AR burst");

  a_aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n) axi.awvalid |->
      axi.awsize == AxiSizeBeat && axi.awburst == AxiBurstIncr && axi.awlen < 8'(MaxBurstBeats)
      && axi.awaddr[BeatBytesLog2-1:0] == '0 && within_page(
      axi.awaddr[BeatBytesLog2+:6], axi.awlen
  ) && axi.awid < AxiIdWidth'(NumWriteClients))
  else $error("illegal AW burst");

  // AXI READ RESPONSES
  // Reads of one ID return in AR order, so a list per ID gives each R beat its burst.
  logic      [        7:0] ar_len_list  [NumIds] [ListDepth];
  list_ptr_t               ar_head_q    [NumIds];
  list_ptr_t               ar_tail_q    [NumIds];
  logic      [ListWidth:0] ar_count_q   [NumIds];
  logic      [        7:0] r_beat_q     [NumIds];
  logic      [ListWidth:0] reads_open_q;
  logic                    ar_fire;
  logic                    r_fire;
  logic                    r_expected;
  logic                    r_final_beat;

  assign ar_fire = axi.arvalid && axi.arready;
  assign r_fire = axi.rvalid && axi.rready;
  assign r_expected = ar_count_q[axi.rid] != '0;
  assign r_final_beat = r_beat_q[axi.rid] == ar_len_list[axi.rid][ar_head_q[axi.rid]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open_q <= '0;
      for (int unsigned id = 0; id < NumIds; id++) begin
        ar_head_q[id]  <= '0;
        ar_tail_q[id]  <= '0;
        ar_count_q[id] <= '0;
        r_beat_q[id]   <= '0;
      end
    end else begin
      if (ar_fire) begin
        ar_len_list[axi.arid][ar_tail_q[axi.arid]] <= axi.arlen;
        ar_tail_q[axi.arid] <= ar_tail_q[axi.arid] + 1'b1;
      end
      for (int unsigned id = 0; id < NumIds; id++) begin
        ar_count_q[id] <= ar_count_q[id] + (ListWidth + 1)'(ar_fire && axi.arid == AxiIdWidth'(id))
            - (ListWidth + 1)'(r_fire && r_expected && r_final_beat && axi.rid == AxiIdWidth'(id));
      end
      if (r_fire && r_expected) begin
        if (r_final_beat) begin
          r_beat_q[axi.rid]  <= '0;
          ar_head_q[axi.rid] <= ar_head_q[axi.rid] + 1'b1;
        end else begin
          r_beat_q[axi.rid] <= r_beat_q[axi.rid] + 1'b1;
        end
      end
      reads_open_q <= reads_open_q + (ListWidth + 1)'(ar_fire)
          - (ListWidth + 1)'(r_fire && r_expected && r_final_beat);
    end
  end

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_expected)
  else $error("R beat without an outstanding AR of its ID");

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && r_expected |->
      axi.rlast == r_final_beat)
  else $error("RLAST does not mark beat len of the burst");

  a_reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= (ListWidth + 1)'(NumSlots))
  else $error("more reads outstanding than slots");

  // AXI WRITE DATA AND RESPONSES
  // W follows AW order across IDs and may lead its AW. The n-th W burst, closed by WLAST,
  // belongs to the n-th AW, and the burst is complete once both have been transferred.
  // aw_lead_q counts AW handshakes minus W bursts. B follows AW order within an ID.
  logic      [AxiIdWidth-1:0] aw_id_list     [ListDepth];
  logic      [           7:0] aw_len_list    [ListDepth];
  logic      [           7:0] w_len_list     [ListDepth];
  list_ptr_t                  aw_tail_q;
  list_ptr_t                  w_head_q;
  lead_t                      aw_lead_q;
  logic      [           7:0] w_beat_q;
  logic      [   ListWidth:0] b_due_q        [   NumIds];
  logic      [   ListWidth:0] writes_open_q;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       w_burst_end;
  logic                       w_aw_known;
  logic      [           7:0] w_aw_len;
  logic                       burst_complete;
  logic      [AxiIdWidth-1:0] complete_id;
  logic                       b_fire;

  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign w_burst_end = w_fire && axi.wlast;
  assign b_fire = axi.bvalid && axi.bready;

  // AW of the W burst in progress, if it has been transferred by now
  assign w_aw_known = aw_lead_q > 0 || (aw_lead_q == 0 && aw_fire);
  assign w_aw_len = (aw_lead_q > 0) ? aw_len_list[w_head_q] : axi.awlen;

  // Completion comes with the later of AW and WLAST, so at most one burst a cycle
  assign burst_complete = (w_burst_end && w_aw_known) || (aw_fire && aw_lead_q < 0);
  assign complete_id = (aw_lead_q > 0) ? aw_id_list[w_head_q] : axi.awid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_tail_q     <= '0;
      w_head_q      <= '0;
      aw_lead_q     <= '0;
      w_beat_q      <= '0;
      writes_open_q <= '0;
      for (int unsigned id = 0; id < NumIds; id++) b_due_q[id] <= '0;
    end else begin
      if (aw_fire) begin
        aw_id_list[aw_tail_q]  <= axi.awid;
        aw_len_list[aw_tail_q] <= axi.awlen;
        aw_tail_q              <= aw_tail_q + 1'b1;
      end
      if (w_burst_end) begin
        w_len_list[w_head_q] <= w_beat_q;
        w_head_q             <= w_head_q + 1'b1;
        w_beat_q             <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      aw_lead_q <= aw_lead_q + lead_t'(aw_fire) - lead_t'(w_burst_end);
      for (int unsigned id = 0; id < NumIds; id++) begin
        b_due_q[id] <= b_due_q[id]
            + (ListWidth + 1)'(burst_complete && complete_id == AxiIdWidth'(id))
            - (ListWidth + 1)'(b_fire && axi.bid == AxiIdWidth'(id) && b_due_q[id] != '0);
      end
      writes_open_q <= writes_open_q + (ListWidth + 1)'(aw_fire) - (ListWidth + 1)'(b_fire);
    end
  end

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_aw_known |->
      axi.wlast == (w_beat_q == w_aw_len))
  else $error("WLAST does not mark beat len of the burst");

  a_w_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_beat_q == 8'(MaxBurstBeats - 1)
      |-> axi.wlast)
  else $error("W burst runs past the longest burst without WLAST");

  // An AW that comes after W of its burst has started must fit the beats already sent
  a_aw_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && aw_lead_q <= 0 |->
      ((aw_lead_q < 0) ? axi.awlen == w_len_list[aw_tail_q] : axi.awlen >= w_beat_q))
  else $error("AW length does not match the W burst sent ahead of it");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_due_q[axi.bid] != '0)
  else $error("B without a completed write burst of its ID");

  // A burst whose W has gone ahead of its AW holds a tracker entry as well
  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(writes_open_q) + ((aw_lead_q < 0) ? -int'(aw_lead_q) : 0) <= int'(MaxWrites))
  else $error("more writes outstanding than the tracker holds");

  // HARQ READ AFTER WRITE
  // A HARQ read never overlaps a HARQ write still waiting for its B response. HARQ
  // writes are answered in AW order, so the open ones form a queue. A write counts here
  // from its AW on the bus, so one whose W has gone ahead while its AW waits in the skid
  // is not yet seen. The client-side check counts every write from its acceptance.
  addr_t                   harq_addr_list     [ListDepth];
  logic      [        7:0] harq_len_list      [ListDepth];
  list_ptr_t               harq_head_q;
  list_ptr_t               harq_tail_q;
  logic      [ListWidth:0] harq_writes_open_q;
  logic                    harq_overlap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      harq_head_q        <= '0;
      harq_tail_q        <= '0;
      harq_writes_open_q <= '0;
    end else begin
      if (aw_fire && axi.awid == AxiIdWidth'(WrClientHarq)) begin
        harq_addr_list[harq_tail_q] <= axi.awaddr;
        harq_len_list[harq_tail_q]  <= axi.awlen;
        harq_tail_q                 <= harq_tail_q + 1'b1;
      end
      if (b_fire && axi.bid == AxiIdWidth'(WrClientHarq) && harq_writes_open_q != '0) begin
        harq_head_q <= harq_head_q + 1'b1;
      end
      harq_writes_open_q <= harq_writes_open_q
          + (ListWidth + 1)'(aw_fire && axi.awid == AxiIdWidth'(WrClientHarq))
          - (ListWidth + 1)'(b_fire && axi.bid == AxiIdWidth'(WrClientHarq)
          && harq_writes_open_q != '0);
    end
  end

  always_comb begin
    harq_overlap = 1'b0;
    if (axi.awvalid && axi.awid == AxiIdWidth'(WrClientHarq)) begin
      harq_overlap = ranges_overlap(axi.araddr, axi.arlen, axi.awaddr, axi.awlen);
    end
    for (int unsigned offset = 0; offset < ListDepth; offset++) begin
      if (offset < 32'(harq_writes_open_q) && ranges_overlap(
              axi.araddr,
              axi.arlen,
              harq_addr_list[harq_head_q+list_ptr_t'(offset)],
              harq_len_list[harq_head_q+list_ptr_t'(offset)]
          )) begin
        harq_overlap = 1'b1;
      end
    end
  end

  a_harq_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi.arvalid && axi.arid == AxiIdWidth'(RdClientHarq) |-> !harq_overlap)
  else $error("HARQ read overlaps a HARQ write awaiting its B response");

  // READ CLIENTS
  for (genvar c = 0; c < NumReadClients; c++) begin : g_read_client
    logic      [BurstLenWidth-1:0] len_list   [ListDepth];
    list_ptr_t                     head_q;
    list_ptr_t                     tail_q;
    logic      [      ListWidth:0] open_q;
    logic      [BurstLenWidth-1:0] beat_q;
    logic                          req_fire;
    logic                          rsp_fire;
    logic                          final_beat;

    assign req_fire   = rd_req_valid[c] && rd_req_ready[c];
    assign rsp_fire   = rd_rsp_valid[c] && rd_rsp_ready[c];
    assign final_beat = beat_q == len_list[head_q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
        open_q <= '0;
        beat_q <= '0;
      end else begin
        if (req_fire) begin
          len_list[tail_q] <= rd_req_len[c];
          tail_q <= tail_q + 1'b1;
        end
        if (rsp_fire && open_q != '0) begin
          beat_q <= final_beat ? '0 : beat_q + 1'b1;
          if (final_beat) head_q <= head_q + 1'b1;
        end
        open_q <= open_q + (ListWidth + 1)'(req_fire)
            - (ListWidth + 1)'(rsp_fire && open_q != '0 && final_beat);
      end
    end

    sfec_chk_handshake #(
        .Width(BeatAddrWidth + BurstLenWidth)
    ) u_req_handshake (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (rd_req_valid[c]),
        .ready  (rd_req_ready[c]),
        .payload({rd_req_addr[c], rd_req_len[c]})
    );

    sfec_chk_handshake #(
        .Width(DataWidth + 2)
    ) u_rsp_handshake (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (rd_rsp_valid[c]),
        .ready  (rd_rsp_ready[c]),
        .payload({rd_rsp_data[c], rd_rsp_last[c], rd_rsp_error[c]})
    );

    a_req_page :
    assert property (@(posedge clk) disable iff (!rst_n) rd_req_valid[c] |-> within_page(
        rd_req_addr[c][5:0], 8'(rd_req_len[c])
    ))
    else $error("read request %0d crosses a 4 KB boundary", c);

    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[c] |-> open_q != '0)
    else $error("read response %0d without a request", c);

    a_rsp_last :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[c] && open_q != '0 |->
        rd_rsp_last[c] == final_beat)
    else $error("read response %0d last flag off the burst end", c);

    a_rsp_error_zero :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid[c] && rd_rsp_error[c] |->
        rd_rsp_data[c] == '0)
    else $error("errored read beat %0d carries data", c);

    a_slot_cap :
    assert property (@(posedge clk) disable iff (!rst_n) slots_held[c] <= CountWidth'(SlotCap[c]))
    else $error("read client %0d holds more slots than its cap", c);
  end

  // SLOT ACCOUNTING
  // The free slots always cover what every client still lacks of its floor.
  logic slot_sum_ok;
  logic floors_covered;

  always_comb begin
    int unsigned held_total;
    int unsigned free_total;
    int unsigned floor_missing;
    held_total = 0;
    free_total = 0;
    floor_missing = 0;
    for (int unsigned c = 0; c < NumReadClients; c++) begin
      held_total += 32'(slots_held[c]);
      if (32'(slots_held[c]) < SlotFloor[c]) floor_missing += SlotFloor[c] - 32'(slots_held[c]);
    end
    for (int unsigned s = 0; s < NumSlots; s++) free_total += 32'(slot_free[s]);
    slot_sum_ok = held_total + free_total == NumSlots;
    floors_covered = free_total >= floor_missing;
  end

  a_slot_sum :
  assert property (@(posedge clk) disable iff (!rst_n) slot_sum_ok)
  else $error("free and held slots do not add up to the slot count");

  a_floors_covered :
  assert property (@(posedge clk) disable iff (!rst_n) floors_covered)
  else $error("free slots no longer cover the unused floors");

  // The slot order is written per granted client, and the buffer read address is an OR
  // of the granted clients' next addresses, so each arbiter grants one client at most.
  a_issue_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant))
  else $error("read issue granted to more than one client");

  a_return_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(return_grant))
  else $error("buffer read granted to more than one client");

  // WRITE CLIENTS
  for (genvar c = 0; c < NumWriteClients; c++) begin : g_write_client
    logic      [BurstLenWidth-1:0] len_list    [ListDepth];
    dma_tag_t                      tag_list    [ListDepth];
    list_ptr_t                     data_head_q;
    list_ptr_t                     b_head_q;
    list_ptr_t                     tail_q;
    logic      [      ListWidth:0] w_open_q;
    logic      [      ListWidth:0] b_open_q;
    logic      [BurstLenWidth-1:0] beat_q;
    logic                          burst_fire;
    logic                          beat_fire;
    logic                          final_beat;

    assign burst_fire = wr_aw_valid[c] && wr_aw_ready[c];
    assign beat_fire  = wr_w_valid[c] && wr_w_ready[c];
    assign final_beat = beat_q == len_list[data_head_q];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        data_head_q <= '0;
        b_head_q <= '0;
        tail_q <= '0;
        w_open_q <= '0;
        b_open_q <= '0;
        beat_q <= '0;
      end else begin
        if (burst_fire) begin
          len_list[tail_q] <= wr_aw_len[c];
          tag_list[tail_q] <= wr_aw_tag[c];
          tail_q <= tail_q + 1'b1;
        end
        if (beat_fire && w_open_q != '0) begin
          beat_q <= final_beat ? '0 : beat_q + 1'b1;
          if (final_beat) data_head_q <= data_head_q + 1'b1;
        end
        if (wr_b_valid[c]) b_head_q <= b_head_q + 1'b1;
        w_open_q <= w_open_q + (ListWidth + 1)'(burst_fire)
            - (ListWidth + 1)'(beat_fire && w_open_q != '0 && final_beat);
        b_open_q <= b_open_q + (ListWidth + 1)'(burst_fire) - (ListWidth + 1)'(wr_b_valid[c]);
      end
    end

    sfec_chk_handshake #(
        .Width(BeatAddrWidth + BurstLenWidth + DmaTagWidth)
    ) u_burst_handshake (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (wr_aw_valid[c]),
        .ready  (wr_aw_ready[c]),
        .payload({wr_aw_addr[c], wr_aw_len[c], wr_aw_tag[c]})
    );

    // Every client sees the same AW eligibility, so round-robin passes a waiting client
    // over at most once for each other client.
    logic [3:0] passed_over_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !wr_aw_valid[c] || wr_aw_ready[c]) begin
        passed_over_q <= '0;
      end else if (wr_aw_ready != '0) begin
        passed_over_q <= passed_over_q + 1'b1;
      end
    end

    a_aw_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over_q < 4'(NumWriteClients))
    else $error("write client %0d passed over by every other client", c);

    a_aw_page :
    assert property (@(posedge clk) disable iff (!rst_n) wr_aw_valid[c] |-> within_page(
        wr_aw_addr[c][5:0], 8'(wr_aw_len[c])
    ))
    else $error("write request %0d crosses a 4 KB boundary", c);

    a_w_ready_after_aw :
    assert property (@(posedge clk) disable iff (!rst_n) wr_w_ready[c] |-> w_open_q != '0)
    else $error("write client %0d asked for data before its burst", c);

    // A client presents a burst only with all its beats buffered, so a beat it is asked
    // for arrives within the few cycles of its read-out pipeline.
    logic [2:0] data_wait_q;

    always_ff @(posedge clk) begin
      if (!rst_n || wr_w_valid[c]) begin
        data_wait_q <= '0;
      end else if (wr_w_ready[c]) begin
        data_wait_q <= data_wait_q + 1'b1;
      end
    end

    a_w_data_ready :
    assert property (@(posedge clk) disable iff (!rst_n) data_wait_q <= 3'(MaxDataWait))
    else $error("write client %0d kept the W stream waiting for a beat", c);

    a_client_w_last :
    assert property (@(posedge clk) disable iff (!rst_n) beat_fire && w_open_q != '0 |->
        wr_w_last[c] == final_beat)
    else $error("write client %0d last flag off the burst end", c);

    a_client_b_expected :
    assert property (@(posedge clk) disable iff (!rst_n) wr_b_valid[c] |->
        b_open_q != '0 && b_open_q > w_open_q)
    else $error("write response %0d before its burst was sent", c);

    a_b_tag :
    assert property (@(posedge clk) disable iff (!rst_n) wr_b_valid[c] |->
        wr_b_tag[c] == tag_list[b_head_q])
    else $error("write response %0d carries the wrong tag", c);
  end

  // HARQ CLIENT READ AFTER WRITE
  beat_addr_t harq_write_addr     [ListDepth];
  logic       harq_client_overlap;

  always_comb begin
    harq_client_overlap = 1'b0;
    for (int unsigned back = 1; back <= ListDepth; back++) begin
      list_ptr_t entry;
      entry = g_write_client[WrClientHarq].tail_q - list_ptr_t'(back);
      if (back <= 32'(g_write_client[WrClientHarq].b_open_q) && ranges_overlap(
              {rd_req_addr[RdClientHarq], BeatBytesLog2'(0)},
              8'(rd_req_len[RdClientHarq]),
              {harq_write_addr[entry], BeatBytesLog2'(0)},
              8'(g_write_client[WrClientHarq].len_list[entry])
          )) begin
        harq_client_overlap = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_aw_valid[WrClientHarq] && wr_aw_ready[WrClientHarq]) begin
      harq_write_addr[g_write_client[WrClientHarq].tail_q] <= wr_aw_addr[WrClientHarq];
    end
  end

  a_harq_client_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid[RdClientHarq] && rd_req_ready[RdClientHarq] |-> !harq_client_overlap)
  else $error("HARQ read request overlaps a HARQ write awaiting its response");

endmodule

bind sfec_dma sfec_dma_chk #(
    .NumSlots (NumSlots),
    .SlotFloor(SlotFloor),
    .SlotCap  (SlotCap),
    .MaxWrites(MaxWrites)
) u_dma_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .axi         (axi),
    .rd_host     (rd_host),
    .rd_llr      (rd_llr),
    .rd_harq     (rd_harq),
    .rd_enc      (rd_enc),
    .rd_polar    (rd_polar),
    .wr_host     (wr_host),
    .wr_harq     (wr_harq),
    .wr_payload  (wr_payload),
    .wr_enc      (wr_enc),
    .wr_pdec     (wr_pdec),
    .wr_penc     (wr_penc),
    .slot_free   (u_read.slot_free_q),
    .slots_held  (u_read.held_q),
    .issue_grant (u_read.issue_grant),
    .return_grant(u_read.return_grant)
);
