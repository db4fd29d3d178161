// Ring order and exactly-once writes of completion records, with write errors, the halt and a full window.
module sfec_host_cpl_formal
  import sfec_pkg::*;
  import sfec_host_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] free,
    input logic [63:0] choice
);

  localparam int unsigned WindowLog2 = 2;
  localparam int unsigned Window = 1 << WindowLog2;
  localparam int unsigned WaitWidth = 3;

  typedef logic [WindowLog2-1:0] window_slot_t;

  // DESIGN
  sfec_dma_wr_if cpl_wr ();
  sfec_cpl_if cpl_dec ();
  sfec_cpl_if cpl_enc ();
  sfec_cpl_if cpl_pdec ();
  sfec_cpl_if cpl_penc ();

  size_log2_t  [NumRings-1:0] ring_size_log2;
  beat_addr_t  [NumRings-1:0] cpl_base;
  logic        [NumRings-1:0] ring_clear;
  ring_index_t [NumRings-1:0] cpl_prod;
  ring_index_t [NumRings-1:0] cpl_taken;
  logic        [NumRings-1:0] ring_halted;
  logic        [NumRings-1:0] writes_pending;
  logic        [NumRings-1:0] write_error;

  sfec_host_cpl #(
      .WindowLog2(WindowLog2)
  ) u_dut (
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
      .writes_pending(writes_pending),
      .write_error   (write_error)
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

  // PIPELINES
  // Each ring's pipeline offers its records in ring order and holds each one until taken.
  // The record carries its ring in the cookie.
  logic        [NumRings-1:0] record_valid_q;
  logic        [NumRings-1:0] record_ready;
  ring_index_t [NumRings-1:0] sent_q;
  cpl_record_t [NumRings-1:0] record;
  logic        [NumRings-1:0] record_taken;

  assign {cpl_penc.valid, cpl_pdec.valid, cpl_enc.valid, cpl_dec.valid} = record_valid_q;
  assign record_ready = {cpl_penc.ready, cpl_pdec.ready, cpl_enc.ready, cpl_dec.ready};
  assign cpl_dec.record = record[RingLdpcDecode];
  assign cpl_enc.record = record[RingLdpcEncode];
  assign cpl_pdec.record = record[RingPolarDecode];
  assign cpl_penc.record = record[RingPolarEncode];

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_pipeline
    assign ring_size_log2[ring] = size_log2_t'(choice[2*ring+:2]) + 1'b1;
    assign cpl_base[ring] = beat_addr_t'({2'(ring), choice[8+6*ring+:6]});
    assign record_taken[ring] = record_valid_q[ring] && record_ready[ring];

    always_comb begin
      record[ring] = '0;
      record[ring].desc_index = sent_q[ring];
      record[ring].cookie = 16'(ring);
    end

    // Software clears an idle ring only, after every record of it is written
    assign ring_clear[ring] = free[12+ring] && !record_valid_q[ring] && !writes_pending[ring]
        && (ring_halted[ring] || (cpl_prod[ring] == cpl_taken[ring]));

    always_ff @(posedge clk) begin
      if (!rst_n || ring_clear[ring]) begin
        record_valid_q[ring] <= 1'b0;
        sent_q[ring]         <= '0;
      end else begin
        if (!record_valid_q[ring] || record_ready[ring]) record_valid_q[ring] <= free[ring];
        sent_q[ring] <= sent_q[ring] + ring_index_t'(record_taken[ring]);
      end
    end
  end

  // MEMORY
  // Write responses come back in any order and may fail. A response names one outstanding
  // write chosen freely.
  logic         [NumRings-1:0][Window-1:0] open_q;
  logic                                    aw_fire;
  logic                                    w_fire;
  dma_tag_t                                aw_tag_q;
  ring_t                                   aw_ring;
  window_slot_t                            aw_slot;
  ring_t                                   b_ring;
  window_slot_t                            b_slot;
  cpl_record_t                             w_record;

  assign aw_fire = cpl_wr.aw_valid && cpl_wr.aw_ready;
  assign w_fire = cpl_wr.w_valid && cpl_wr.w_ready;
  assign cpl_wr.aw_ready = free[4];
  assign cpl_wr.w_ready = free[5];
  assign aw_ring = aw_tag_q[DmaTagWidth-1-:RingWidth];
  assign aw_slot = aw_tag_q[WindowLog2-1:0];
  assign b_ring = free[9:8];
  assign b_slot = free[11:10];
  assign cpl_wr.b_valid = rst_n && free[6] && open_q[b_ring][b_slot];
  assign cpl_wr.b_tag = {b_ring, (DmaTagWidth - RingWidth - WindowLog2)'(0), b_slot};
  assign cpl_wr.b_error = free[7];
  assign w_record = cpl_wr.w_data;

  always_ff @(posedge clk) begin
    if (aw_fire) aw_tag_q <= cpl_wr.aw_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (w_fire) open_q[aw_ring][aw_slot] <= 1'b1;
      if (cpl_wr.b_valid) open_q[b_ring][b_slot] <= 1'b0;
    end
  end

  // SCOREBOARD
  // Writes are counted per ring, and one chosen record of one chosen ring is followed
  // from its acceptance to its write response.
  ring_index_t  [NumRings-1:0] written_q;
  ring_t                       watch_ring;
  ring_index_t                 watch_index;
  logic                        watch_taken;
  logic                        watch_written;
  logic                        watch_response;
  logic                        watch_taken_q;
  logic                        watch_written_q;
  logic                        watch_ok_q;
  logic                        watch_failed_q;
  logic         [WaitWidth-1:0] watch_wait_q;
  ring_index_t                 prod_before_q;
  logic                        clear_before_q;

  assign watch_ring = choice[32+:RingWidth];
  assign watch_index = choice[40+:RingIndexWidth];
  assign watch_taken = record_taken[watch_ring] && !ring_halted[watch_ring]
      && sent_q[watch_ring] == watch_index;
  assign watch_written = w_fire && aw_ring == watch_ring && w_record.desc_index == watch_index;
  assign watch_response = cpl_wr.b_valid && b_ring == watch_ring
      && b_slot == window_slot_t'(watch_index) && watch_written_q
      && !watch_ok_q && !watch_failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (ring_clear[ring]) begin
          written_q[ring] <= '0;
        end else if (w_fire && aw_ring == ring_t'(ring)) begin
          written_q[ring] <= written_q[ring] + 1'b1;
        end
      end
    end
  end

  // The chosen index comes round again every 2^16 records, and each time starts afresh
  always_ff @(posedge clk) begin
    if (!rst_n || ring_clear[watch_ring]) begin
      watch_taken_q   <= 1'b0;
      watch_written_q <= 1'b0;
      watch_ok_q      <= 1'b0;
      watch_failed_q  <= 1'b0;
      watch_wait_q    <= '0;
    end else if (watch_taken) begin
      watch_taken_q   <= 1'b1;
      watch_written_q <= 1'b0;
      watch_ok_q      <= 1'b0;
      watch_failed_q  <= 1'b0;
      watch_wait_q    <= '0;
    end else begin
      if (watch_written) watch_written_q <= 1'b1;
      if (watch_response && !cpl_wr.b_error) watch_ok_q <= 1'b1;
      if (watch_response && cpl_wr.b_error) watch_failed_q <= 1'b1;
      if (watch_taken_q && !watch_written_q && cpl_wr.aw_ready && cpl_wr.w_ready) begin
        watch_wait_q <= watch_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    prod_before_q  <= cpl_prod[watch_ring];
    clear_before_q <= !rst_n || ring_clear[watch_ring];
  end

  // PROPERTIES
  // Records of a ring are written in ring order, once each, to their own slot. CPL_PROD
  // passes a record only after its write is acknowledged OKAY, a failed write halts the
  // ring, and an accepted record leaves within two cycles of a ready memory port.
  logic  prod_passed_watch;
  logic  address_ok;
  ring_t aw_ring_now;

  assign aw_ring_now = cpl_wr.aw_tag[DmaTagWidth-1-:RingWidth];

  assign prod_passed_watch = !clear_before_q && prod_before_q == watch_index
      && cpl_prod[watch_ring] != watch_index;
  assign address_ok = cpl_wr.aw_addr == cpl_base[aw_ring_now] + beat_addr_t'(
      w_record.desc_index[SlotWidth-1:0] & slot_mask(ring_size_log2[aw_ring_now]));

`ifdef FORMAL
  always_comb begin
    if (rst_n && !start) begin
      assert (!w_fire || w_record.desc_index == written_q[aw_ring]);
      assert (!w_fire || !open_q[aw_ring][aw_slot]);
      assert (!w_fire || w_record.cookie == 16'(aw_ring));
      assert (!cpl_wr.aw_valid || (address_ok && ring_t'(w_record.cookie) == aw_ring_now
          && window_slot_t'(cpl_wr.aw_tag) == window_slot_t'(w_record.desc_index)));
      assert (!prod_passed_watch || watch_ok_q);
      assert (!watch_failed_q || ring_halted[watch_ring]);
      assert (!watch_taken_q || watch_written_q || watch_wait_q <= 3'd1);
      cover (watch_failed_q && watch_index == 16'd2 && record_valid_q[watch_ring]);
      cover (open_q[watch_ring] == '1 && record_valid_q[watch_ring]);
    end
  end

  // INDUCTION HELPERS
  // Relations between the writer's state and the scoreboard. They are proved with the
  // properties above and keep the induction short.
  logic          out_full;
  ring_t         out_ring;
  cpl_record_t   out_record;
  logic          watch_held;

  assign out_full = u_dut.out_full_q;
  assign out_ring = u_dut.out_tag_q[DmaTagWidth-1-:RingWidth];
  assign out_record = u_dut.out_record_q;
  assign watch_held = out_full && out_ring == watch_ring && out_record.desc_index == watch_index;

  function automatic ring_index_t open_count(logic [Window-1:0] open);
    ring_index_t count;
    count = '0;
    for (int unsigned slot = 0; slot < Window; slot++) count = count + ring_index_t'(open[slot]);
    return count;
  endfunction

  always_comb begin
    if (rst_n && !start) begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        logic        holds;
        ring_index_t window_used;
        holds = out_full && out_ring == ring_t'(ring);
        window_used = written_q[ring] + ring_index_t'(holds) - cpl_prod[ring];
        assert (sent_q[ring] == cpl_taken[ring]);
        assert (ring_halted[ring] || cpl_taken[ring] == written_q[ring] + ring_index_t'(holds));
        assert (ring_index_t'(u_dut.window_count_q[ring]) == window_used);
        assert (window_used <= ring_index_t'(Window));
        assert (written_q[ring] - cpl_prod[ring] <= ring_index_t'(Window));
        assert (ring_index_t'(u_dut.pending_q[ring]) == open_count(open_q[ring])
            + ring_index_t'(holds));
        for (int unsigned slot = 0; slot < Window; slot++) begin
          window_slot_t offset;
          offset = window_slot_t'(slot) - window_slot_t'(cpl_prod[ring]);
          assert (!(open_q[ring][slot] && u_dut.acked_q[ring][slot]));
          assert (!(open_q[ring][slot] || u_dut.acked_q[ring][slot])
              || ring_index_t'(offset) < written_q[ring] - cpl_prod[ring]);
        end
      end

      if (out_full) begin
        assert (out_record.cookie == 16'(out_ring));
        assert (out_record.desc_index == written_q[out_ring]);
        assert (window_slot_t'(u_dut.out_tag_q) == window_slot_t'(out_record.desc_index));
        assert (u_dut.out_tag_q[DmaTagWidth-RingWidth-1:WindowLog2] == '0);
        assert (u_dut.out_addr_q == cpl_base[out_ring] + beat_addr_t'(
            out_record.desc_index[SlotWidth-1:0] & slot_mask(ring_size_log2[out_ring])));
        assert (!u_dut.out_aw_done_q || aw_tag_q == u_dut.out_tag_q);
      end

      begin
        ring_index_t  since_prod;
        logic         watch_open;
        window_slot_t watch_slot;
        since_prod = watch_index - cpl_prod[watch_ring];
        watch_open = since_prod < written_q[watch_ring] - cpl_prod[watch_ring];
        watch_slot = window_slot_t'(watch_index);
        assert (!(watch_taken_q && !watch_written_q) || watch_held);
        assert (!watch_held || (watch_taken_q && !watch_written_q));
        assert (!(watch_taken_q && !watch_written_q)
            || watch_wait_q == '0 || (watch_wait_q == 3'd1 && u_dut.out_aw_done_q));
        assert (!watch_open || watch_written_q);
        assert (!watch_open || !open_q[watch_ring][watch_slot]
            || (!watch_ok_q && !watch_failed_q));
        assert (!watch_open || !u_dut.acked_q[watch_ring][watch_slot] || watch_ok_q);
        assert (!watch_open || open_q[watch_ring][watch_slot]
            || u_dut.acked_q[watch_ring][watch_slot] || watch_failed_q);
        assert (!(watch_ok_q || watch_failed_q) || watch_written_q);
        assert (!watch_failed_q || !watch_ok_q);
      end
    end
  end

`else
  a_write_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> w_record.desc_index == written_q[aw_ring] && !open_q[aw_ring][aw_slot]
      && w_record.cookie == 16'(aw_ring))
  else $error("completion record written out of ring order or twice");

  a_write_to_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_wr.aw_valid |-> address_ok && ring_t'(w_record.cookie) == aw_ring_now
      && window_slot_t'(cpl_wr.aw_tag) == window_slot_t'(w_record.desc_index))
  else $error("completion record written outside its slot");

  a_prod_after_okay :
  assert property (@(posedge clk) disable iff (!rst_n) prod_passed_watch |-> watch_ok_q)
  else $error("CPL_PROD passed a record without an OKAY response");

  a_halt_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) watch_failed_q |-> ring_halted[watch_ring])
  else $error("failed completion write does not halt its ring");

  a_record_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_taken_q && !watch_written_q |-> watch_wait_q <= 3'd1)
  else $error("accepted completion record not written within two ready cycles");
`endif

endmodule
