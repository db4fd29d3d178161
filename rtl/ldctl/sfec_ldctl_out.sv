// Hard-decision output buffer of one engine in lane quarters, streamed 64 bits a beat.
module sfec_ldctl_out
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // COLUMN WRITE
    input  logic                           column_valid,
    input  logic     [InfoColumnWidth-1:0] column_index,
    input  logic     [          Lanes-1:0] column_bits,    // lane 0 first
    // OWNERSHIP
    input  pack_e                          pack,
    output logic     [    MaxSegments-1:0] segment_room,
    input  logic                           claim,
    input  logic     [   SegmentWidth-1:0] claim_segment,
    input  logic                           commit,
    input  logic                           discard,
    input  logic     [         ZWidth-1:0] z,
    input  logic     [         KWidth-1:0] k_prime,
    input  job_tag_t                       job,
    input  logic     [   CbIndexWidth-1:0] index,
    input  logic     [      IterWidth-1:0] iterations,
    input  logic                           converged,
    // HARD-DECISION STREAM
    output logic                           hd_valid,
    input  logic                           hd_ready,
    output logic                           hd_sop,
    output logic                           hd_eop,
    output logic     [               63:0] hd_data,
    output job_tag_t                       hd_job,
    output logic     [   CbIndexWidth-1:0] hd_index,
    output logic     [      IterWidth-1:0] hd_iterations,
    output logic                           hd_converged
);

  localparam int unsigned BeatBits = 64;
  localparam int unsigned AccBits = Lanes + BeatBits;
  localparam int unsigned CountWidth = ZWidth + 1;  // holds AccBits for every lane count
  localparam int unsigned NumQuarters = 4;
  localparam int unsigned QuarterLanes = Lanes / NumQuarters;
  localparam int unsigned QueueDepth = NumQuarters;

  typedef logic [NumQuarters-1:0] quarter_mask_t;

  // A packed segment sits in the quarters its lanes occupy in the bank, so the segments
  // of one group never share storage and each drains while the next one is read out.
  typedef struct packed {
    logic [ZWidth-1:0]       z;
    logic [KWidth-1:0]       k_prime;
    job_tag_t                job;
    logic [CbIndexWidth-1:0] index;
    logic [IterWidth-1:0]    iterations;
    logic                    converged;
    quarter_mask_t           quarters;
    logic [SegmentWidth-1:0] base;
  } entry_t;

  function automatic quarter_mask_t quarters_of(pack_e pack_mode, logic [SegmentWidth-1:0] seg);
    case (pack_mode)
      PACK_TWO:  return seg[0] ? 4'b1100 : 4'b0011;
      PACK_FOUR: return quarter_mask_t'(1) << seg;
      PACK_ONE:  return 4'b1111;
      default:   return 4'b1111;
    endcase
  endfunction

  function automatic logic [SegmentWidth-1:0] base_of(pack_e pack_mode,
                                                      logic [SegmentWidth-1:0] seg);
    case (pack_mode)
      PACK_TWO:  return {seg[0], 1'b0};
      PACK_FOUR: return seg;
      PACK_ONE:  return '0;
      default:   return '0;
    endcase
  endfunction

  // QUARTER OWNERSHIP
  quarter_mask_t occupied;
  quarter_mask_t claim_quarters;
  quarter_mask_t held_quarters;
  logic [SegmentWidth-1:0] held_base;
  logic stream_active;
  logic stream_end;
  quarter_mask_t stream_quarters;
  logic [ZWidth-1:0] stream_z;

  assign claim_quarters = quarters_of(pack, claim_segment);

  always_comb begin
    for (int unsigned candidate = 0; candidate < MaxSegments; candidate++) begin
      segment_room[candidate] = ((occupied & quarters_of(pack, SegmentWidth'(candidate))) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied      <= '0;
      held_quarters <= '0;
      held_base     <= '0;
    end else begin
      if (claim) begin
        held_quarters <= claim_quarters;
        held_base     <= base_of(pack, claim_segment);
      end
      occupied <= (occupied | (claim ? claim_quarters : '0)) &
          ~(discard ? held_quarters : '0) & ~(stream_end ? stream_quarters : '0);
    end
  end

  // BUFFER
  logic [NumQuarters-1:0] fetch;
  logic [InfoColumnWidth-1:0] fetch_column;
  logic [NumQuarters-1:0][QuarterLanes-1:0] quarter_data;
  logic [NumQuarters-1:0][QuarterLanes-1:0] write_data;

  // Each quarter takes the slice of the lane-0 column that lands on it.
  always_comb begin
    for (int unsigned quarter = 0; quarter < NumQuarters; quarter++) begin
      write_data[quarter] = column_bits[0+:QuarterLanes];
      for (int unsigned offset = 1; offset < NumQuarters; offset++) begin
        if ((quarter >= offset) && (held_base == SegmentWidth'(quarter - offset))) begin
          write_data[quarter] = column_bits[offset*QuarterLanes+:QuarterLanes];
        end
      end
    end
  end

  for (genvar quarter = 0; quarter < NumQuarters; quarter++) begin : g_quarter
    sfec_ram_1r1w #(
        .Width(QuarterLanes),
        .Depth(Bg1InfoColumns)
    ) u_buffer (
        .clk  (clk),
        .we   (column_valid && held_quarters[quarter]),
        .waddr(column_index),
        .wdata(write_data[quarter]),
        .re   (fetch[quarter]),
        .raddr(fetch_column),
        .rdata(quarter_data[quarter])
    );
  end

  // COMMIT QUEUE
  entry_t commit_entry;
  entry_t queue_head;
  logic queue_push;
  logic queue_valid;
  logic queue_pop;
  logic stream_start;
  // Quarter ownership bounds the queue to one entry a quarter, so it never fills
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_entry = '{
          z: z,
          k_prime: k_prime,
          job: job,
          index: index,
          iterations: iterations,
          converged: converged,
          quarters: held_quarters,
          base: held_base
      };

  // A commit into an empty buffer starts its stream in the same cycle.
  assign stream_start = !stream_active && (queue_valid || commit);
  assign queue_pop = stream_start && queue_valid;
  assign queue_push = commit && !(stream_start && !queue_valid);

  sfec_fifo #(
      .Width($bits(entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (commit_entry),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count)
  );

  // FETCH
  logic [KWidth-1:0] fetch_left;
  logic fetch_any;
  logic in_flight;
  logic [CountWidth-1:0] in_flight_bits;
  logic [CountWidth-1:0] fetch_bits;
  logic [CountWidth-1:0] count;
  logic [NumQuarters-1:0] slice_first;  // quarter that holds the first lanes
  logic slice_second_low;  // second quarter of lanes from quarter 1
  logic slice_second_high;  // second quarter of lanes from quarter 3
  logic slice_upper;  // lanes past a half belong to the stream
  entry_t start_entry;
  logic [Lanes-1:0] fetch_data;

  assign fetch_bits = (fetch_left < KWidth'(stream_z)) ? CountWidth'(fetch_left) :
      CountWidth'(stream_z);
  assign fetch_any = stream_active && (fetch_left != '0) &&
      ((count + (in_flight ? in_flight_bits : '0)) <= CountWidth'(BeatBits));
  assign fetch = fetch_any ? stream_quarters : '0;
  assign start_entry = queue_valid ? queue_head : commit_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_left        <= '0;
      fetch_column      <= '0;
      in_flight         <= 1'b0;
      in_flight_bits    <= '0;
      stream_quarters   <= '0;
      stream_z          <= '0;
      hd_job            <= '0;
      hd_index          <= '0;
      hd_iterations     <= '0;
      hd_converged      <= 1'b0;
      slice_first       <= '0;
      slice_second_low  <= 1'b0;
      slice_second_high <= 1'b0;
      slice_upper       <= 1'b0;
    end else begin
      in_flight <= fetch_any;
      if (stream_start) begin
        stream_quarters   <= start_entry.quarters;
        stream_z          <= start_entry.z;
        hd_job            <= start_entry.job;
        hd_index          <= start_entry.index;
        hd_iterations     <= start_entry.iterations;
        hd_converged      <= start_entry.converged;
        fetch_left        <= start_entry.k_prime;
        fetch_column      <= '0;
        slice_first       <= quarter_mask_t'(1) << start_entry.base;
        slice_second_low  <= (start_entry.quarters[1:0] == 2'b11);
        slice_second_high <= (start_entry.quarters == 4'b1100);
        slice_upper       <= (start_entry.quarters == 4'b1111);
      end else if (fetch_any) begin
        fetch_left     <= fetch_left - KWidth'(fetch_bits);
        fetch_column   <= fetch_column + 1'b1;
        in_flight_bits <= fetch_bits;
      end
    end
  end

  // Quarters outside the stream read as zero, because they may hold other segments.
  always_comb begin
    fetch_data = '0;
    for (int unsigned quarter = 0; quarter < NumQuarters; quarter++) begin
      if (slice_first[quarter]) begin
        fetch_data[0+:QuarterLanes] = quarter_data[quarter];
      end
    end
    if (slice_second_low) begin
      fetch_data[QuarterLanes+:QuarterLanes] = quarter_data[1];
    end
    if (slice_second_high) begin
      fetch_data[QuarterLanes+:QuarterLanes] = quarter_data[3];
    end
    if (slice_upper) begin
      fetch_data[2*QuarterLanes+:QuarterLanes] = quarter_data[2];
      fetch_data[3*QuarterLanes+:QuarterLanes] = quarter_data[3];
    end
  end

  // PACKING
  logic [AccBits-1:0] acc;
  logic [AccBits-1:0] acc_shifted;
  logic [AccBits-1:0] incoming;
  logic [CountWidth-1:0] count_shifted;
  logic beat_available;
  logic beat_valid;
  logic final_beat;
  logic emit;
  logic first_beat;

  assign final_beat = (fetch_left == '0) && !in_flight && (count <= CountWidth'(BeatBits));
  assign beat_available = stream_active &&
      ((count >= CountWidth'(BeatBits)) || (final_beat && (count != '0)));
  assign emit = beat_available && (!beat_valid || hd_ready);

  always_comb begin
    acc_shifted   = emit ? (acc << BeatBits) : acc;
    count_shifted = emit ? (final_beat ? '0 : count - CountWidth'(BeatBits)) : count;
    incoming      = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      incoming[AccBits-1-lane] = fetch_data[lane];
    end
    incoming = incoming >> count_shifted;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc   <= '0;
      count <= '0;
    end else if (stream_start) begin
      acc   <= '0;
      count <= '0;
    end else if (in_flight) begin
      acc   <= acc_shifted | incoming;
      count <= count_shifted + in_flight_bits;
    end else begin
      acc   <= acc_shifted;
      count <= count_shifted;
    end
  end

  // BEAT REGISTER
  assign hd_valid   = beat_valid;
  assign stream_end = beat_valid && hd_ready && hd_eop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      hd_sop     <= 1'b0;
      hd_eop     <= 1'b0;
      hd_data    <= '0;
      first_beat <= 1'b0;
    end else begin
      if (stream_start) begin
        first_beat <= 1'b1;
      end
      if (emit) begin
        beat_valid <= 1'b1;
        hd_sop     <= first_beat;
        hd_eop     <= final_beat;
        hd_data    <= acc[AccBits-1-:BeatBits];
        first_beat <= 1'b0;
      end else if (hd_ready) begin
        beat_valid <= 1'b0;
      end
    end
  end

  // STREAM OWNERSHIP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_active <= 1'b0;
    end else if (stream_start) begin
      stream_active <= 1'b1;
    end else if (stream_end) begin
      stream_active <= 1'b0;
    end
  end

endmodule
