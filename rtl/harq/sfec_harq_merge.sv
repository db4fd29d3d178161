// Adds stored soft values to the llr stream and packs the write-back stream.
module sfec_harq_merge
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              plan_valid,
    output logic              plan_ready,
    input  harq_plan_t        plan,
    input  logic              stored_valid,
    output logic              stored_ready,
    input  beat_t             stored_data,
    output logic              pack_valid,
    input  logic              pack_ready,
    output beat_t             pack_data,
    output logic              last_valid,
    output job_tag_t          last_job,
           sfec_llr_if.source llr_out
);

  typedef enum logic {
    MERGE_STREAM,
    MERGE_TAIL
  } merge_state_e;

  typedef logic [BitOffsetWidth:0] bit_end_t;

  localparam bit_end_t BeatBits = bit_end_t'(DataWidth);

  merge_state_e                      state_q;
  job_tag_t                          job_q;
  logic                              last_q;
  run_beats_t                        read_left_q;
  run_beats_t                        write_left_q;
  beat_t                             window_q       [2];
  logic         [               1:0] window_valid_q;
  logic         [BitOffsetWidth-1:0] offset_q;
  logic         [      PackBits-1:0] pack_q;
  logic         [BitOffsetWidth-1:0] pack_offset_q;

  harq_beat_t                        beat;
  logic                              out_ready;
  logic                              out_valid;
  harq_beat_t                        out_beat;

  assign beat = plan.beat;

  // STREAM CONDITIONS
  bit_end_t       combine_end;
  bit_end_t       write_end;
  logic           need_first;
  logic           need_second;
  logic           emit;
  logic           can_take;
  logic           take;
  logic     [1:0] stream_pops;

  assign combine_end = bit_end_t'(offset_q) + bit_end_t'(plan.combine_lanes) * bit_end_t'(LlrWidth);
  assign write_end = bit_end_t'(pack_offset_q) +
      bit_end_t'(plan.writeback_lanes) * bit_end_t'(LlrWidth);
  assign need_first = (plan.combine_lanes != '0);
  assign need_second = (combine_end > BeatBits);
  assign emit = (write_end >= BeatBits);

  // Once the block's last stored value is used, the beats holding it are released
  always_comb begin
    if (plan.combine_last) begin
      stream_pops = need_second ? 2'd2 : 2'd1;
    end else begin
      stream_pops = (combine_end >= BeatBits) ? 2'd1 : 2'd0;
    end
  end

  assign can_take = plan_valid && (state_q == MERGE_STREAM) && out_ready &&
      (!need_first || window_valid_q[0]) && (!need_second || window_valid_q[1]);
  assign take = can_take && (!emit || pack_ready);
  assign plan_ready = take;

  // COMBINE
  logic       [WindowBits-1:0] window_bits;
  logic       [ GroupBits-1:0] stored_bits;
  llr_group_t                  merged;
  llr_group_t                  packed_values;

  assign window_bits = {window_q[1], window_q[0]};
  assign stored_bits = GroupBits'(window_bits >> offset_q);

  function automatic llr_t saturating_add(llr_t a, llr_t b);
    logic signed [LlrWidth:0] sum;
    sum = (LlrWidth + 1)'(a) + (LlrWidth + 1)'(b);
    if (sum > (LlrWidth + 1)'(LlrMax)) begin
      return llr_t'(LlrMax);
    end else if (sum < -(LlrWidth + 1)'(LlrMax)) begin
      return llr_t'(-LlrMax);
    end
    return llr_t'(sum);
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
      llr_t value;
      value = signed'(beat.llr[lane]);
      if (lane_count_t'(lane) < plan.combine_lanes) begin
        value =
            saturating_add(signed'(beat.llr[lane]), signed'(stored_bits[lane*LlrWidth+:LlrWidth]));
      end
      if (plan.filler[lane]) begin
        value = llr_t'(LlrMax);
      end
      merged[lane] = unsigned'(value);
      packed_values[lane] = (lane_count_t'(lane) < plan.writeback_lanes) ? unsigned'(value) : '0;
    end
  end

  // PACK
  logic [PackBits-1:0] pack_next;

  assign pack_next = pack_q | (PackBits'(packed_values) << pack_offset_q);

  always_comb begin
    if (state_q == MERGE_TAIL) begin
      pack_valid = (write_left_q != '0);
      pack_data  = pack_q[DataWidth-1:0];
    end else begin
      pack_valid = can_take && emit;
      pack_data  = pack_next[DataWidth-1:0];
    end
  end

  // BLOCK STATE
  logic             tail_pop;
  logic       [1:0] pops;
  run_beats_t       read_left_next;
  run_beats_t       write_left_next;
  logic             tail_needed;

  assign tail_pop = (state_q == MERGE_TAIL) && (read_left_q != '0) && window_valid_q[0];
  assign pops = take ? stream_pops : {1'b0, tail_pop};

  always_comb begin
    read_left_next  = read_left_q - run_beats_t'(pops);
    write_left_next = write_left_q - run_beats_t'(pack_valid && pack_ready);
    if (take && beat.sop) begin
      read_left_next  = plan.combine_active ? plan.read_beats : '0;
      write_left_next = plan.writeback_active ? plan.write_beats : '0;
    end
  end

  assign tail_needed = (read_left_next != '0) || (write_left_next != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= MERGE_STREAM;
      read_left_q <= '0;
      write_left_q <= '0;
    end else begin
      read_left_q  <= read_left_next;
      write_left_q <= write_left_next;
      if (state_q == MERGE_STREAM) begin
        if (take && beat.eop && tail_needed) begin
          state_q <= MERGE_TAIL;
        end
      end else if (!tail_needed) begin
        state_q <= MERGE_STREAM;
      end
    end
  end

  // A block has passed when its last beat leaves the unit
  logic out_fire;

  assign out_fire   = llr_out.valid && llr_out.ready;
  assign last_valid = out_fire && llr_out.eop && (llr_out.sop ? llr_out.cmd.last : last_q);
  assign last_job   = llr_out.sop ? llr_out.cmd.job : job_q;

  always_ff @(posedge clk) begin
    if (out_fire && llr_out.sop) begin
      job_q  <= llr_out.cmd.job;
      last_q <= llr_out.cmd.last;
    end
  end

  // OFFSETS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q <= '0;
      pack_offset_q <= '0;
      pack_q <= '0;
    end else if (take && beat.sop) begin
      offset_q <= '0;
      pack_offset_q <= '0;
      pack_q <= '0;
    end else if (take) begin
      offset_q <= BitOffsetWidth'(plan.combine_last ? '0 : combine_end);
      pack_offset_q <= BitOffsetWidth'(write_end);
      pack_q <= emit ? (pack_next >> DataWidth) : pack_next;
    end else if (pack_valid && pack_ready) begin
      pack_q <= '0;
    end
  end

  // WINDOW
  // Slot 1 is empty whenever a stored beat is taken, so the beat lands in the first slot
  // left free by this cycle's pops.
  assign stored_ready = !window_valid_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid_q <= '0;
    end else begin
      logic [1:0] valid_after;
      case (pops)
        2'd0: valid_after = window_valid_q;
        2'd1: valid_after = {1'b0, window_valid_q[1]};
        default: valid_after = 2'b00;
      endcase
      if (stored_valid && stored_ready) begin
        if (!valid_after[0]) begin
          valid_after[0] = 1'b1;
        end else begin
          valid_after[1] = 1'b1;
        end
      end
      window_valid_q <= valid_after;
    end
  end

  always_ff @(posedge clk) begin
    logic first_free;
    first_free = (pops != 2'd0) ? !(pops == 2'd1 && window_valid_q[1]) : !window_valid_q[0];
    if (pops == 2'd1) begin
      window_q[0] <= window_q[1];
    end
    if (stored_valid && stored_ready) begin
      if (first_free) begin
        window_q[0] <= stored_data;
      end else begin
        window_q[1] <= stored_data;
      end
    end
  end

  // OUTPUT
  always_comb begin
    out_beat = beat;
    out_beat.llr = merged;
  end

  sfec_skid #(
      .Width($bits(harq_beat_t))
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take),
      .in_ready(out_ready),
      .in_data(out_beat),
      .out_valid(out_valid),
      .out_ready(llr_out.ready),
      .out_data({llr_out.sop, llr_out.eop, llr_out.cmd, llr_out.column, llr_out.group, llr_out.llr})
  );

  assign llr_out.valid = out_valid;

endmodule
