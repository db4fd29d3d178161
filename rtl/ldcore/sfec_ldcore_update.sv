// APP update of a finished layer from its Q buffer, with the row parity and sign-change checks.
module sfec_ldcore_update
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic      [     ZWidth-1:0] z,
    input  pack_e                       pack,
    // FINALIZED LAYERS
    input  logic                        final_valid,
    input  logic      [  SlotWidth-1:0] final_slot,
    input  cn_final_t [      Lanes-1:0] final_data,
    // Q BUFFER READ DATA
    input  logic                        valid,
    input  logic      [  SlotWidth-1:0] slot,
    input  logic      [DegreeWidth-1:0] index,
    input  logic                        first,
    input  logic                        last,
    input  q_entry_t  [      Lanes-1:0] q_entry,
    // NEW APP VALUES, ROTATED
    output app_t      [      Lanes-1:0] app,
    // EARLY-TERMINATION CHECK OF THE LAYER
    output logic                        et_valid,
    output logic      [MaxSegments-1:0] et_ok
);

  // SLOT RECORDS
  cn_final_t [NumSlots-1:0][Lanes-1:0] slot_record;

  always_ff @(posedge clk) begin
    if (final_valid) begin
      slot_record[final_slot] <= final_data;
    end
  end

  // NEW APP VALUES
  // Select the slot once for all lanes. Selected per lane, it makes synthesis build a
  // full-width multiplexer for every lane, which stalls it at 384 lanes.
  cn_final_t [Lanes-1:0] slot_current;
  app_t [Lanes-1:0] app_next;
  logic [Lanes-1:0] old_sign_next;

  assign slot_current = slot_record[slot];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      cn_final_t record;
      msg_mag_t  magnitude;
      record = slot_current[lane];
      magnitude = (index == record.index) ? record.mag2 : record.mag1;
      app_next[lane] = sat_app(widen(q_entry[lane].q) +
                               message_value(record.parity ^ negative(q_entry[lane].q), magnitude));
      old_sign_next[lane] = q_entry[lane].old_sign;
    end
  end

  logic             valid_q;
  logic             first_q;
  logic             last_q;
  logic [Lanes-1:0] old_sign_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid;
    end
  end

  always_ff @(posedge clk) begin
    first_q    <= first;
    last_q     <= last;
    app        <= app_next;
    old_sign_q <= old_sign_next;
  end

  // ROW PARITY AND SIGN CHANGES
  logic [Lanes-1:0] parity;
  logic [Lanes-1:0] changed;
  logic [Lanes-1:0] parity_next;
  logic [Lanes-1:0] changed_next;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic new_sign;
      new_sign = negative(app[lane]);
      parity_next[lane] = (first_q ? 1'b0 : parity[lane]) ^ new_sign;
      changed_next[lane] = (first_q ? 1'b0 : changed[lane]) | (new_sign ^ old_sign_q[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q) begin
      parity  <= parity_next;
      changed <= changed_next;
    end
  end

  // LAYER VERDICT
  function automatic int unsigned segment_of(pack_e mode, int unsigned lane);
    case (mode)
      PACK_ONE:  return 0;
      PACK_TWO:  return lane / (Lanes / 2);
      PACK_FOUR: return lane / (Lanes / 4);
      default:   return 0;
    endcase
  endfunction

  function automatic int unsigned local_lane(pack_e mode, int unsigned lane);
    case (mode)
      PACK_ONE:  return lane;
      PACK_TWO:  return lane % (Lanes / 2);
      PACK_FOUR: return lane % (Lanes / 4);
      default:   return lane;
    endcase
  endfunction

  logic                   verdict_q;
  logic [MaxSegments-1:0] segment_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_q <= 1'b0;
      et_valid  <= 1'b0;
    end else begin
      verdict_q <= valid_q && last_q;
      et_valid  <= verdict_q;
    end
  end

  // The finished layer's flags are still in the accumulators in this cycle.
  always_comb begin
    segment_bad = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if ((ZWidth'(local_lane(pack, lane)) < z) && (parity[lane] || changed[lane])) begin
        segment_bad[segment_of(pack, lane)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_q) begin
      et_ok <= ~segment_bad;
    end
  end

endmodule
