// Ring order, loss, duplication and progress of fetched descriptors, against a memory whose beats carry their own address.
module sfec_host_fetch_formal
  import sfec_pkg::*;
  import sfec_host_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned RouteDepth = 4,
    parameter int unsigned MemoryDepth = 4,
    parameter int unsigned SizeLog2Top = 4,
    parameter logic [NumRings-1:0] RingsUsed = '1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] free,
    input logic [63:0] choice
);

  localparam int unsigned TagWidth = 7;  // low address bits carried in the data

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [$clog2(MemoryDepth)-1:0] memory_slot_t;
  typedef logic [$clog2(MemoryDepth+1)-1:0] memory_count_t;

  // Beats answered with an error are those whose low address bits match a chosen value
  function automatic logic faulty(tag_t tag);
    return choice[40] && (tag[1:0] == choice[42:41]);
  endfunction

  // RING SETTINGS
  // Sizes of 2 to 2^SizeLog2Top entries, weights of 0 to 3 and bases anywhere in the first page, so
  // that rings cross a 4 KB boundary. They change only in reset. Rings outside RingsUsed are
  // never enabled and get no descriptors.
  logic        [NumRings-1:0] ring_enable;
  weight_t     [NumRings-1:0] ring_weight;
  size_log2_t  [NumRings-1:0] ring_size_log2;
  beat_addr_t  [NumRings-1:0] desc_base;
  ring_index_t [NumRings-1:0] desc_prod;
  ring_index_t [NumRings-1:0] cpl_cons;
  logic        [NumRings-1:0] limit_write;
  logic        [NumRings-1:0] ring_clear;
  logic        [NumRings-1:0] ring_halted;
  ring_index_t [NumRings-1:0] desc_cons;

  sfec_dma_rd_if fetch_rd ();
  sfec_desc_if desc_dec ();
  sfec_desc_if desc_enc ();
  sfec_desc_if desc_pdec ();
  sfec_desc_if desc_penc ();

  logic        [NumRings-1:0] desc_valid;
  logic        [NumRings-1:0] desc_ready;
  beat_t       [NumRings-1:0] desc_data;
  ring_index_t [NumRings-1:0] desc_index;
  logic        [NumRings-1:0] desc_error;

  assign desc_valid = {desc_penc.valid, desc_pdec.valid, desc_enc.valid, desc_dec.valid};
  assign desc_data = {desc_penc.desc, desc_pdec.desc, desc_enc.desc, desc_dec.desc};
  assign desc_index = {desc_penc.index, desc_pdec.index, desc_enc.index, desc_dec.index};
  assign desc_error = {
    desc_penc.fetch_error, desc_pdec.fetch_error, desc_enc.fetch_error, desc_dec.fetch_error
  };
  assign desc_ready = free[27:24];
  assign {desc_penc.ready, desc_pdec.ready, desc_enc.ready, desc_dec.ready} = desc_ready;

  // DESIGN
  sfec_host_fetch #(
      .QueueDepth(QueueDepth),
      .RouteDepth(RouteDepth)
  ) u_dut (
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

  // START
  logic start;

  sfec_formal_start #(
      .ChoiceWidth(64)
  ) u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .choice(choice),
      .start (start)
  );

  // SOFTWARE
  // Descriptors are posted up to the ring size past CPL_CONS, and a completion is consumed
  // only after its descriptor was delivered. A ring is cleared only when disabled with
  // nothing in flight. DESC_PROD moves back by one while it stays at or ahead of DESC_CONS
  // after this cycle's burst, and CPL_CONS moves back by one while the fetched descriptors
  // stay within its window, even where that breaks the rule for DESC_PROD.
  // These moves, clears and other writes at random are limit writes. Posts and consumptions
  // move an index forward, so the fetch runs on with the older, smaller limits.
  ring_index_t [NumRings-1:0] delivered_q;
  logic        [NumRings-1:0] post;
  logic        [NumRings-1:0] consume;
  logic        [NumRings-1:0] retract_prod;
  logic        [NumRings-1:0] retract_cons;
  ring_index_t [NumRings-1:0] cons_next;
  ring_index_t [NumRings-1:0] size;
  slot_t       [NumRings-1:0] mask;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_software
    assign ring_size_log2[ring] = (size_log2_t'(choice[2*ring+:2]) % size_log2_t'(SizeLog2Top))
        + 1'b1;
    assign ring_weight[ring] = weight_t'(choice[8+2*ring+:2]);
    assign desc_base[ring] = beat_addr_t'(choice[16+6*ring+:6]);
    assign size[ring] = ring_index_t'(1) << ring_size_log2[ring];
    assign mask[ring] = slot_mask(ring_size_log2[ring]);

    assign post[ring] = free[ring] && RingsUsed[ring]
        && ((desc_prod[ring] - cpl_cons[ring]) < size[ring]);
    assign consume[ring] = free[4+ring] && (delivered_q[ring] != cpl_cons[ring]);
    assign ring_enable[ring] = free[12+ring] && RingsUsed[ring];
    assign ring_halted[ring] = free[16+ring];
    assign ring_clear[ring] = free[20+ring] && !ring_enable[ring]
        && (desc_cons[ring] == delivered_q[ring]);
    assign cons_next[ring] = desc_cons[ring]
        + ((u_dut.issue && u_dut.grant == ring_t'(ring)) ? ring_index_t'(u_dut.burst) : '0);
    assign retract_prod[ring] = free[32+ring] && !post[ring] && (desc_prod[ring] != cons_next[ring]);
    assign retract_cons[ring] = free[36+ring] && !consume[ring]
        && ((cons_next[ring] - cpl_cons[ring]) < size[ring]);
    assign limit_write[ring] = ring_clear[ring] || retract_prod[ring] || retract_cons[ring]
        || free[8+ring];

    always_ff @(posedge clk) begin
      if (!rst_n || ring_clear[ring]) begin
        desc_prod[ring]   <= '0;
        cpl_cons[ring]    <= '0;
        delivered_q[ring] <= '0;
      end else begin
        desc_prod[ring] <= desc_prod[ring] + ring_index_t'(post[ring])
            - ring_index_t'(retract_prod[ring]);
        cpl_cons[ring]  <= cpl_cons[ring] + ring_index_t'(consume[ring])
            - ring_index_t'(retract_cons[ring]);
        delivered_q[ring] <= delivered_q[ring]
            + ring_index_t'(desc_valid[ring] && desc_ready[ring]);
      end
    end
  end

  // MEMORY
  // Bursts are answered in request order, which the DMA guarantees to each client.
  tag_t                              memory_addr_q [MemoryDepth];
  logic          [BurstLenWidth-1:0] memory_len_q  [MemoryDepth];
  memory_slot_t                      memory_head_q;
  memory_count_t                     memory_count_q;
  logic          [BurstLenWidth-1:0] memory_beat_q;
  tag_t                              memory_tag;
  logic                              memory_end;
  logic                              request_fire;
  logic                              response_fire;

  assign fetch_rd.req_ready = free[28] && (memory_count_q != memory_count_t'(MemoryDepth));
  assign fetch_rd.rsp_valid = rst_n && free[29] && (memory_count_q != '0);
  assign memory_tag = memory_addr_q[memory_head_q] + tag_t'(memory_beat_q);
  assign memory_end = memory_beat_q == memory_len_q[memory_head_q];
  assign fetch_rd.rsp_last = memory_end;
  assign fetch_rd.rsp_error = faulty(memory_tag);
  assign fetch_rd.rsp_data = faulty(memory_tag) ? '0 : DataWidth'(memory_tag);
  assign request_fire = fetch_rd.req_valid && fetch_rd.req_ready;
  assign response_fire = fetch_rd.rsp_valid && fetch_rd.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      memory_head_q  <= '0;
      memory_count_q <= '0;
      memory_beat_q  <= '0;
    end else begin
      if (request_fire) begin
        memory_addr_q[memory_slot_t'(memory_head_q+memory_slot_t'(memory_count_q))] <=
            tag_t'(fetch_rd.req_addr);
        memory_len_q[memory_slot_t'(memory_head_q+memory_slot_t'(memory_count_q))] <=
            fetch_rd.req_len;
      end
      memory_count_q <= memory_count_q + memory_count_t'(request_fire)
          - memory_count_t'(response_fire && memory_end);
      if (response_fire) begin
        memory_beat_q <= memory_end ? '0 : memory_beat_q + 1'b1;
        if (memory_end) memory_head_q <= memory_head_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  // Every delivered descriptor is the next one of its ring and holds the beat fetched from
  // its slot, so none is lost, repeated or reordered. A burst reads slots of one ring only.
  logic [NumRings-1:0] burst_in_ring;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_check
    tag_t       expected_tag;
    logic       expected_error;
    beat_addr_t burst_offset;

    assign expected_tag = tag_t'(desc_base[ring]) + tag_t'(delivered_q[ring][SlotWidth-1:0]
        & mask[ring]);
    assign expected_error = faulty(expected_tag);

    assign burst_offset = fetch_rd.req_addr - desc_base[ring];
    assign burst_in_ring[ring] = RingsUsed[ring] && (burst_offset < beat_addr_t'(size[ring]))
        && ((burst_offset + beat_addr_t'(fetch_rd.req_len)) < beat_addr_t'(size[ring]));

`ifdef FORMAL
    always_comb begin
      if (rst_n && !start) begin
        assert (!desc_valid[ring] || (desc_index[ring] == delivered_q[ring]
            && desc_error[ring] == expected_error
            && desc_data[ring][TagWidth-1:0] == (expected_error ? '0 : expected_tag)));
        assert ((desc_prod[ring] - desc_cons[ring]) <= size[ring]);
        assert ((desc_cons[ring] - cpl_cons[ring]) <= size[ring]);
        cover (desc_valid[ring] && desc_error[ring] && delivered_q[ring] == 16'd1);
      end
    end
`else
    a_desc_next_of_ring :
    assert property (@(posedge clk) disable iff (!rst_n) desc_valid[ring] |->
        desc_index[ring] == delivered_q[ring] && desc_error[ring] == expected_error
        && desc_data[ring][TagWidth-1:0] == (expected_error ? '0 : expected_tag))
    else $error("ring %0d descriptor is not the next of its ring", ring);

    a_fetch_within_posted :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_prod[ring] - desc_cons[ring]) <= size[ring])
    else $error("ring %0d fetched past DESC_PROD", ring);

    a_fetch_within_completions :
    assert property (@(posedge clk) disable iff (!rst_n)
        (desc_cons[ring] - cpl_cons[ring]) <= size[ring])
    else $error("ring %0d fetched a slot whose completion is unconsumed", ring);
`endif

`ifdef FORMAL_REACH
    // RING WRAP
    // Descriptor S of a ring of S entries takes slot 0 again. This assertion fails once it
    // is delivered, and the reach task expects it to fail.
    always_comb begin
      if (rst_n && !start) begin
        wrap_delivered : assert (!(desc_valid[ring] && delivered_q[ring] == size[ring]));
      end
    end
`endif
  end

  // PROGRESS
  // An eligible ring waits at most progress_bound cycles in which the fetch could issue a
  // burst. Every other ring may take one turn first, each burst of which costs its issue
  // cycle and up to three cycles of waiting for its ring, and the ring's own limits take
  // two cycles to catch up. The count starts again at every burst of the ring and every
  // limit write, because such a write holds off the ring for two cycles.
  logic                 could_issue;
  logic  [NumRings-1:0] eligible;
  wait_t [NumRings-1:0] waited_q;
  wait_t [NumRings-1:0] progress_bound;

  assign could_issue = !fetch_rd.req_valid && u_dut.route_in_ready;

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_progress
    logic served;

    assign eligible[ring] = ring_enable[ring] && !ring_halted[ring]
        && (desc_prod[ring] != desc_cons[ring]) && ((desc_cons[ring] - cpl_cons[ring]) < size[ring])
        && (u_dut.credit_q[ring] != '0);
    assign served = u_dut.issue && (u_dut.grant == ring_t'(ring));

    always_comb begin
      progress_bound[ring] = wait_t'(2);
      for (int unsigned other = 0; other < NumRings; other++) begin
        if (other != ring && RingsUsed[other]) begin
          progress_bound[ring] += turn_cycles(ring_weight[other]);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !eligible[ring] || served || limit_write[ring]) begin
        waited_q[ring] <= '0;
      end else if (could_issue) begin
        waited_q[ring] <= waited_q[ring] + 1'b1;
      end
    end

`ifdef FORMAL
    always_comb begin
      if (rst_n && !start) begin
        ring_progress : assert (waited_q[ring] <= progress_bound[ring]);
        bound_met : cover (waited_q[ring] == progress_bound[ring] && served);
      end
    end
`else
    a_ring_progress :
    assert property (@(posedge clk) disable iff (!rst_n) waited_q[ring] <= progress_bound[ring])
    else $error("ring %0d waited past its bound for a fetch", ring);
`endif
  end

`ifdef FORMAL
  always_comb begin
    if (rst_n && !start) begin
      assert (!fetch_rd.req_valid || burst_in_ring != '0);
      cover (request_fire && fetch_rd.req_len == 4'd1 && fetch_rd.req_addr[5:0] == 6'd62);
    end
  end
`else
  a_burst_within_ring :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_rd.req_valid |-> burst_in_ring != '0)
  else $error("fetch burst leaves its ring");
`endif

endmodule
