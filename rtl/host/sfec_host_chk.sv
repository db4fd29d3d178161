// Handshake, ordering and ring-index invariants of the host, bound into sfec_host.
module sfec_host_chk
  import sfec_pkg::*;
  import sfec_host_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned WindowLog2 = 4
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    // REGISTER PORT
    input logic        [ RegAddrWidth-1:0]                           axil_awaddr,
    input logic                                                      axil_awvalid,
    input logic                                                      axil_awready,
    input logic        [ RegDataWidth-1:0]                           axil_wdata,
    input logic                                                      axil_wvalid,
    input logic                                                      axil_wready,
    input logic        [              1:0]                           axil_bresp,
    input logic                                                      axil_bvalid,
    input logic                                                      axil_bready,
    input logic        [ RegAddrWidth-1:0]                           axil_araddr,
    input logic                                                      axil_arvalid,
    input logic                                                      axil_arready,
    input logic        [ RegDataWidth-1:0]                           axil_rdata,
    input logic        [              1:0]                           axil_rresp,
    input logic                                                      axil_rvalid,
    input logic                                                      axil_rready,
    // DESCRIPTOR FETCH
    input logic                                                      req_valid,
    input beat_addr_t                                                req_addr,
    input logic        [BurstLenWidth-1:0]                           req_len,
    input logic                                                      rsp_valid,
    input logic                                                      rsp_ready,
    input logic                                                      issue,
    input ring_t                                                     grant,
    input burst_t                                                    burst,
    input ring_t                                                     route_ring,
    input logic        [     NumRings-1:0][$clog2(QueueDepth+1)-1:0] credit,
    input logic        [     NumRings-1:0][$clog2(QueueDepth+1)-1:0] queue_count,
    input logic                                                      could_issue,
    // PIPELINE DESCRIPTORS AND COMPLETIONS
    input logic        [     NumRings-1:0]                           desc_valid,
    input logic        [     NumRings-1:0]                           desc_ready,
    input beat_t       [     NumRings-1:0]                           desc_data,
    input ring_index_t [     NumRings-1:0]                           desc_index,
    input logic        [     NumRings-1:0]                           desc_fetch_error,
    input logic        [     NumRings-1:0]                           cpl_valid,
    input logic        [     NumRings-1:0]                           cpl_ready,
    input cpl_record_t [     NumRings-1:0]                           cpl_record,
    // COMPLETION WRITES
    input logic                                                      aw_valid,
    input logic                                                      aw_ready,
    input beat_addr_t                                                aw_addr,
    input logic        [BurstLenWidth-1:0]                           aw_len,
    // Only the ring and slot fields of the tag are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input dma_tag_t                                                  aw_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                      w_valid,
    input logic                                                      w_ready,
    input beat_t                                                     w_data,
    input strb_t                                                     w_strb,
    input logic                                                      w_last,
    input logic                                                      b_valid,
    input ring_t                                                     b_ring,
    input logic        [   WindowLog2-1:0]                           b_slot,
    input logic                                                      b_error,
    // RING STATE
    input logic        [     NumRings-1:0]                           ring_enable,
    input logic        [     NumRings-1:0]                           ring_halted,
    input logic        [     NumRings-1:0]                           ring_clear,
    input logic        [     NumRings-1:0]                           limit_write,
    input weight_t     [     NumRings-1:0]                           ring_weight,
    input logic        [     NumRings-1:0]                           ring_error,
    input size_log2_t  [     NumRings-1:0]                           ring_size_log2,
    input beat_addr_t  [     NumRings-1:0]                           desc_base,
    input beat_addr_t  [     NumRings-1:0]                           cpl_base,
    input ring_index_t [     NumRings-1:0]                           desc_prod,
    input ring_index_t [     NumRings-1:0]                           desc_cons,
    input ring_index_t [     NumRings-1:0]                           cpl_prod,
    input ring_index_t [     NumRings-1:0]                           cpl_cons,
    input logic        [     NumRings-1:0]                           irq_enable,
    input logic        [     NumRings-1:0]                           irq,
    input logic                                                      poison_clear
);

  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1);
  localparam int unsigned SizeWidth = RingSizeLog2Max + 1;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned TagRingLsb = DmaTagWidth - RingWidth;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [SizeWidth-1:0] size_t;

  function automatic size_t ring_size(size_log2_t size_log2);
    return size_t'(1) << size_log2;
  endfunction

  // RESET
  a_axil_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axil_awready && !axil_wready && !axil_arready)
  else $error("register port accepts a transfer in reset");

  a_ports_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !req_valid && !aw_valid && !w_valid
      && (desc_valid == '0) && !axil_bvalid && !axil_rvalid)
  else $error("host port active in reset");

  // REGISTER PORT HANDSHAKES
  sfec_chk_handshake #(
      .Width(RegAddrWidth)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axil_awvalid),
      .ready  (axil_awready),
      .payload(axil_awaddr)
  );

  sfec_chk_handshake #(
      .Width(RegDataWidth)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axil_wvalid),
      .ready  (axil_wready),
      .payload(axil_wdata)
  );

  sfec_chk_handshake #(
      .Width(2)
  ) u_b_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axil_bvalid),
      .ready  (axil_bready),
      .payload(axil_bresp)
  );

  sfec_chk_handshake #(
      .Width(RegAddrWidth)
  ) u_ar_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axil_arvalid),
      .ready  (axil_arready),
      .payload(axil_araddr)
  );

  sfec_chk_handshake #(
      .Width(RegDataWidth + 2)
  ) u_r_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (axil_rvalid),
      .ready  (axil_rready),
      .payload({axil_rdata, axil_rresp})
  );

  // REGISTER PORT RESPONSES
  count_t aw_open_q;
  count_t w_open_q;
  count_t ar_open_q;
  logic   aw_fire;
  logic   w_fire;
  logic   b_fire;
  logic   ar_fire;
  logic   r_fire;

  assign aw_fire = axil_awvalid && axil_awready;
  assign w_fire  = axil_wvalid && axil_wready;
  assign b_fire  = axil_bvalid && axil_bready;
  assign ar_fire = axil_arvalid && axil_arready;
  assign r_fire  = axil_rvalid && axil_rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
      ar_open_q <= '0;
    end else begin
      aw_open_q <= aw_open_q + count_t'(aw_fire) - count_t'(b_fire);
      w_open_q  <= w_open_q + count_t'(w_fire) - count_t'(b_fire);
      ar_open_q <= ar_open_q + count_t'(ar_fire) - count_t'(r_fire);
    end
  end

  a_b_follows_aw_and_w :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_bvalid |-> (aw_open_q != '0) && (w_open_q != '0))
  else $error("write response without an address and data beat");

  a_r_follows_ar :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rvalid |-> (ar_open_q != '0))
  else $error("read response without a read address");

  a_b_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n) axil_bvalid |-> !axil_bresp[0])
  else $error("write response is neither OKAY nor SLVERR");

  a_r_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n) axil_rvalid |-> !axil_rresp[0])
  else $error("read response is neither OKAY nor SLVERR");

  a_slverr_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_rvalid && (axil_rresp == AXI_RESP_SLVERR) |-> (axil_rdata == '0))
  else $error("SLVERR read returns data");

  // FETCH RESPONSES
  a_rsp_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> rsp_ready)
  else $error("fetch response stalled although its queue space was reserved");

  // FETCH ISSUE RULES
  ring_index_t issue_posted;
  ring_index_t issue_last_offset;
  size_t       issue_size;
  size_t       issue_slot;
  beat_addr_t  issue_addr;

  always_comb begin
    issue_size        = ring_size(ring_size_log2[grant]);
    issue_slot        = size_t'(desc_cons[grant]) & (issue_size - 1'b1);
    issue_posted      = desc_prod[grant] - desc_cons[grant];
    issue_last_offset = desc_cons[grant] + ring_index_t'(burst) - 1'b1 - cpl_cons[grant];
    issue_addr        = desc_base[grant] + beat_addr_t'(issue_slot);
  end

  a_issue_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> ring_enable[grant] && !ring_halted[grant])
  else $error("fetch from a disabled or halted ring");

  a_issue_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (burst != '0) && (burst <= burst_t'(MaxBurstBeats)))
  else $error("fetch burst length out of range");

  a_issue_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> ring_index_t'(burst) <= issue_posted)
  else $error("fetch beyond DESC_PROD");

  a_issue_completion_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> 17'(issue_last_offset) < 17'(issue_size))
  else $error("fetch of a slot whose completion is not consumed");

  a_issue_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (issue_slot + size_t'(burst)) <= issue_size)
  else $error("fetch burst wraps the ring");

  a_issue_address :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> req_valid && (req_addr == $past(
      issue_addr
  )) && (req_len == BurstLenWidth'($past(
      burst
  ) - 1'b1)))
  else $error("fetch request does not match the issued burst");

  // FETCH PROGRESS
  // An eligible ring waits at most 2 plus one turn of every other ring (turn_cycles), counted
  // in cycles in which the fetch could issue. The count starts again at every burst of the
  // ring and every limit write, which holds the ring off for two cycles. A turn keeps the
  // weight it started with, so the bound takes every ring's largest weight since reset.
  weight_t [NumRings-1:0] weight_max_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_max_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (ring_weight[ring] > weight_max_q[ring]) weight_max_q[ring] <= ring_weight[ring];
      end
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_progress
    size_t       size;
    ring_index_t occupancy;
    logic        eligible;
    logic        served;
    wait_t       waited_q;
    wait_t       bound;

    assign size = ring_size(ring_size_log2[ring]);
    assign occupancy = desc_cons[ring] - cpl_cons[ring];
    assign eligible = ring_enable[ring] && !ring_halted[ring] && (desc_prod[ring] != desc_cons[ring])
        && (17'(occupancy) < 17'(size)) && (credit[ring] != '0);
    assign served = issue && (grant == ring_t'(ring));

    always_comb begin
      bound = wait_t'(2);
      for (int unsigned other = 0; other < NumRings; other++) begin
        if (other != ring) bound += turn_cycles(weight_max_q[other]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !eligible || served || limit_write[ring]) begin
        waited_q <= '0;
      end else if (could_issue) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    a_fetch_progress :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q <= bound)
    else $error("ring %0d waited past its bound for a fetch", ring);
  end

  // QUEUE CREDITS
  // Free credits, queued descriptors and beats still in flight always add up to the depth.
  logic [NumRings-1:0][CreditWidth-1:0] in_flight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        in_flight_q[ring] <= in_flight_q[ring]
            + ((issue && (grant == ring_t'(ring))) ? CreditWidth'(burst) : '0)
            - CreditWidth'(rsp_valid && rsp_ready && (route_ring == ring_t'(ring)));
      end
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    localparam ring_t RingNumber = ring_t'(ring);

    a_credit_balance :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(credit[ring]) + 32'(queue_count[ring]) + 32'(in_flight_q[ring])) == QueueDepth)
    else $error("ring %0d queue credits out of balance", ring);

    // DESCRIPTOR ORDER
    ring_index_t next_desc_q;
    ring_index_t next_cpl_q;
    ring_index_t write_ok_q;
    ring_index_t desc_ahead;
    ring_index_t ok_ahead;
    ring_index_t cpl_behind;
    size_t       size;

    assign size       = ring_size(ring_size_log2[ring]);
    assign desc_ahead = desc_cons[ring] - desc_index[ring];
    assign ok_ahead   = write_ok_q - cpl_prod[ring];
    assign cpl_behind = desc_cons[ring] - cpl_prod[ring];

    always_ff @(posedge clk) begin
      if (!rst_n || ring_clear[ring]) begin
        next_desc_q <= '0;
        next_cpl_q  <= '0;
        write_ok_q  <= '0;
      end else begin
        if (desc_valid[ring] && desc_ready[ring]) begin
          next_desc_q <= next_desc_q + 1'b1;
        end
        if (cpl_valid[ring] && cpl_ready[ring]) begin
          next_cpl_q <= next_cpl_q + 1'b1;
        end
        if (b_valid && !b_error && (b_ring == RingNumber)) begin
          write_ok_q <= write_ok_q + 1'b1;
        end
      end
    end

    sfec_chk_handshake #(
        .Width(DataWidth + RingIndexWidth + 1)
    ) u_desc_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (desc_valid[ring]),
        .ready  (desc_ready[ring]),
        .payload({desc_data[ring], desc_index[ring], desc_fetch_error[ring]})
    );

    sfec_chk_handshake #(
        .Width($bits(cpl_record_t))
    ) u_cpl_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (cpl_valid[ring]),
        .ready  (cpl_ready[ring]),
        .payload(cpl_record[ring])
    );

    a_desc_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[ring] |-> (desc_index[ring] == next_desc_q))
    else $error("ring %0d descriptor out of order", ring);

    a_desc_fetched :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[ring] |-> (desc_ahead != '0) && (17'(desc_ahead) <= 17'(size)))
    else $error("ring %0d descriptor delivered before its fetch", ring);

    a_fetch_error_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[ring] && desc_fetch_error[ring] |-> (desc_data[ring] == '0))
    else $error("ring %0d failed fetch delivers data", ring);

    a_cpl_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid[ring] && cpl_ready[ring] |-> (cpl_record[ring].desc_index == next_cpl_q))
    else $error("ring %0d completion out of order", ring);

    a_cpl_after_desc :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpl_valid[ring] && cpl_ready[ring] |-> (next_desc_q != next_cpl_q))
    else $error("ring %0d completion without a descriptor", ring);

    // PRODUCER INDEX
    a_cpl_prod_behind_desc_cons :
    assert property (@(posedge clk) disable iff (!rst_n) 17'(cpl_behind) <= 17'(size))
    else $error("ring %0d CPL_PROD passed DESC_CONS", ring);

    a_cpl_prod_after_response :
    assert property (@(posedge clk) disable iff (!rst_n) !ok_ahead[RingIndexWidth-1])
    else $error("ring %0d CPL_PROD moved before the record's write response", ring);

    a_cpl_prod_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_clear[ring] |=> (cpl_prod[ring] - $past(
        cpl_prod[ring]
    )) <= ring_index_t'(1))
    else $error("ring %0d CPL_PROD skipped a record", ring);

    // INTERRUPT
    a_irq_level :
    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq[ring] == $past(
        irq_enable[ring] && ((cpl_prod[ring] != cpl_cons[ring]) || ring_error[ring])
    ))
    else $error("ring %0d interrupt does not follow its condition", ring);
  end

  // COMPLETION WRITES
  a_cpl_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> (aw_len == '0))
  else $error("completion write longer than one beat");

  a_cpl_full_beat :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_last && (w_strb == '1))
  else $error("completion data beat is not one full last beat");

  a_cpl_address_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> (aw_addr - cpl_base[aw_tag[DmaTagWidth-1:TagRingLsb]])
      < beat_addr_t'(ring_size(
      ring_size_log2[aw_tag[DmaTagWidth-1:TagRingLsb]]
  )))
  else $error("completion write outside its ring");

  // COMPLETION RECORD ORDER
  // Records of a ring are written in ring order, once each, to their own slot. CPL_PROD
  // passes a slot only after that slot's write was acknowledged OKAY.
  localparam int unsigned Window = 1 << WindowLog2;

  ring_index_t                              write_index;
  ring_index_t                              write_slot;

  // Only the index of the record is checked
  /* verilator lint_off UNUSEDSIGNAL */
  cpl_record_t                              write_record;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_t                                    aw_ring;
  ring_t                                    w_ring_q;
  logic        [WindowLog2-1:0]             aw_slot;
  ring_index_t [  NumRings-1:0]             written_q;
  logic        [  NumRings-1:0][Window-1:0] acked_q;
  ring_index_t [  NumRings-1:0]             prod_before_q;
  logic                                     record_open_q;
  logic        [           1:0]             record_wait_q;
  logic                                     record_take;

  assign write_record = w_data;
  assign write_index = write_record.desc_index;
  assign write_slot = write_index & (ring_index_t'(ring_size(
      ring_size_log2[aw_ring]
  )) - ring_index_t'(1));
  assign aw_ring = aw_tag[DmaTagWidth-1:TagRingLsb];
  assign aw_slot = aw_tag[WindowLog2-1:0];

  always_comb begin
    record_take = 1'b0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      if (cpl_valid[ring] && cpl_ready[ring] && !ring_halted[ring]) record_take = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_valid && aw_ready) w_ring_q <= aw_ring;
    prod_before_q <= cpl_prod;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q     <= '0;
      acked_q       <= '0;
      record_open_q <= 1'b0;
      record_wait_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (ring_clear[ring]) begin
          written_q[ring] <= '0;
          acked_q[ring]   <= '0;
        end else begin
          if (w_valid && w_ready && (w_ring_q == ring_t'(ring))) begin
            written_q[ring] <= written_q[ring] + 1'b1;
          end
          if (cpl_prod[ring] != prod_before_q[ring]) begin
            acked_q[ring][prod_before_q[ring][WindowLog2-1:0]] <= 1'b0;
          end
          if (b_valid && !b_error && (b_ring == ring_t'(ring))) begin
            acked_q[ring][b_slot] <= 1'b1;
          end
        end
      end
      if (record_take) begin
        record_open_q <= 1'b1;
        record_wait_q <= '0;
      end else if (w_valid && w_ready) begin
        record_open_q <= 1'b0;
      end else if (record_open_q && aw_ready && w_ready && (record_wait_q != '1)) begin
        record_wait_q <= record_wait_q + 1'b1;
      end
    end
  end

  a_cpl_write_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && w_ready |-> (write_index == written_q[w_ring_q]))
  else $error("completion record written out of ring order or twice");

  a_cpl_write_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |->
      (aw_addr == cpl_base[aw_ring] + beat_addr_t'(write_slot))
      && (aw_slot == write_index[WindowLog2-1:0]))
  else $error("completion record written outside its slot");

  a_cpl_record_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) record_open_q |-> record_wait_q <= 2'd1)
  else $error("completion record not written within two cycles of a ready port");

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_prod
    a_cpl_prod_after_okay :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ring_clear[ring] && !acked_q[ring][cpl_prod[ring][WindowLog2-1:0]]
        |=> cpl_prod[ring] == $past(
        cpl_prod[ring]
    ))
    else $error("ring %0d CPL_PROD passed a record without an OKAY response", ring);

    a_cpl_halt_on_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid && b_error && (b_ring == ring_t'(ring)) && !ring_clear[ring] |=> ring_halted[ring])
    else $error("ring %0d failed completion write does not halt the ring", ring);
  end

  // STATUS
  a_poison_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) poison_clear |=> !poison_clear)
  else $error("poison clear longer than one cycle");

endmodule

bind sfec_host sfec_host_chk #(
    .QueueDepth(QueueDepth),
    .WindowLog2(WindowLog2)
) u_host_chk (
    .clk(clk),
    .rst_n(rst_n),
    .axil_awaddr(axil.awaddr),
    .axil_awvalid(axil.awvalid),
    .axil_awready(axil.awready),
    .axil_wdata(axil.wdata),
    .axil_wvalid(axil.wvalid),
    .axil_wready(axil.wready),
    .axil_bresp(axil.bresp),
    .axil_bvalid(axil.bvalid),
    .axil_bready(axil.bready),
    .axil_araddr(axil.araddr),
    .axil_arvalid(axil.arvalid),
    .axil_arready(axil.arready),
    .axil_rdata(axil.rdata),
    .axil_rresp(axil.rresp),
    .axil_rvalid(axil.rvalid),
    .axil_rready(axil.rready),
    .req_valid(fetch_rd.req_valid),
    .req_addr(fetch_rd.req_addr),
    .req_len(fetch_rd.req_len),
    .rsp_valid(fetch_rd.rsp_valid),
    .rsp_ready(fetch_rd.rsp_ready),
    .issue(u_fetch.issue),
    .grant(u_fetch.grant),
    .burst(u_fetch.burst),
    .route_ring(u_fetch.route_ring),
    .credit(u_fetch.credit_q),
    .queue_count(u_fetch.queue_count),
    .could_issue(!fetch_rd.req_valid && u_fetch.route_in_ready),
    .desc_valid({desc_penc.valid, desc_pdec.valid, desc_enc.valid, desc_dec.valid}),
    .desc_ready({desc_penc.ready, desc_pdec.ready, desc_enc.ready, desc_dec.ready}),
    .desc_data({desc_penc.desc, desc_pdec.desc, desc_enc.desc, desc_dec.desc}),
    .desc_index({desc_penc.index, desc_pdec.index, desc_enc.index, desc_dec.index}),
    .desc_fetch_error({
      desc_penc.fetch_error, desc_pdec.fetch_error, desc_enc.fetch_error, desc_dec.fetch_error
    }),
    .cpl_valid({cpl_penc.valid, cpl_pdec.valid, cpl_enc.valid, cpl_dec.valid}),
    .cpl_ready({cpl_penc.ready, cpl_pdec.ready, cpl_enc.ready, cpl_dec.ready}),
    .cpl_record({cpl_penc.record, cpl_pdec.record, cpl_enc.record, cpl_dec.record}),
    .aw_valid(cpl_wr.aw_valid),
    .aw_ready(cpl_wr.aw_ready),
    .aw_addr(cpl_wr.aw_addr),
    .aw_len(cpl_wr.aw_len),
    .aw_tag(cpl_wr.aw_tag),
    .w_valid(cpl_wr.w_valid),
    .w_ready(cpl_wr.w_ready),
    .w_data(cpl_wr.w_data),
    .w_strb(cpl_wr.w_strb),
    .w_last(cpl_wr.w_last),
    .b_valid(cpl_wr.b_valid),
    .b_ring(cpl_wr.b_tag[sfec_pkg::DmaTagWidth-1-:sfec_host_pkg::RingWidth]),
    .b_slot(cpl_wr.b_tag[WindowLog2-1:0]),
    .b_error(cpl_wr.b_error),
    .ring_enable(ring_enable),
    .ring_halted(ring_halted),
    .ring_clear(ring_clear),
    .limit_write(limit_write),
    .ring_weight(ring_weight),
    .ring_error(u_regs.ring_error_q),
    .ring_size_log2(ring_size_log2),
    .desc_base(desc_base),
    .cpl_base(cpl_base),
    .desc_prod(desc_prod),
    .desc_cons(desc_cons),
    .cpl_prod(cpl_prod),
    .cpl_cons(cpl_cons),
    .irq_enable(u_regs.irq_enable_q),
    .irq(irq),
    .poison_clear(status.poison_clear)
);

bind sfec_host sfec_dma_client_rd_chk u_fetch_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(fetch_rd.req_valid),
    .req_ready(fetch_rd.req_ready),
    .req_addr (fetch_rd.req_addr),
    .req_len  (fetch_rd.req_len),
    .rsp_valid(fetch_rd.rsp_valid),
    .rsp_ready(fetch_rd.rsp_ready)
);

bind sfec_host sfec_dma_client_wr_chk u_cpl_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(cpl_wr.aw_valid),
    .aw_ready(cpl_wr.aw_ready),
    .aw_addr (cpl_wr.aw_addr),
    .aw_len  (cpl_wr.aw_len),
    .aw_tag  (cpl_wr.aw_tag),
    .w_valid (cpl_wr.w_valid),
    .w_ready (cpl_wr.w_ready),
    .w_data  (cpl_wr.w_data),
    .w_strb  (cpl_wr.w_strb),
    .w_last  (cpl_wr.w_last),
    .b_valid (cpl_wr.b_valid)
);
