// Bit selection, interleaving over Qm rows and packing of the coded bits into memory beats.
module sfec_ldenc_out
  import sfec_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  enc_ctx_t                     ctx,
    input  logic                         buffer_select,
    output logic                         done,           // every window of the block read
    // LINEAR BUFFER
    output logic                         read_en,
    output logic       [HalfAddrWidth:0] even_addr,
    output logic       [HalfAddrWidth:0] odd_addr,
    input  logic       [   WordBits-1:0] even_data,
    input  logic       [   WordBits-1:0] odd_data,
    // BEATS
    output logic                         beat_valid,
    input  logic                         beat_ready,
    output beat_t                        beat_data,
    output strb_t                        beat_strb,
    output beat_addr_t                   beat_addr,
    output logic                         beat_job_last,
    output logic                         beat_abort
);

  localparam int unsigned MaxQm = 8;
  localparam int unsigned NumRounds = 3;  // two rounds leave a bubble between reads and emission
  localparam logic [1:0] LastRound = 2'(NumRounds - 1);
  localparam int unsigned StreamWidth = 3;
  localparam int unsigned RoundBitsWidth = 7;  // 1 to 64 bits of each row per round
  localparam int unsigned RoundTotalWidth = RoundBitsWidth + 3;
  localparam int unsigned PosWidth = $clog2(DataWidth);
  localparam int unsigned AccWidth = DataWidth + WordBits;
  localparam logic [HalfAddrWidth:0] HalfBase = (HalfAddrWidth + 1)'(LinearHalfWords);

  typedef struct packed {
    logic [RoundBitsWidth-1:0] bits;
    logic [3:0]                qm;
    logic                      block_last;
    logic                      job_first;   // first round of the job
    logic                      job_last;    // last round of the job
    logic                      abort;
    addr_t                     out_addr;
  } round_meta_t;

  // STREAM POSITIONS
  // Row i of the interleaver reads the compacted buffer from (i * E / Qm) modulo its length
  // and moves on 64 bits a round.
  // Column facts of the context belong to the serializer
  /* verilator lint_off UNUSEDSIGNAL */
  enc_ctx_t                   ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       select_q;
  logic     [   NcbWidth-1:0] pos_q          [MaxQm];
  logic                       init_q;
  logic                       reading_q;
  logic     [StreamWidth-1:0] stream_q;
  logic     [ RoundWidth-1:0] round_q;
  logic     [ RoundWidth-1:0] rounds_last;
  logic     [     NcbWidth:0] pos_sum;
  logic     [   NcbWidth-1:0] pos_next;
  logic     [     NcbWidth:0] step_sum;
  logic     [   NcbWidth-1:0] step_next;
  logic                       stream_last;
  logic                       issue;
  logic     [            1:0] write_select_q;
  logic     [  NumRounds-1:0] round_full_q;
  logic                       job_abort_q;

  assign rounds_last = RoundWidth'((ctx_q.row_bits - 1'b1) >> 6);
  assign stream_last = (stream_q == StreamWidth'(ctx_q.cmd.qm - 1'b1));

  assign pos_sum = (NcbWidth + 1)'(pos_q[stream_q]) + (NcbWidth + 1)'(ctx_q.row_offset);
  assign pos_next = (pos_sum >= (NcbWidth + 1)'(ctx_q.length)) ?
      NcbWidth'(pos_sum - (NcbWidth + 1)'(ctx_q.length)) : NcbWidth'(pos_sum);
  assign step_sum = (NcbWidth + 1)'(pos_q[stream_q]) + (NcbWidth + 1)'(ctx_q.word_step);
  assign step_next = (step_sum >= (NcbWidth + 1)'(ctx_q.length)) ?
      NcbWidth'(step_sum - (NcbWidth + 1)'(ctx_q.length)) : NcbWidth'(step_sum);

  assign issue = reading_q && !round_full_q[write_select_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q    <= 1'b0;
      reading_q <= 1'b0;
    end else if (start) begin
      init_q    <= 1'b1;
      reading_q <= 1'b0;
    end else if (init_q) begin
      if (stream_last) begin
        init_q    <= 1'b0;
        reading_q <= 1'b1;
      end
    end else if (issue && stream_last && round_q == rounds_last) begin
      reading_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ctx_q    <= ctx;
      select_q <= buffer_select;
      stream_q <= '0;
      round_q  <= '0;
      pos_q[0] <= '0;
    end else if (init_q) begin
      stream_q <= stream_last ? '0 : stream_q + 1'b1;
      if (!stream_last) pos_q[stream_q+1'b1] <= pos_next;
    end else if (issue) begin
      pos_q[stream_q] <= step_next;
      stream_q <= stream_last ? '0 : stream_q + 1'b1;
      if (stream_last) round_q <= round_q + 1'b1;
    end
  end

  // WINDOW READ
  logic [LinearWidth-1:0] word_index;
  logic [HalfAddrWidth:0] base;

  assign word_index = LinearWidth'(pos_q[stream_q] >> 6);
  assign base = select_q ? HalfBase : '0;
  assign read_en = issue;
  assign even_addr = base + (HalfAddrWidth + 1)'((word_index + 1'b1) >> 1);
  assign odd_addr = base + (HalfAddrWidth + 1)'(word_index >> 1);

  logic                          arrive_q;
  logic        [StreamWidth-1:0] arrive_stream_q;
  logic                          arrive_odd_q;
  logic        [            5:0] arrive_shift_q;
  logic                          arrive_last_q;  // last window of its round
  logic        [            1:0] arrive_select_q;
  round_meta_t                   arrive_meta_q;
  logic        [ 2*WordBits-1:0] joined;
  logic        [   WordBits-1:0] window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrive_q <= 1'b0;
    end else begin
      arrive_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      arrive_stream_q <= stream_q;
      arrive_odd_q <= word_index[0];
      arrive_shift_q <= pos_q[stream_q][5:0];
      arrive_last_q <= stream_last;
      arrive_select_q <= write_select_q;
      arrive_meta_q.bits <= (round_q == rounds_last) ?
          RoundBitsWidth'(ctx_q.row_bits - {round_q, 6'd0}) : RoundBitsWidth'(WordBits);
      arrive_meta_q.qm <= ctx_q.cmd.qm;
      arrive_meta_q.block_last <= (round_q == rounds_last);
      arrive_meta_q.job_first <= ctx_q.cmd.first && (round_q == '0);
      arrive_meta_q.job_last <= ctx_q.cmd.last && (round_q == rounds_last);
      arrive_meta_q.abort <= ctx_q.abort;
      arrive_meta_q.out_addr <= ctx_q.cmd.out_addr;
    end
  end

  assign joined = arrive_odd_q ? {even_data, odd_data} : {odd_data, even_data};
  assign window = WordBits'(joined >> arrive_shift_q);

  // ROUND BUFFERS
  logic        [WordBits-1:0] round_data_q  [NumRounds] [MaxQm];
  round_meta_t                round_meta_q  [NumRounds];
  logic        [         1:0] emit_select_q;
  logic                       round_release;

  always_ff @(posedge clk) begin
    if (arrive_q) begin
      round_data_q[arrive_select_q][arrive_stream_q] <= window;
      if (arrive_last_q) round_meta_q[arrive_select_q] <= arrive_meta_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_full_q   <= '0;
      write_select_q <= '0;
    end else begin
      if (issue && stream_last) begin
        write_select_q <= (write_select_q == LastRound) ? '0 : write_select_q + 1'b1;
      end
      for (int unsigned index = 0; index < NumRounds; index++) begin
        if (arrive_q && arrive_last_q && arrive_select_q == 2'(index)) begin
          round_full_q[index] <= 1'b1;
        end else if (round_release && emit_select_q == 2'(index)) begin
          round_full_q[index] <= 1'b0;
        end
      end
    end
  end

  assign done = arrive_q && arrive_last_q && arrive_meta_q.block_last;

  // INTERLEAVER
  // Channel bit i + j * Qm of a round is bit j of row i.
  // The block end is only needed at arrival
  /* verilator lint_off UNUSEDSIGNAL */
  round_meta_t                       meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      DataWidth-1:0] interleaved;
  logic        [RoundTotalWidth-1:0] round_total;
  logic        [                2:0] chunk_q;
  logic        [                2:0] chunk_last;
  logic        [RoundTotalWidth-1:0] chunk_bits;
  logic        [       WordBits-1:0] chunk_data;

  assign meta = round_meta_q[emit_select_q];

  always_comb begin
    interleaved = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      case (meta.qm)
        4'd1:
        if (bit_index < WordBits)
          interleaved[bit_index] = round_data_q[emit_select_q][0][bit_index];
        4'd2:
        if (bit_index < 2 * WordBits) begin
          interleaved[bit_index] = round_data_q[emit_select_q][bit_index%2][bit_index/2];
        end
        4'd4:
        if (bit_index < 4 * WordBits) begin
          interleaved[bit_index] = round_data_q[emit_select_q][bit_index%4][bit_index/4];
        end
        4'd6:
        if (bit_index < 6 * WordBits) begin
          interleaved[bit_index] = round_data_q[emit_select_q][bit_index%6][bit_index/6];
        end
        default: begin
          interleaved[bit_index] = round_data_q[emit_select_q][bit_index%8][bit_index/8];
        end
      endcase
    end
  end

  assign round_total = RoundTotalWidth'(meta.bits) * RoundTotalWidth'(meta.qm);
  assign chunk_last = 3'((round_total - 1'b1) >> 6);
  assign chunk_bits = (chunk_q == chunk_last) ? round_total - RoundTotalWidth'({chunk_q, 6'd0}) :
      RoundTotalWidth'(WordBits);
  assign chunk_data = interleaved[{chunk_q, 6'd0}+:WordBits];

  // PACKER
  // Bits are kept in sequence order, bit 0 first, and turned into bytes MSB first on output.
  logic       [     AccWidth-1:0] acc_q;
  logic       [     PosWidth-1:0] pos_q_bits;
  beat_addr_t                     addr_q;
  logic                           first_beat_q;
  logic       [BeatBytesLog2-1:0] start_byte_q;
  logic                           flush_q;
  logic                           beat_free;
  logic                           insert;
  logic       [     WordBits-1:0] chunk_mask;
  logic       [     AccWidth-1:0] placed;
  logic       [     AccWidth-1:0] merged;
  logic       [     PosWidth+1:0] pos_sum_bits;
  logic       [     PosWidth-1:0] pos_start;
  logic       [     AccWidth-1:0] acc_start;
  logic                           beat_out;
  logic                           beat_last;
  logic       [       PosWidth:0] beat_end_bits;
  logic       [    DataWidth-1:0] beat_bits;
  logic                           beat_valid_q;
  beat_addr_t                     beat_addr_next;
  logic       [BeatBytesLog2-1:0] first_byte;
  logic                           is_first;

  assign beat_free = !beat_valid_q || beat_ready;
  assign insert = round_full_q[emit_select_q] && !flush_q && beat_free;
  assign round_release = insert && (chunk_q == chunk_last);

  assign pos_start = meta.job_first && (chunk_q == '0) ? {meta.out_addr[BeatBytesLog2-1:0], 3'd0} :
      pos_q_bits;
  assign acc_start = meta.job_first && (chunk_q == '0) ? '0 : acc_q;
  assign chunk_mask = ~(WordBits'('1) << chunk_bits);
  assign placed = AccWidth'(chunk_data & chunk_mask) << pos_start;
  assign merged = acc_start | placed;
  assign pos_sum_bits = (PosWidth + 2)'(pos_start) + (PosWidth + 2)'(chunk_bits);

  always_comb begin
    beat_out = 1'b0;
    beat_last = 1'b0;
    beat_end_bits = (PosWidth + 1)'(DataWidth);
    beat_bits = merged[DataWidth-1:0];
    if (flush_q) begin
      beat_out = beat_free;
      beat_last = 1'b1;
      beat_end_bits = (PosWidth + 1)'(pos_q_bits);
      beat_bits = acc_q[DataWidth-1:0];
    end else if (insert && pos_sum_bits >= (PosWidth + 2)'(DataWidth)) begin
      beat_out  = 1'b1;
      beat_last = meta.job_last && round_release && (pos_sum_bits == (PosWidth + 2)'(DataWidth));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_select_q <= '0;
      chunk_q <= '0;
      flush_q <= 1'b0;
      job_abort_q <= 1'b0;
    end else begin
      if (insert) begin
        chunk_q <= round_release ? '0 : chunk_q + 1'b1;
        if (round_release)
          emit_select_q <= (emit_select_q == LastRound) ? '0 : emit_select_q + 1'b1;
        if (round_release && meta.job_last && pos_sum_bits != (PosWidth + 2)'(DataWidth)) begin
          flush_q <= 1'b1;
        end
        if (meta.job_first && chunk_q == '0) job_abort_q <= meta.abort;
        else if (meta.abort) job_abort_q <= 1'b1;
      end else if (flush_q && beat_free) begin
        flush_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      acc_q <= (pos_sum_bits >= (PosWidth + 2)'(DataWidth)) ? (merged >> DataWidth) : merged;
      pos_q_bits <= PosWidth'(pos_sum_bits);
      if (meta.job_first && chunk_q == '0) begin
        addr_q       <= meta.out_addr[AddrWidth-1:BeatBytesLog2];
        first_beat_q <= 1'b1;
        start_byte_q <= meta.out_addr[BeatBytesLog2-1:0];
      end
    end
    if (beat_out) begin
      addr_q <= beat_addr_next;
      first_beat_q <= 1'b0;
    end
  end

  // BEAT OUTPUT

  assign is_first = (meta.job_first && chunk_q == '0 && !flush_q) || first_beat_q;
  assign first_byte = (meta.job_first && chunk_q == '0 && !flush_q) ?
      meta.out_addr[BeatBytesLog2-1:0] : start_byte_q;
  assign beat_addr_next = ((meta.job_first && chunk_q == '0 && !flush_q) ?
      meta.out_addr[AddrWidth-1:BeatBytesLog2] : addr_q) + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (beat_free) begin
      beat_valid_q <= beat_out;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_out) begin
      for (int unsigned byte_index = 0; byte_index < StrbWidth; byte_index++) begin
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
          beat_data[8*byte_index+7-bit_index] <= beat_bits[8*byte_index+bit_index];
        end
        beat_strb[byte_index] <= (!is_first || (BeatBytesLog2'(byte_index) >= first_byte)) &&
            ((PosWidth + 1)'(8 * byte_index) < beat_end_bits);
      end
      beat_addr <= beat_addr_next - 1'b1;
      beat_job_last <= beat_last;
      beat_abort    <= flush_q ? job_abort_q :
          (((meta.job_first && chunk_q == '0) ? 1'b0 : job_abort_q) || meta.abort);
    end
  end

  assign beat_valid = beat_valid_q;

endmodule
