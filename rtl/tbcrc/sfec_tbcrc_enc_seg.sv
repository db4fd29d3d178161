// Encode-side segmentation with the TB CRC, the block split and CRC24B.
module sfec_tbcrc_enc_seg
  import sfec_pkg::*;
  import sfec_crc_pkg::*;
  import sfec_ldenc_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          job_valid,
    output logic                          job_ready,
    input  enc_tb_t                       job,
    // PAYLOAD WORDS
    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic     [      WordBits-1:0] in_word,
    input  logic     [ByteCountWidth-1:0] in_bytes,
    input  logic                          in_last,
    input  logic                          in_error,
    // BLOCKS
    output logic                          cmd_valid,
    input  logic                          cmd_ready,
    output enc_cmd_t                      cmd,
    output logic                          out_valid,
    input  logic                          out_ready,
    output logic     [      WordBits-1:0] out_word,
    output logic                          out_last,
    output logic                          out_error
);

  localparam int unsigned BlockBytesWidth = KWidth - 3;
  localparam logic [KWidth-1:0] CbCrcBits = 24;
  localparam logic [CbIndexWidth-1:0] OneBlock = 1;
  localparam logic [ByteCountWidth-1:0] Crc24Bytes = 3;
  localparam logic [ByteCountWidth-1:0] Crc16Bytes = 2;

  typedef enum logic [2:0] {
    SEG_IDLE,
    SEG_CMD,
    SEG_DATA,
    SEG_CB_CRC,
    SEG_FLUSH
  } seg_state_e;

  // CRC OVER WHOLE BYTES
  // One XOR tree per byte count, selected afterwards, keeps the step shallow.
  function automatic logic [23:0] crc24b_bytes(logic [23:0] state, logic [WordBits-1:0] data,
                                               logic [ByteCountWidth-1:0] bytes);
    logic [23:0] next;
    next = state;
    for (int unsigned count = 1; count <= WordBytes; count++) begin
      if (bytes == ByteCountWidth'(count)) next = crc24b_next(state, data, 8 * count);
    end
    return next;
  endfunction

  function automatic logic [23:0] crc24a_bytes(logic [23:0] state, logic [WordBits-1:0] data,
                                               logic [ByteCountWidth-1:0] bytes);
    logic [23:0] next;
    next = state;
    for (int unsigned count = 1; count <= WordBytes; count++) begin
      if (bytes == ByteCountWidth'(count)) next = crc24a_next(state, data, 8 * count);
    end
    return next;
  endfunction

  function automatic logic [15:0] crc16_bytes(logic [15:0] state, logic [WordBits-1:0] data,
                                              logic [ByteCountWidth-1:0] bytes);
    logic [15:0] next;
    next = state;
    for (int unsigned count = 1; count <= WordBytes; count++) begin
      if (bytes == ByteCountWidth'(count)) next = crc16_next(state, data, 8 * count);
    end
    return next;
  endfunction

  seg_state_e                       state_q;
  enc_tb_t                          job_q;
  logic       [   CbIndexWidth-1:0] block_q;
  logic       [BlockBytesWidth-1:0] block_left_q;  // TB bytes still due in this block
  logic       [BlockBytesWidth-1:0] block_bytes;
  logic                             segmented;
  logic                             error_q;

  assign segmented = (job_q.num_cb != OneBlock);
  assign block_bytes = segmented ? BlockBytesWidth'((job_q.k_prime - CbCrcBits) >> 3) :
      BlockBytesWidth'(job_q.k_prime >> 3);
  assign job_ready = state_q == SEG_IDLE;

  // CHUNK
  // The chunk is a payload word, the TB CRC or what is left of a word split between blocks.
  logic                      chunk_valid_q;
  logic [      WordBits-1:0] chunk_q;
  logic [ByteCountWidth-1:0] chunk_bytes_q;
  logic                      payload_done_q;  // the last payload word has been taken
  logic                      tail_done_q;  // the TB CRC has been taken
  logic [              23:0] tb_crc_q;
  logic [              23:0] cb_crc_q;
  logic [ByteCountWidth-1:0] take;
  logic                      take_all;
  logic                      step;
  logic                      block_end;
  logic                      load_word;
  logic                      load_tail;

  // FUNNEL
  logic [    2*WordBits-1:0] funnel_q;
  logic [               2:0] fill_q;  // bytes held, below 8
  logic                      push;
  logic [      WordBits-1:0] push_data;
  logic [ByteCountWidth-1:0] push_bytes;
  logic                      push_final;  // last bytes of the block
  logic [    2*WordBits-1:0] placed;
  logic [    2*WordBits-1:0] merged;
  logic [  ByteCountWidth:0] filled;
  logic                      emit_full;
  logic                      word_free;
  logic                      out_valid_q;

  assign word_free = !out_valid_q || out_ready;

  // CHUNK STEP
  assign take = ((ByteCountWidth + BlockBytesWidth)'(chunk_bytes_q) <=
                 (ByteCountWidth + BlockBytesWidth)'(block_left_q)) ?
      chunk_bytes_q : ByteCountWidth'(block_left_q);
  assign take_all = (take == chunk_bytes_q);
  assign step = (state_q == SEG_DATA) && chunk_valid_q && word_free;
  assign block_end = step && (BlockBytesWidth'(take) == block_left_q);
  assign load_word = (state_q != SEG_IDLE) && !payload_done_q && in_valid &&
      (!chunk_valid_q || (step && take_all));
  assign load_tail = (state_q != SEG_IDLE) && payload_done_q && !tail_done_q &&
      (!chunk_valid_q || (step && take_all));
  assign in_ready = load_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid_q <= 1'b0;
    end else if (load_word || load_tail) begin
      chunk_valid_q <= 1'b1;
    end else if (step && take_all) begin
      chunk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEG_IDLE) begin
      payload_done_q <= 1'b0;
      tail_done_q    <= 1'b0;
      tb_crc_q       <= '0;
      error_q        <= 1'b0;
    end else begin
      if (load_word) begin
        chunk_q <= in_word;
        chunk_bytes_q <= in_bytes;
        payload_done_q <= in_last;
        error_q <= error_q || in_error;
        tb_crc_q <= job_q.crc_long ? crc24a_bytes(
            tb_crc_q, in_word, in_bytes
        ) : 24'(crc16_bytes(
            tb_crc_q[15:0], in_word, in_bytes
        ));
      end else if (load_tail) begin
        tail_done_q   <= 1'b1;
        chunk_q       <= job_q.crc_long ? {tb_crc_q, 40'd0} : {tb_crc_q[15:0], 48'd0};
        chunk_bytes_q <= job_q.crc_long ? Crc24Bytes : Crc16Bytes;
      end else if (step) begin
        chunk_q       <= chunk_q << (8 * take);
        chunk_bytes_q <= chunk_bytes_q - take;
      end
    end
  end

  // BLOCK CRC
  always_ff @(posedge clk) begin
    if (state_q == SEG_CMD) begin
      cb_crc_q <= '0;
    end else if (step) begin
      cb_crc_q <= crc24b_bytes(cb_crc_q, chunk_q, take);
    end
  end

  // FUNNEL INPUT
  always_comb begin
    push = 1'b0;
    push_data = chunk_q;
    push_bytes = take;
    push_final = !segmented;
    if (state_q == SEG_CB_CRC) begin
      push = word_free;
      push_data = {cb_crc_q, 40'd0};
      push_bytes = Crc24Bytes;
      push_final = 1'b1;
    end else if (step) begin
      push = 1'b1;
      push_final = block_end && !segmented;
    end
  end

  assign placed = {push_data & ~(WordBits'('1) >> {push_bytes, 3'd0}), WordBits'(0)} >> {fill_q, 3'd0};
  assign merged = funnel_q | placed;
  assign filled = (ByteCountWidth + 1)'(fill_q) + (ByteCountWidth + 1)'(push_bytes);
  assign emit_full = push && (filled >= (ByteCountWidth + 1)'(WordBytes));

  always_ff @(posedge clk) begin
    if (!rst_n || state_q == SEG_IDLE) begin
      fill_q   <= '0;
      funnel_q <= '0;
    end else if (push) begin
      fill_q   <= 3'(filled);
      funnel_q <= emit_full ? (merged << WordBits) : merged;
    end else if (state_q == SEG_FLUSH && word_free) begin
      fill_q   <= '0;
      funnel_q <= '0;
    end
  end

  // OUTPUT WORD
  logic emit;
  logic [WordBits-1:0] emit_word;
  logic emit_last;

  always_comb begin
    emit = 1'b0;
    emit_word = merged[2*WordBits-1-:WordBits];
    emit_last = 1'b0;
    if (state_q == SEG_FLUSH) begin
      emit = word_free;
      emit_word = funnel_q[2*WordBits-1-:WordBits];
      emit_last = 1'b1;
    end else if (emit_full) begin
      emit = 1'b1;
      emit_last = push_final && (filled == (ByteCountWidth + 1)'(WordBytes));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (word_free) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_word  <= emit_word;
      out_last  <= emit_last;
      out_error <= error_q || (load_word && in_error);
    end
  end

  assign out_valid = out_valid_q;

  // BLOCK COMMAND
  logic cmd_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (state_q == SEG_CMD && (!cmd_valid_q || cmd_ready)) begin
      cmd_valid_q <= 1'b1;
    end else if (cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEG_CMD && (!cmd_valid_q || cmd_ready)) begin
      cmd.first      <= (block_q == '0);
      cmd.last       <= (block_q == job_q.num_cb - 1'b1);
      cmd.base_graph <= job_q.base_graph;
      cmd.z          <= job_q.z;
      cmd.z_set      <= job_q.z_set;
      cmd.k_prime    <= job_q.k_prime;
      cmd.ncb        <= job_q.ncb;
      cmd.k0         <= job_q.k0;
      cmd.e          <= (block_q <= job_q.last_short) ? job_q.e_short : job_q.e_long;
      cmd.qm         <= job_q.qm;
      cmd.rows       <= job_q.rows;
      cmd.out_addr   <= job_q.out_addr;
    end
  end

  assign cmd_valid = cmd_valid_q;

  // SEQUENCE
  logic block_done;
  logic last_block;

  assign last_block = (block_q == job_q.num_cb - 1'b1);
  assign block_done = (state_q == SEG_FLUSH && word_free) ||
      (push && push_final && (filled == (ByteCountWidth + 1)'(WordBytes)));

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      job_q <= job;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SEG_IDLE;
    end else begin
      case (state_q)
        SEG_IDLE: begin
          if (job_valid) state_q <= SEG_CMD;
        end
        SEG_CMD: begin
          if (!cmd_valid_q || cmd_ready) state_q <= SEG_DATA;
        end
        SEG_DATA: begin
          if (block_end) begin
            if (segmented) begin
              state_q <= SEG_CB_CRC;
            end else if (!block_done) begin
              state_q <= SEG_FLUSH;
            end else begin
              state_q <= SEG_IDLE;
            end
          end
        end
        SEG_CB_CRC: begin
          if (push) begin
            if (!block_done) begin
              state_q <= SEG_FLUSH;
            end else begin
              state_q <= last_block ? SEG_IDLE : SEG_CMD;
            end
          end
        end
        SEG_FLUSH: begin
          if (word_free) state_q <= last_block ? SEG_IDLE : SEG_CMD;
        end
        default: state_q <= SEG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == SEG_IDLE) begin
      block_q <= '0;
    end else if (state_q == SEG_CMD && (!cmd_valid_q || cmd_ready)) begin
      block_left_q <= block_bytes;
    end else if (step) begin
      block_left_q <= block_left_q - BlockBytesWidth'(take);
    end
    if (block_done && state_q != SEG_IDLE) begin
      block_q <= block_q + 1'b1;
    end
  end

endmodule
