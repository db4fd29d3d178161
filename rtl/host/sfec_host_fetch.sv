// Weighted round-robin descriptor fetch and the descriptor queues of the rings.
module sfec_host_fetch
  import sfec_pkg::*;
  import sfec_host_pkg::*;
#(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned RouteDepth = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
           sfec_dma_rd_if.client                fetch_rd,
           sfec_desc_if.source                  desc_dec,
           sfec_desc_if.source                  desc_enc,
           sfec_desc_if.source                  desc_pdec,
           sfec_desc_if.source                  desc_penc,
    input  logic                 [NumRings-1:0] ring_enable,
    input  weight_t              [NumRings-1:0] ring_weight,
    input  size_log2_t           [NumRings-1:0] ring_size_log2,
    input  beat_addr_t           [NumRings-1:0] desc_base,
    input  ring_index_t          [NumRings-1:0] desc_prod,
    input  ring_index_t          [NumRings-1:0] cpl_cons,
    input  logic                 [NumRings-1:0] limit_write,
    input  logic                 [NumRings-1:0] ring_clear,
    input  logic                 [NumRings-1:0] ring_halted,
    output ring_index_t          [NumRings-1:0] desc_cons
);

  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1);
  localparam int unsigned QueueWidth = DescBits + 1;
  localparam int unsigned PageBeats = 4096 >> BeatBytesLog2;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);
  localparam burst_t BurstMax = burst_t'(MaxBurstBeats);
  localparam logic [1:0] HoldCycles = 2'd2;
  localparam logic [2:0] TurnWaitCycles = 3'd4;  // one hold after a burst and one after a write

  typedef logic [CreditWidth-1:0] credit_t;

  function automatic burst_t saturate(logic [RingIndexWidth-1:0] value);
    return (value > RingIndexWidth'(MaxBurstBeats)) ? BurstMax : burst_t'(value);
  endfunction

  function automatic burst_t minimum(burst_t left, burst_t right);
    return (left < right) ? left : right;
  endfunction

  // RING STATE
  ring_index_t [NumRings-1:0]      desc_cons_q;
  ring_index_t [NumRings-1:0]      deliver_index_q;
  credit_t     [NumRings-1:0]      credit_q;
  logic        [NumRings-1:0][1:0] hold_q;  // cycles until the limits below are current
  logic        [NumRings-1:0]      deliver;

  assign desc_cons = desc_cons_q;

  // BURST LIMITS, FIRST STAGE
  burst_t     [NumRings-1:0] limit_posted_q;
  burst_t     [NumRings-1:0] limit_slots_q;
  burst_t     [NumRings-1:0] limit_wrap_q;
  burst_t     [NumRings-1:0] limit_queue_q;
  beat_addr_t [NumRings-1:0] ring_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_posted_q <= '0;
      limit_slots_q  <= '0;
      limit_wrap_q   <= '0;
      limit_queue_q  <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        slot_t                      mask;
        slot_t                      slot;
        slot_t                      slots_to_end;
        slot_t                      slots_free;
        logic  [RingIndexWidth-1:0] occupancy;

        // The inverted counts are one short of the room, hence the increments below
        mask         = slot_mask(ring_size_log2[ring]);
        slot         = desc_cons_q[ring][SlotWidth-1:0] & mask;
        occupancy    = desc_cons_q[ring] - cpl_cons[ring];
        slots_to_end = ~slot & mask;
        slots_free   = ~occupancy[SlotWidth-1:0] & mask;

        limit_posted_q[ring] <= saturate(desc_prod[ring] - desc_cons_q[ring]);
        if ((occupancy & ~RingIndexWidth'(mask)) != '0) begin
          limit_slots_q[ring] <= '0;
        end else begin
          limit_slots_q[ring] <= saturate(RingIndexWidth'(slots_free) + 1'b1);
        end
        limit_wrap_q[ring]  <= saturate(RingIndexWidth'(slots_to_end) + 1'b1);
        limit_queue_q[ring] <= burst_t'(credit_q[ring]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      slot_t slot;
      slot = desc_cons_q[ring][SlotWidth-1:0] & slot_mask(ring_size_log2[ring]);
      ring_addr_q[ring] <= desc_base[ring] + beat_addr_t'(slot);
    end
  end

  // BURST LIMITS, SECOND STAGE
  burst_t     [NumRings-1:0] burst_max_q;
  beat_addr_t [NumRings-1:0] burst_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_max_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        logic   [PageBeatWidth-1:0] page_offset;
        burst_t                     limit_page;
        burst_t                     limit_indices;
        burst_t                     limit_space;

        page_offset = ring_addr_q[ring][PageBeatWidth-1:0];
        limit_page = (page_offset > PageBeatWidth'(PageBeats - MaxBurstBeats))
            ? burst_t'(PageBeats - 32'(page_offset)) : BurstMax;
        limit_indices = minimum(limit_posted_q[ring], limit_slots_q[ring]);
        limit_space = minimum(limit_wrap_q[ring], limit_queue_q[ring]);
        burst_max_q[ring] <= minimum(minimum(limit_indices, limit_space), limit_page);
      end
    end
  end

  always_ff @(posedge clk) begin
    burst_addr_q <= ring_addr_q;
  end

  // WEIGHTED ROUND ROBIN
  logic                   request_valid_q;
  logic                   route_in_ready;
  logic    [NumRings-1:0] ring_ready;
  logic                   turn_active_q;
  ring_t                  turn_ring_q;
  weight_t                turn_left_q;
  logic    [         2:0] turn_wait_q;  // cycles the turn may still wait for its ring
  logic                   turn_go_on;
  logic                   turn_hold;
  ring_t                  next_ring;
  logic                   grant_valid;
  ring_t                  grant;
  weight_t                quota;
  burst_t                 burst;
  logic                   issue;

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      ring_ready[ring] = (burst_max_q[ring] != '0) && ring_enable[ring] && !ring_halted[ring]
          && (hold_q[ring] == '0);
    end
  end

  // The turn waits while its ring's limits catch up with its last burst
  assign turn_go_on = turn_active_q && ring_ready[turn_ring_q];
  // Limit writes to its ring every second cycle keep hold_q above zero, so the wait is capped
  assign turn_hold = turn_active_q && !ring_ready[turn_ring_q] && (hold_q[turn_ring_q] != '0)
      && (turn_wait_q != '0) && ring_enable[turn_ring_q] && !ring_halted[turn_ring_q];
  assign next_ring = round_robin(ring_ready, turn_ring_q);

  always_comb begin
    grant_valid = 1'b0;
    grant = turn_ring_q;
    quota = turn_left_q;
    if (turn_go_on) begin
      grant_valid = 1'b1;
    end else if (!turn_hold && (ring_ready != '0)) begin
      grant_valid = 1'b1;
      grant = next_ring;
      quota = (ring_weight[next_ring] == '0) ? weight_t'(1) : ring_weight[next_ring];
    end
  end

  assign burst = minimum(burst_max_q[grant], burst_t'(quota));
  assign issue = grant_valid && !request_valid_q && route_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_active_q <= 1'b0;
      turn_ring_q   <= '0;
      turn_left_q   <= '0;
      turn_wait_q   <= '0;
    end else if (issue) begin
      turn_active_q <= (burst_t'(quota) != burst);
      turn_ring_q   <= grant;
      turn_left_q   <= quota - weight_t'(burst);
      turn_wait_q   <= TurnWaitCycles;
    end else begin
      if (!turn_go_on && !turn_hold) begin
        turn_active_q <= 1'b0;
      end
      if (turn_wait_q != '0) begin
        turn_wait_q <= turn_wait_q - 1'b1;
      end
    end
  end

  // FETCH REQUEST
  beat_addr_t                     request_addr_q;
  logic       [BurstLenWidth-1:0] request_len_q;

  assign fetch_rd.req_valid = request_valid_q;
  assign fetch_rd.req_addr  = request_addr_q;
  assign fetch_rd.req_len   = request_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (issue) begin
      request_valid_q <= 1'b1;
    end else if (fetch_rd.req_ready) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      request_addr_q <= burst_addr_q[grant];
      request_len_q  <= BurstLenWidth'(burst - 1'b1);
    end
  end

  // RING COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_cons_q     <= '0;
      deliver_index_q <= '0;
      credit_q        <= '{default: credit_t'(QueueDepth)};
      hold_q          <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        logic issue_here;
        issue_here = issue && (grant == ring_t'(ring));

        if (ring_clear[ring]) begin
          desc_cons_q[ring] <= '0;
        end else if (issue_here) begin
          desc_cons_q[ring] <= desc_cons_q[ring] + RingIndexWidth'(burst);
        end

        if (ring_clear[ring]) begin
          deliver_index_q[ring] <= '0;
        end else if (deliver[ring]) begin
          deliver_index_q[ring] <= deliver_index_q[ring] + 1'b1;
        end

        credit_q[ring] <= credit_q[ring] - (issue_here ? credit_t'(burst) : '0)
            + credit_t'(deliver[ring]);

        if (issue_here || limit_write[ring]) begin
          hold_q[ring] <= HoldCycles;
        end else if (hold_q[ring] != '0) begin
          hold_q[ring] <= hold_q[ring] - 1'b1;
        end
      end
    end
  end

  // RESPONSE ROUTING
  // Beats return in request order, so a queue of ring numbers steers them.
  logic                                               route_valid;
  ring_t                                              route_ring;
  logic                                               route_pop;
  logic    [            NumRings-1:0]                 queue_in_valid;
  logic    [            NumRings-1:0]                 queue_in_ready;
  logic    [            NumRings-1:0]                 queue_out_valid;
  logic    [            NumRings-1:0]                 queue_out_ready;
  logic    [            NumRings-1:0][QueueWidth-1:0] queue_out_data;
  logic    [          QueueWidth-1:0]                 queue_in_data;

  // Occupancies are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(RouteDepth+1)-1:0]                 route_count;
  credit_t [            NumRings-1:0]                 queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reserved descriptor words are dropped on arrival
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                               unused_reserved_words;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_reserved_words = ^fetch_rd.rsp_data[DataWidth-1:DescBits];
  assign fetch_rd.rsp_ready = route_valid && queue_in_ready[route_ring];
  assign route_pop = fetch_rd.rsp_valid && fetch_rd.rsp_ready && fetch_rd.rsp_last;
  assign queue_in_data = fetch_rd.rsp_error ? {1'b1, DescBits'(0)}
      : {1'b0, fetch_rd.rsp_data[DescBits-1:0]};

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      queue_in_valid[ring] = fetch_rd.rsp_valid && route_valid && (route_ring == ring_t'(ring));
    end
  end

  sfec_fifo #(
      .Width(RingWidth),
      .Depth(RouteDepth)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (route_in_ready),
      .in_data  (grant),
      .out_valid(route_valid),
      .out_ready(route_pop),
      .out_data (route_ring),
      .count    (route_count)
  );

  // DESCRIPTOR QUEUES
  sfec_host_queue #(
      .Width(QueueWidth),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_in_valid),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  assign deliver = queue_out_valid & queue_out_ready;

  // DESCRIPTOR OUTPUTS
  assign desc_dec.valid = queue_out_valid[RingLdpcDecode];
  assign desc_dec.desc = beat_t'(queue_out_data[RingLdpcDecode][DescBits-1:0]);
  assign desc_dec.fetch_error = queue_out_data[RingLdpcDecode][DescBits];
  assign desc_dec.index = deliver_index_q[RingLdpcDecode];
  assign queue_out_ready[RingLdpcDecode] = desc_dec.ready;

  assign desc_enc.valid = queue_out_valid[RingLdpcEncode];
  assign desc_enc.desc = beat_t'(queue_out_data[RingLdpcEncode][DescBits-1:0]);
  assign desc_enc.fetch_error = queue_out_data[RingLdpcEncode][DescBits];
  assign desc_enc.index = deliver_index_q[RingLdpcEncode];
  assign queue_out_ready[RingLdpcEncode] = desc_enc.ready;

  assign desc_pdec.valid = queue_out_valid[RingPolarDecode];
  assign desc_pdec.desc = beat_t'(queue_out_data[RingPolarDecode][DescBits-1:0]);
  assign desc_pdec.fetch_error = queue_out_data[RingPolarDecode][DescBits];
  assign desc_pdec.index = deliver_index_q[RingPolarDecode];
  assign queue_out_ready[RingPolarDecode] = desc_pdec.ready;

  assign desc_penc.valid = queue_out_valid[RingPolarEncode];
  assign desc_penc.desc = beat_t'(queue_out_data[RingPolarEncode][DescBits-1:0]);
  assign desc_penc.fetch_error = queue_out_data[RingPolarEncode][DescBits];
  assign desc_penc.index = deliver_index_q[RingPolarEncode];
  assign queue_out_ready[RingPolarEncode] = desc_penc.ready;

endmodule
