// Desegmentation of decoded blocks into CRC results and byte-aligned payload beats.
module sfec_tbcrc_deseg
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
           sfec_hd_if.sink                     hd0,
           sfec_hd_if.sink                     hd1,
    // TB TABLE
    output job_tag_t                           lookup_job,
    input  tb_job_t                            lookup_info,
    output logic                               result_valid,
    output block_result_t                      result,
    output logic           [ExponentWidth-1:0] result_exponent,
    // PAYLOAD BUFFER
    input  logic                               room,
    output logic                               beat_valid,
    output payload_beat_t                      beat
);

  localparam int unsigned WordAddrWidth = AddrWidth - 3;
  localparam int unsigned BytesWidth = 12;
  localparam int unsigned TbBytesWidth = KWidth - 3;
  localparam int unsigned BeatIndexWidth = KWidth - 6 + 1;
  localparam logic [BytesWidth-1:0] WordBytes = 8;
  localparam logic [TbBytesWidth-1:0] Crc16Bytes = 2;
  localparam logic [TbBytesWidth-1:0] Crc24Bytes = 3;
  localparam logic [CbIndexWidth-1:0] OneBlock = 1;

  typedef enum logic [2:0] {
    DESEG_IDLE,
    DESEG_LOOKUP,
    DESEG_OFFSET,
    DESEG_ADDRESS,
    DESEG_DATA,
    DESEG_FLUSH,
    DESEG_RESULT
  } deseg_state_e;

  deseg_state_e        state_q;
  deseg_state_e        state_d;

  // INPUT SELECTION
  logic                source_q;  // 0 takes hd0, 1 takes hd1
  logic                prefer_q;
  logic                pick;
  logic                sel_valid;
  logic                sel_eop;
  logic         [63:0] sel_data;
  logic                take;
  logic                ready;

  assign pick = hd0.valid && hd1.valid ? prefer_q : hd1.valid;
  assign sel_valid = source_q ? hd1.valid : hd0.valid;
  assign sel_eop = source_q ? hd1.eop : hd0.eop;
  assign sel_data = source_q ? hd1.data : hd0.data;
  assign ready = state_q == DESEG_DATA && room;
  assign hd0.ready = ready && !source_q;
  assign hd1.ready = ready && source_q;
  assign take = ready && sel_valid;

  // BLOCK CONTEXT
  job_tag_t                       job_q;
  logic     [   CbIndexWidth-1:0] index_q;
  logic     [      IterWidth-1:0] iterations_q;
  tb_job_t                        info_q;
  logic                           multi_q;
  logic     [   TbBytesWidth-1:0] bytes_q;
  logic     [ByteOffsetWidth-1:0] offset_q;
  logic     [  ExponentWidth-1:0] exponent_q;
  logic     [ BeatIndexWidth-1:0] tb_full_words_q;
  logic     [                5:0] tb_tail_bits_q;
  logic     [  BeatBytesLog2-1:0] dest_q;  // destination address mod 64
  logic     [  BeatBytesLog2-1:0] last_byte_q;

  logic                           block_last;
  logic     [   CbIndexWidth-1:0] blocks_after;
  logic     [   TbBytesWidth-1:0] tb_bytes;
  logic     [   TbBytesWidth-1:0] crc_bytes;

  assign lookup_job = job_q;
  assign block_last = (index_q == info_q.num_cb - 1'b1);
  assign blocks_after = info_q.num_cb - 1'b1 - index_q;
  assign tb_bytes = TbBytesWidth'(info_q.tb_bits >> 3);
  assign crc_bytes = (info_q.crc_sel == CRC_SEL_TB16) ? Crc16Bytes : Crc24Bytes;

  always_ff @(posedge clk) begin
    if (state_q == DESEG_IDLE) begin
      job_q   <= pick ? hd1.job : hd0.job;
      index_q <= pick ? hd1.index : hd0.index;
    end
    if (state_q == DESEG_LOOKUP) begin
      info_q <= lookup_info;
    end
    if (state_q == DESEG_OFFSET) begin
      multi_q <= (info_q.num_cb != OneBlock);
      bytes_q <= block_last ? (tb_bytes - crc_bytes) : tb_bytes;
      offset_q <= ByteOffsetWidth'(index_q) * ByteOffsetWidth'(tb_bytes);
      exponent_q <= ExponentWidth'(blocks_after) * ExponentWidth'(info_q.tb_bits);
      tb_full_words_q <= BeatIndexWidth'(info_q.tb_bits >> 6);
      tb_tail_bits_q <= info_q.tb_bits[5:0];
    end
    if (state_q == DESEG_ADDRESS) begin
      dest_q <= info_q.out_addr[BeatBytesLog2-1:0] + offset_q[BeatBytesLog2-1:0];
      last_byte_q <= info_q.out_addr[BeatBytesLog2-1:0] + offset_q[BeatBytesLog2-1:0]
          + bytes_q[BeatBytesLog2-1:0] - 1'b1;
    end
    if (take && sel_eop) begin
      iterations_q <= source_q ? hd1.iterations : hd0.iterations;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_q <= 1'b0;
      prefer_q <= 1'b0;
    end else if (state_q == DESEG_IDLE && (hd0.valid || hd1.valid)) begin
      source_q <= pick;
      prefer_q <= !pick;
    end
  end

  // SEQUENCE
  always_comb begin
    state_d = state_q;
    case (state_q)
      DESEG_IDLE: begin
        if (hd0.valid || hd1.valid) begin
          state_d = DESEG_LOOKUP;
        end
      end
      DESEG_LOOKUP: state_d = DESEG_OFFSET;
      DESEG_OFFSET: state_d = DESEG_ADDRESS;
      DESEG_ADDRESS: state_d = DESEG_DATA;
      DESEG_DATA: begin
        if (take && sel_eop) begin
          state_d = DESEG_FLUSH;
        end
      end
      DESEG_FLUSH: state_d = DESEG_RESULT;
      DESEG_RESULT: state_d = DESEG_IDLE;
      default: state_d = DESEG_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DESEG_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // WORD STAGE
  logic        word_valid_q;
  logic        word_flush_q;
  logic [63:0] word_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_flush_q <= 1'b0;
    end else begin
      word_valid_q <= take || (state_q == DESEG_FLUSH);
      word_flush_q <= (state_q == DESEG_FLUSH);
    end
  end

  always_ff @(posedge clk) begin
    word_data_q <= (state_q == DESEG_FLUSH) ? 64'd0 : sel_data;
  end

  // CRC STAGE
  logic [    TbCrcWidth-1:0] cb_crc_q;
  logic [    TbCrcWidth-1:0] tb_crc24_q;
  logic [              15:0] tb_crc16_q;
  logic [BeatIndexWidth-1:0] word_index_q;
  logic [              63:0] tb_data;
  logic                      tb_word;

  assign tb_word = (word_index_q < tb_full_words_q) ||
      ((word_index_q == tb_full_words_q) && (tb_tail_bits_q != '0));
  assign tb_data = (word_index_q < tb_full_words_q) ? word_data_q :
      (word_data_q & ~({64{1'b1}} >> tb_tail_bits_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb_crc_q     <= '0;
      tb_crc24_q   <= '0;
      tb_crc16_q   <= '0;
      word_index_q <= '0;
    end else if (state_q == DESEG_ADDRESS) begin
      cb_crc_q     <= '0;
      tb_crc24_q   <= '0;
      tb_crc16_q   <= '0;
      word_index_q <= '0;
    end else if (word_valid_q && !word_flush_q) begin
      cb_crc_q <= sfec_crc_pkg::crc24b_next(cb_crc_q, word_data_q, 64);
      if (tb_word) begin
        tb_crc24_q <= sfec_crc_pkg::crc24a_next(tb_crc24_q, tb_data, 64);
        tb_crc16_q <= sfec_crc_pkg::crc16_next(tb_crc16_q, tb_data, 64);
      end
      word_index_q <= word_index_q + 1'b1;
    end
  end

  // REALIGNMENT
  // Byte m of an aligned word is byte m - s of the block's stream, where s is the
  // destination address mod 8. The tail of the previous word fills the first s bytes.
  logic [             63:0] previous_q;
  logic [   BytesWidth-1:0] remaining_q;
  logic                     first_word_q;
  logic [WordAddrWidth-1:0] word_addr_q;
  logic [              2:0] lead;  // destination address mod 8
  logic [            127:0] joined;
  logic [             63:0] aligned;
  logic [              7:0] mask;
  logic                     word_final;

  assign lead = info_q.out_addr[2:0] + offset_q[2:0];
  assign joined = {previous_q, word_data_q};
  assign aligned = 64'(joined >> {dest_q[2:0], 3'b000});
  assign word_final = (remaining_q != '0) && (remaining_q <= WordBytes);

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      mask[byte_index] = (remaining_q > BytesWidth'(byte_index)) &&
          (!first_word_q || (dest_q[2:0] <= 3'(byte_index)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_q   <= '0;
      remaining_q  <= '0;
      first_word_q <= 1'b0;
      word_addr_q  <= '0;
    end else if (state_q == DESEG_ADDRESS) begin
      previous_q   <= '0;
      remaining_q  <= BytesWidth'(bytes_q) + BytesWidth'(lead);
      first_word_q <= 1'b1;
      word_addr_q  <= WordAddrWidth'((info_q.out_addr + addr_t'(offset_q)) >> 3);
    end else if (word_valid_q) begin
      previous_q   <= word_data_q;
      remaining_q  <= (remaining_q > WordBytes) ? (remaining_q - WordBytes) : '0;
      first_word_q <= 1'b0;
      word_addr_q  <= word_addr_q + 1'b1;
    end
  end

  // LANE STAGE
  logic                     lane_valid_q;
  logic [             63:0] lane_data_q;  // memory byte order, byte 0 in bits 7:0
  logic                     lane_final_q;
  logic [WordAddrWidth-1:0] lane_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= word_valid_q && (mask != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      lane_data_q[8*byte_index+:8] <= aligned[63-8*byte_index-:8];
    end
    lane_final_q <= word_final;
    lane_addr_q  <= word_addr_q;
  end

  // BEAT ASSEMBLY
  beat_t               assembly_q;
  beat_t               assembled;
  logic                first_pending_q;
  logic                push;
  logic          [2:0] lane;
  logic                beat_valid_q;
  payload_beat_t       beat_q;

  assign lane = lane_addr_q[2:0];
  assign push = lane_valid_q && ((lane == 3'd7) || lane_final_q);

  always_comb begin
    assembled = assembly_q;
    assembled[{lane, 6'd0}+:64] = lane_data_q;
  end

  always_ff @(posedge clk) begin
    if (lane_valid_q) begin
      assembly_q <= assembled;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else if (state_q == DESEG_ADDRESS) begin
      first_pending_q <= 1'b1;
    end else if (push) begin
      first_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      beat_q.job         <= job_q;
      beat_q.addr        <= beat_addr_t'(lane_addr_q >> 3);
      beat_q.block_first <= first_pending_q;
      beat_q.block_last  <= lane_final_q;
      beat_q.first_byte  <= dest_q;
      beat_q.last_byte   <= last_byte_q;
      beat_q.data        <= assembled;
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat = beat_q;

  // BLOCK RESULT
  logic [TbCrcWidth-1:0] partial;

  assign partial = (info_q.crc_sel == CRC_SEL_TB16) ? TbCrcWidth'(tb_crc16_q) : tb_crc24_q;

  assign result_valid = (state_q == DESEG_RESULT);
  assign result.job = job_q;
  assign result.index = index_q;
  assign result.crc_ok = multi_q ? (cb_crc_q == '0) : (partial == '0);
  assign result.iterations = iterations_q;
  assign result.remainder = partial;
  assign result_exponent = exponent_q;

endmodule
