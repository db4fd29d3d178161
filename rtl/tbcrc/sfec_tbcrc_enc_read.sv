// Payload reader of the encode side with credit-limited bursts and word realignment.
module sfec_tbcrc_enc_read
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
#(
    localparam int unsigned PayloadBytesWidth = TbsWidth - 3
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         job_valid,
    output logic                                         job_ready,
    input  addr_t                                        job_addr,
    input  logic                 [PayloadBytesWidth-1:0] job_bytes,
           sfec_dma_rd_if.client                         payload_rd,
    output logic                                         word_valid,
    input  logic                                         word_ready,
    output logic                 [         WordBits-1:0] word,        // MSB first
    output logic                 [   ByteCountWidth-1:0] word_bytes,
    output logic                                         word_last,   // last word of the payload
    output logic                                         word_error
);

  localparam int unsigned BufferBeats = 32;
  localparam int unsigned CreditWidth = $clog2(BufferBeats + 1);
  localparam int unsigned BeatCountWidth = 20;
  localparam int unsigned WordCountWidth = PayloadBytesWidth - 2;
  localparam int unsigned JobQueueDepth = 2;
  localparam logic [WordCountWidth-1:0] OneWord = 1;
  localparam logic [PayloadBytesWidth+2:0] WordRounding = 7;

  typedef struct packed {
    logic [BeatBytesLog2-1:0]     offset;
    logic [PayloadBytesWidth-1:0] bytes;
  } read_job_t;

  // BURSTS
  logic                             split_ready;
  logic                             burst_valid;
  beat_addr_t                       burst_addr;
  logic       [  BurstLenWidth-1:0] burst_len;
  // Bursts of one job need no end marker here
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             burst_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [ BeatCountWidth-1:0] job_beats;
  logic       [PayloadBytesWidth:0] end_offset;
  logic                             queue_ready;

  assign end_offset = (PayloadBytesWidth + 1)'(job_addr[BeatBytesLog2-1:0]) +
      (PayloadBytesWidth + 1)'(job_bytes) - 1'b1;
  assign job_beats = BeatCountWidth'(end_offset >> BeatBytesLog2) + 1'b1;
  assign job_ready = split_ready && queue_ready;

  sfec_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid && queue_ready),
      .in_ready (split_ready),
      .in_addr  (job_addr[AddrWidth-1:BeatBytesLog2]),
      .in_beats (job_beats),
      .out_valid(burst_valid),
      .out_ready(payload_rd.req_ready && payload_rd.req_valid),
      .out_addr (burst_addr),
      .out_len  (burst_len),
      .out_last (burst_last)
  );

  // CREDITS
  // A burst is requested only when the beat buffer has room for all of it, so the DMA slots
  // it takes always drain.
  logic [CreditWidth-1:0] reserved_q;
  logic [  CreditWidth:0] reserved_after;
  logic                   request;
  logic                   beat_pop;

  assign reserved_after = (CreditWidth + 1)'(reserved_q) + (CreditWidth + 1)'(burst_len) + 1'b1;
  assign payload_rd.req_valid = burst_valid &&
      (reserved_after <= (CreditWidth + 1)'(BufferBeats));
  assign payload_rd.req_addr = burst_addr;
  assign payload_rd.req_len = burst_len;
  assign request = payload_rd.req_valid && payload_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + (request ? CreditWidth'(burst_len) + 1'b1 : '0) -
          CreditWidth'(beat_pop);
    end
  end

  // BEAT BUFFER
  logic                              beat_valid;
  logic  [              DataWidth:0] beat_entry;
  beat_t                             beat;
  logic                              beat_error;
  // Credits bound the fill, so the count and input ready carry no information
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              buffer_ready;
  logic  [$clog2(BufferBeats+4)-1:0] buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign payload_rd.rsp_ready = 1'b1;

  sfec_ram_fifo #(
      .Width(DataWidth + 1),
      .Depth(BufferBeats)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (payload_rd.rsp_valid),
      .in_ready (buffer_ready),
      .in_data  ({payload_rd.rsp_error, payload_rd.rsp_data}),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_entry),
      .count    (buffer_count)
  );

  assign {beat_error, beat} = beat_entry;

  // JOB QUEUE OF THE WORD STAGE
  logic                                    job_head_valid;
  read_job_t                               job_head;
  read_job_t                               job_entry;
  logic                                    job_done;
  // The queue count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(JobQueueDepth+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_entry.offset = job_addr[BeatBytesLog2-1:0];
  assign job_entry.bytes  = job_bytes;

  sfec_fifo #(
      .Width($bits(read_job_t)),
      .Depth(JobQueueDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid && split_ready),
      .in_ready (queue_ready),
      .in_data  (job_entry),
      .out_valid(job_head_valid),
      .out_ready(job_done),
      .out_data (job_head),
      .count    (job_count)
  );

  // WORD WALK
  // Raw words are the 8-byte aligned words of the buffer from the payload's first byte.
  // Output word j joins raw words j and j + 1 shifted by the byte offset, so output lags the
  // raw walk by one word.
  logic                         active_q;
  logic [                  2:0] word_index_q;
  logic [                  2:0] shift_bytes_q;
  logic [   WordCountWidth-1:0] raw_left_q;
  logic [   WordCountWidth-1:0] out_left_q;
  logic [   ByteCountWidth-1:0] tail_bytes_q;
  logic                         have_prev_q;
  logic [         WordBits-1:0] prev_q;
  logic                         error_q;
  logic [         WordBits-1:0] raw_word;
  logic                         raw_take;
  logic                         emit;
  logic                         advance;
  logic                         out_valid_q;
  logic [PayloadBytesWidth+2:0] raw_total;

  always_comb begin
    for (int unsigned index = 0; index < WordBytes; index++) begin
      raw_word[WordBits-1-8*index-:8] = beat[{word_index_q, 6'd0}+9'(8*index)+:8];
    end
  end

  assign advance = !out_valid_q || word_ready;
  assign raw_take = active_q && advance && beat_valid && (raw_left_q != '0) &&
      (!have_prev_q || (out_left_q != '0));
  assign emit = active_q && advance && have_prev_q && (out_left_q != '0) &&
      ((raw_left_q == '0) || beat_valid);
  assign beat_pop = raw_take && ((word_index_q == 3'd7) || (raw_left_q == OneWord));
  assign job_done = active_q && advance && (out_left_q == '0) && (raw_left_q == '0);
  assign raw_total = (PayloadBytesWidth + 3)'(job_head.bytes) +
      (PayloadBytesWidth + 3)'(job_head.offset[2:0]) + WordRounding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= job_head_valid;
      have_prev_q <= 1'b0;
    end else if (job_done) begin
      active_q <= 1'b0;
      have_prev_q <= 1'b0;
    end else if (raw_take) begin
      have_prev_q <= 1'b1;
    end else if (emit) begin
      have_prev_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!active_q) begin
      word_index_q <= job_head.offset[BeatBytesLog2-1:3];
      shift_bytes_q <= job_head.offset[2:0];
      raw_left_q <= WordCountWidth'(raw_total >> 3);
      out_left_q <= WordCountWidth'(((PayloadBytesWidth + 3)'(job_head.bytes) + WordRounding) >> 3);
      tail_bytes_q  <= (job_head.bytes[2:0] == 3'd0) ? ByteCountWidth'(8) :
          ByteCountWidth'(job_head.bytes[2:0]);
      error_q <= 1'b0;
    end else begin
      if (raw_take) begin
        word_index_q <= word_index_q + 1'b1;
        raw_left_q   <= raw_left_q - 1'b1;
        prev_q       <= raw_word;
        error_q      <= error_q || beat_error;
      end
      if (emit) begin
        out_left_q <= out_left_q - 1'b1;
      end
    end
  end

  // OUTPUT WORD
  // The low half of the joined pair only feeds the shift
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*WordBits-1:0] joined;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  WordBits-1:0] aligned;
  logic [  WordBits-1:0] keep;
  logic                  last_word;

  assign joined = {prev_q, (raw_left_q == '0) ? WordBits'(0) : raw_word} << {shift_bytes_q, 3'd0};
  assign last_word = (out_left_q == OneWord);
  assign keep = last_word ? ~(WordBits'('1) >> (8 * tail_bytes_q)) : '1;
  assign aligned = joined[2*WordBits-1-:WordBits] & keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      word       <= aligned;
      word_bytes <= last_word ? tail_bytes_q : ByteCountWidth'(8);
      word_last  <= last_word;
      word_error <= error_q || ((raw_left_q != '0) && beat_error);
    end
  end

  assign word_valid = out_valid_q;

endmodule
