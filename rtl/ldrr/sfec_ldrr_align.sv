// Turns the returned beats of a block into 64-LLR chunks starting at the block's first LLR.
module sfec_ldrr_align
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       start,
    input logic [ BeatCountWidth-1:0] start_beats,
    input logic [ChunkCountWidth-1:0] start_chunks,
    input logic [  BeatBytesLog2-1:0] start_offset,

    input  logic         record_valid,
    output logic         record_ready,
    input  ldrr_record_t record,

    input  logic       beat_valid,
    output logic       beat_ready,
    input  ldrr_beat_t beat,

    output logic   chunk_valid,
    input  logic   chunk_ready,
    output chunk_t chunk,
    output logic   chunk_last,

    output logic read_error
);

  localparam logic [ChunkCountWidth-1:0] LastChunk = 1;

  logic                         active_q;
  logic   [ BeatCountWidth-1:0] beats_left_q;
  logic   [ChunkCountWidth-1:0] chunks_left_q;
  logic   [  BeatBytesLog2-1:0] offset_q;
  logic                         record_open_q;
  logic                         record_skipped_q;
  logic   [  BurstLenWidth-1:0] record_left_q;  // beats after the current one
  logic                         have_previous_q;
  chunk_t                       previous_q;
  logic                         chunk_valid_q;
  chunk_t                       chunk_q;
  logic                         chunk_last_q;

  // BEAT SOURCE
  // Beats of a skipped burst never return and read as zero.
  logic                         skipped;
  logic                         source_valid;
  chunk_t                       source_data;
  logic                         output_free;
  logic                         makes_chunk;
  logic                         consume;
  logic                         flush;
  logic                         emit;

  assign skipped = record_open_q ? record_skipped_q : record.skipped;
  assign source_valid = active_q && (beats_left_q != '0) && (record_open_q || record_valid) &&
                        (skipped || beat_valid);
  assign source_data = skipped ? chunk_t'('0) : beat.data;
  assign output_free = !chunk_valid_q || chunk_ready;
  assign makes_chunk = (offset_q == '0) || have_previous_q;
  assign consume = source_valid && (output_free || !makes_chunk);
  assign flush = active_q && (beats_left_q == '0) && (chunks_left_q != '0) && output_free;
  assign emit = (consume && makes_chunk) || flush;

  assign record_ready = consume && !record_open_q;
  assign beat_ready = consume && !skipped;
  assign read_error = consume && !skipped && beat.error;

  // CHUNK
  typedef logic [2*BeatBytes-1:0][LlrWidth-1:0] window_t;

  window_t window;
  chunk_t  next_chunk;

  assign window = window_t'({flush ? chunk_t'('0) : source_data, previous_q});

  always_comb begin
    if (offset_q == '0) begin
      next_chunk = source_data;
    end else begin
      for (int unsigned lane = 0; lane < BeatBytes; lane++) begin
        next_chunk[lane] = window[lane+32'(offset_q)];
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beats_left_q <= '0;
      chunks_left_q <= '0;
      offset_q <= '0;
      have_previous_q <= 1'b0;
      record_open_q <= 1'b0;
      record_skipped_q <= 1'b0;
      record_left_q <= '0;
      chunk_valid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        beats_left_q <= start_beats;
        chunks_left_q <= start_chunks;
        offset_q <= start_offset;
        have_previous_q <= 1'b0;
      end else begin
        if (emit && chunks_left_q == LastChunk) begin
          active_q <= 1'b0;
        end
        if (consume) begin
          beats_left_q <= beats_left_q - 1'b1;
          have_previous_q <= 1'b1;
        end
        if (emit) begin
          chunks_left_q <= chunks_left_q - 1'b1;
        end
      end

      if (consume) begin
        if (record_open_q) begin
          record_open_q <= (record_left_q != '0);
          record_left_q <= record_left_q - 1'b1;
        end else begin
          record_open_q <= (record.len != '0);
          record_skipped_q <= record.skipped;
          record_left_q <= record.len - 1'b1;
        end
      end

      if (emit) begin
        chunk_valid_q <= 1'b1;
      end else if (chunk_ready) begin
        chunk_valid_q <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    if (consume) begin
      previous_q <= source_data;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      chunk_q <= next_chunk;
      chunk_last_q <= (chunks_left_q == LastChunk);
    end
  end

  assign chunk_valid = chunk_valid_q;
  assign chunk = chunk_q;
  assign chunk_last = chunk_last_q;

endmodule
