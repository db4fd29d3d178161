// Joins the decoded segments into the payload, writes it and completes the polar decode jobs in ring order.
module sfec_pfront_out
  import sfec_pkg::*;
  import sfec_polar_pkg::*;
  import sfec_pfront_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // JOBS AND SEGMENTS
    input  logic                                       job_valid,
    output logic                                       job_ready,
    input  pfront_job_t                                job,
    input  logic                                       segment_valid,
    output logic                                       segment_ready,
    input  pfront_segment_t                            segment,
    // DECODED BITS
    input  logic                                       out_valid,
    output logic                                       out_ready,
    input  logic                 [PolarResultBits-1:0] out_bits,
    input  logic                                       out_last,
    input  logic                                       out_crc_ok,
    input  logic                 [PathMetricWidth-1:0] out_metric,
    input  logic                 [                3:0] out_crc_paths,
    // RESULTS
           sfec_dma_wr_if.client                       result_wr,
           sfec_cpl_if.source                          cpl
);

  localparam int unsigned GatherWidth = DataWidth + PolarResultBits;
  localparam int unsigned FillWidth = $clog2(DataWidth) + 1;
  localparam int unsigned ChunkWidth = $clog2(PolarResultBits) + 1;
  localparam int unsigned BeatIndexWidth = $clog2(ResultBeats);
  localparam int unsigned ByteCountWidth = $clog2(ResultBeats * StrbWidth + 1);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_RECEIVE,
    OUT_FLUSH,
    OUT_WRITE,
    OUT_WAIT,
    OUT_COMPLETE
  } state_e;

  state_e                       state_q;
  logic                         segment_q;
  logic                         error_q;
  logic   [PolarLog2NWidth-1:0] log2_n_q;
  logic   [                1:0] crc_ok_q;
  logic   [PathMetricWidth-1:0] metric_q    [2];
  logic   [                3:0] crc_paths_q [2];
  logic                         write_done;
  logic                         write_error;
  logic                         beat_end;

  assign beat_end = out_valid && out_ready && out_last;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= OUT_IDLE;
    end else begin
      case (state_q)
        OUT_IDLE: begin
          if (job_valid) state_q <= (job.fetch_error || job.invalid) ? OUT_COMPLETE : OUT_RECEIVE;
        end
        OUT_RECEIVE: begin
          if (beat_end && (segment_q == job.two_segments)) state_q <= OUT_FLUSH;
        end
        OUT_FLUSH: state_q <= error_q ? OUT_COMPLETE : OUT_WRITE;
        OUT_WRITE: state_q <= OUT_WAIT;
        OUT_WAIT: begin
          if (write_done) state_q <= OUT_COMPLETE;
        end
        OUT_COMPLETE: begin
          if (cpl.ready) state_q <= OUT_IDLE;
        end
        default:   state_q <= OUT_IDLE;
      endcase
    end
  end

  assign job_ready     = (state_q == OUT_COMPLETE) && cpl.ready;
  assign out_ready     = (state_q == OUT_RECEIVE) && segment_valid;
  assign segment_ready = beat_end;

  always_ff @(posedge clk) begin
    if (state_q == OUT_IDLE) begin
      segment_q <= 1'b0;
      error_q   <= 1'b0;
      crc_ok_q  <= '0;
      log2_n_q  <= '0;
      for (int unsigned index = 0; index < 2; index++) begin
        metric_q[index]    <= '0;
        crc_paths_q[index] <= '0;
      end
    end else if (beat_end) begin
      segment_q              <= 1'b1;
      error_q                <= error_q || segment.read_error;
      log2_n_q               <= segment.log2_n;
      crc_ok_q[segment_q]    <= out_crc_ok;
      metric_q[segment_q]    <= out_metric;
      crc_paths_q[segment_q] <= out_crc_paths;
    end else if ((state_q == OUT_WAIT) && write_done) begin
      error_q <= write_error;
    end
  end

  // PAYLOAD GATHER
  // Payload bits are packed in sequence order from bit 8 * first byte of the first beat.
  // Segment 0 of an odd payload loses its leading zero, and CRC bits are never taken.
  logic [    GatherWidth-1:0]                gather_q;
  logic [      FillWidth-1:0]                fill_q;
  logic [   PayloadWidth-1:0]                remaining_q;
  logic                                      drop_q;
  logic [ BeatIndexWidth-1:0]                beat_count_q;
  logic [    ResultBeats-1:0][DataWidth-1:0] beats_q;
  logic [     ChunkWidth-1:0]                take;
  logic [     ChunkWidth-1:0]                width;
  logic [PolarResultBits-1:0]                chunk;
  logic [    GatherWidth-1:0]                merged;
  logic [        FillWidth:0]                merged_fill;
  logic                                      beat_full;
  logic                                      accept;

  assign accept = out_valid && out_ready;
  assign take = (remaining_q < PayloadWidth'(PolarResultBits)) ? ChunkWidth'(remaining_q) :
      ChunkWidth'(PolarResultBits);
  assign width = take - ChunkWidth'(drop_q);

  always_comb begin
    logic [PolarResultBits-1:0] masked;
    for (int unsigned index = 0; index < PolarResultBits; index++) begin
      masked[index] = out_bits[index] && (ChunkWidth'(index) < take);
    end
    chunk = masked >> drop_q;
  end

  assign merged = gather_q | (GatherWidth'(chunk) << fill_q);
  assign merged_fill = (FillWidth + 1)'(fill_q) + (FillWidth + 1)'(width);
  assign beat_full = accept && (merged_fill >= (FillWidth + 1)'(DataWidth));

  // Bit 0 of a byte's sequence goes to its bit 7
  logic  [DataWidth-1:0] closing;
  beat_t                 closing_beat;

  assign closing = beat_full ? merged[DataWidth-1:0] : gather_q[DataWidth-1:0];

  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      closing_beat[8*(index/8)+7-(index%8)] = closing[index];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == OUT_IDLE) begin
      gather_q     <= '0;
      fill_q       <= FillWidth'({job.out_addr[BeatBytesLog2-1:0], 3'b000});
      remaining_q  <= job.segment_bits;
      drop_q       <= job.leading_zero;
      beat_count_q <= '0;
    end else if (accept) begin
      drop_q <= 1'b0;
      remaining_q <= remaining_q - PayloadWidth'(take);
      if (beat_full) begin
        gather_q     <= merged >> DataWidth;
        fill_q       <= FillWidth'(merged_fill - (FillWidth + 1)'(DataWidth));
        beat_count_q <= beat_count_q + 1'b1;
      end else begin
        gather_q <= merged;
        fill_q   <= FillWidth'(merged_fill);
      end
      if (out_last) begin
        remaining_q <= job.segment_bits;
      end
    end else if ((state_q == OUT_FLUSH) && (fill_q != '0)) begin
      beat_count_q <= beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_full || ((state_q == OUT_FLUSH) && (fill_q != '0))) begin
      beats_q[beat_count_q] <= closing_beat;
    end
  end

  // PAYLOAD WRITE
  logic [BeatIndexWidth-1:0] beat_index;

  sfec_polar_writer #(
      .MaxBeats(ResultBeats)
  ) u_writer (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (state_q == OUT_WRITE),
      .addr      (job.out_addr),
      .bytes     (ByteCountWidth'((job.payload_bits + PayloadWidth'(3'd7)) >> 3)),
      .done      (write_done),
      .error     (write_error),
      .beat_index(beat_index),
      .beat_data (beats_q[beat_index]),
      .out_wr    (result_wr)
  );

  // COMPLETION
  polar_dec_result_t result;

  always_comb begin
    result                = '0;
    result.num_seg        = job.two_segments ? 2'd2 : 2'd1;
    result.seg0_crc_ok    = crc_ok_q[0];
    result.seg1_crc_ok    = crc_ok_q[1];
    result.log2_n         = log2_n_q;
    result.seg0_metric    = metric_q[0];
    result.seg0_crc_paths = crc_paths_q[0];
    result.seg0_k         = job.k;
    if (job.two_segments) begin
      result.seg1_metric    = metric_q[1];
      result.seg1_crc_paths = crc_paths_q[1];
      result.seg1_k         = job.k;
    end
  end

  always_comb begin
    cpl.record = '0;
    cpl.record.desc_index = job.index;
    if (job.fetch_error) begin
      cpl.record.status = STATUS_FETCH_ERROR;
    end else begin
      cpl.record.cookie = job.cookie;
      if (job.invalid) begin
        cpl.record.status = STATUS_INVALID_PARAM;
      end else begin
        cpl.record.result = result;
        if (error_q) begin
          cpl.record.status = STATUS_AXI_ERROR;
        end else if (!crc_ok_q[0] || (job.two_segments && !crc_ok_q[1])) begin
          cpl.record.status = STATUS_CRC_FAIL;
        end else begin
          cpl.record.status = STATUS_OK;
        end
      end
    end
  end

  assign cpl.valid = state_q == OUT_COMPLETE;

endmodule
