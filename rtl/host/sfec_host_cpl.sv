// Completion writer that moves each ring's producer index in ring order.
module sfec_host_cpl
  import sfec_pkg::*;
  import sfec_host_pkg::*;
#(
    parameter int unsigned WindowLog2 = 4
) (
    input logic clk,
    input logic rst_n,
    sfec_dma_wr_if.client cpl_wr,
    sfec_cpl_if.sink cpl_dec,
    sfec_cpl_if.sink cpl_enc,
    sfec_cpl_if.sink cpl_pdec,
    sfec_cpl_if.sink cpl_penc,
    input size_log2_t [NumRings-1:0] ring_size_log2,
    input beat_addr_t [NumRings-1:0] cpl_base,
    input logic [NumRings-1:0] ring_clear,
    output ring_index_t [NumRings-1:0] cpl_prod,
    output ring_index_t [NumRings-1:0] cpl_taken,  // records accepted from the pipeline
    output logic [NumRings-1:0] ring_halted,
    output logic [NumRings-1:0] writes_pending,
    output logic [NumRings-1:0] write_error
);

  localparam int unsigned Window = 1 << WindowLog2;
  localparam int unsigned WindowCountWidth = WindowLog2 + 1;

  typedef logic [WindowLog2-1:0] window_slot_t;
  typedef logic [WindowCountWidth-1:0] window_count_t;

  typedef struct packed {
    ring_t                                       ring;
    logic [DmaTagWidth-RingWidth-WindowLog2-1:0] zero;
    window_slot_t                                slot;
  } tag_t;

  // RECORD INPUTS
  logic        [NumRings-1:0] record_valid;
  logic        [NumRings-1:0] record_ready;
  cpl_record_t [NumRings-1:0] record;

  assign record_valid[RingLdpcDecode] = cpl_dec.valid;
  assign record[RingLdpcDecode] = cpl_dec.record;
  assign cpl_dec.ready = record_ready[RingLdpcDecode];

  assign record_valid[RingLdpcEncode] = cpl_enc.valid;
  assign record[RingLdpcEncode] = cpl_enc.record;
  assign cpl_enc.ready = record_ready[RingLdpcEncode];

  assign record_valid[RingPolarDecode] = cpl_pdec.valid;
  assign record[RingPolarDecode] = cpl_pdec.record;
  assign cpl_pdec.ready = record_ready[RingPolarDecode];

  assign record_valid[RingPolarEncode] = cpl_penc.valid;
  assign record[RingPolarEncode] = cpl_penc.record;
  assign cpl_penc.ready = record_ready[RingPolarEncode];

  // RING STATE
  ring_index_t   [NumRings-1:0]             cpl_prod_q;
  ring_index_t   [NumRings-1:0]             taken_q;
  window_count_t [NumRings-1:0]             window_count_q;
  window_count_t [NumRings-1:0]             pending_q;
  logic          [NumRings-1:0][Window-1:0] acked_q;
  logic          [NumRings-1:0]             halted_q;

  assign cpl_prod = cpl_prod_q;
  assign cpl_taken = taken_q;
  assign ring_halted = halted_q;

  // ARBITRATION
  // A halted ring's records are taken and dropped, so its pipeline drains.
  logic                 out_full_q;
  logic  [NumRings-1:0] want;
  ring_t                grant;
  ring_t                last_grant_q;
  logic                 take;

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      want[ring] = record_valid[ring] && !halted_q[ring]
          && (window_count_q[ring] != window_count_t'(Window));
    end
  end

  assign grant = round_robin(want, last_grant_q);
  assign take  = !out_full_q && (want != '0);

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      record_ready[ring] = halted_q[ring] || (take && (grant == ring_t'(ring)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant_q <= '0;
    end else if (take) begin
      last_grant_q <= grant;
    end
  end

  // RECORD WRITE
  logic        out_aw_done_q;
  beat_addr_t  out_addr_q;
  tag_t        out_tag_q;
  cpl_record_t out_record_q;

  assign cpl_wr.aw_valid = out_full_q && !out_aw_done_q;
  assign cpl_wr.aw_addr  = out_addr_q;
  assign cpl_wr.aw_len   = '0;
  assign cpl_wr.aw_tag   = out_tag_q;
  assign cpl_wr.w_valid  = out_full_q && out_aw_done_q;
  assign cpl_wr.w_data   = out_record_q;
  assign cpl_wr.w_strb   = '1;
  assign cpl_wr.w_last   = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full_q    <= 1'b0;
      out_aw_done_q <= 1'b0;
    end else if (take) begin
      out_full_q    <= 1'b1;
      out_aw_done_q <= 1'b0;
    end else begin
      if (cpl_wr.aw_valid && cpl_wr.aw_ready) begin
        out_aw_done_q <= 1'b1;
      end
      if (cpl_wr.w_valid && cpl_wr.w_ready) begin
        out_full_q <= 1'b0;
      end
    end
  end

  // Each ring's next record address lags taken_q by a cycle. The write register needs three
  // cycles to empty, so no record is taken before its address is current.
  beat_addr_t [NumRings-1:0] next_addr_q;

  always_ff @(posedge clk) begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      slot_t slot;
      slot = taken_q[ring][SlotWidth-1:0] & slot_mask(ring_size_log2[ring]);
      next_addr_q[ring] <= cpl_base[ring] + beat_addr_t'(slot);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_addr_q <= next_addr_q[grant];
      out_tag_q <= '{ring: grant, zero: '0, slot: taken_q[grant][WindowLog2-1:0]};
      out_record_q <= record[grant];
    end
  end

  // WRITE RESPONSES
  tag_t b_tag;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tag_bits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_tag = cpl_wr.b_tag;
  assign unused_tag_bits = ^b_tag.zero;

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      write_error[ring] = cpl_wr.b_valid && cpl_wr.b_error && (b_tag.ring == ring_t'(ring));
      writes_pending[ring] = (pending_q[ring] != '0);
    end
  end

  // PRODUCER INDICES
  // CPL_PROD passes a record only once its own write has an OKAY response, so a failed
  // record stops it there for good.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_prod_q     <= '0;
      taken_q        <= '0;
      window_count_q <= '0;
      pending_q      <= '0;
      acked_q        <= '0;
      halted_q       <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        logic              write_here;
        logic              response_here;
        logic              advance;
        logic [Window-1:0] acked;

        write_here    = take && (grant == ring_t'(ring));
        response_here = cpl_wr.b_valid && (b_tag.ring == ring_t'(ring));
        advance       = acked_q[ring][cpl_prod_q[ring][WindowLog2-1:0]];

        acked         = acked_q[ring];
        if (response_here && !cpl_wr.b_error) begin
          acked[b_tag.slot] = 1'b1;
        end
        if (advance) begin
          acked[cpl_prod_q[ring][WindowLog2-1:0]] = 1'b0;
        end

        if (ring_clear[ring]) begin
          cpl_prod_q[ring]     <= '0;
          taken_q[ring]        <= '0;
          window_count_q[ring] <= '0;
          acked_q[ring]        <= '0;
          halted_q[ring]       <= 1'b0;
        end else begin
          if (advance) begin
            cpl_prod_q[ring] <= cpl_prod_q[ring] + 1'b1;
          end
          if (record_valid[ring] && record_ready[ring]) begin
            taken_q[ring] <= taken_q[ring] + 1'b1;
          end
          window_count_q[ring] <= window_count_q[ring] + window_count_t'(write_here)
              - window_count_t'(advance);
          acked_q[ring] <= acked;
          if (write_error[ring]) begin
            halted_q[ring] <= 1'b1;
          end
        end

        pending_q[ring] <= pending_q[ring] + window_count_t'(write_here)
            - window_count_t'(response_here);
      end
    end
  end

endmodule
