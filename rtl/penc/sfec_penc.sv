// Polar encoder for DCI and PBCH payloads carried inline in ring 3 descriptors.
module sfec_penc
  import sfec_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          sfec_desc_if.sink     desc,
          sfec_cpl_if.source    cpl,
          sfec_dma_wr_if.client out_wr
);

  localparam int unsigned MaxBeats = 5;
  localparam int unsigned BeatIndexWidth = $clog2(MaxBeats);
  localparam int unsigned ByteCountWidth = $clog2(MaxBeats * StrbWidth + 1);
  localparam int unsigned SequenceWidth = BeatIndexWidth + unsigned'($clog2(DataWidth)) + 1;
  localparam int unsigned CodedBitsMax = 1728;
  localparam int unsigned DciPaddedBits = 12;
  localparam int unsigned PbchPayloadBits = 32;
  localparam int unsigned CrcBits = 24;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_CHECK,
    ENC_CODE,
    ENC_WRITE,
    ENC_COMPLETE
  } state_e;

  state_e                  state_q;
  // Reserved words of the descriptor are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  polar_enc_desc_t         fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ 15:0] cookie_q;
  logic            [  7:0] payload_bits_q;
  logic                    pbch_q;
  logic            [ 15:0] rnti_q;
  logic            [ 10:0] coded_bits_q;
  logic            [159:0] payload_q;
  addr_t                   out_addr_q;
  ring_index_t             index_q;
  logic                    fetch_error_q;
  logic                    invalid_q;
  logic                    axi_error_q;
  logic            [  7:0] padded_q;

  // DESCRIPTOR
  logic                    accept;

  assign desc.ready = state_q == ENC_IDLE;
  assign accept = desc.valid && desc.ready;
  assign fields = polar_enc_desc_t'(desc.desc);

  always_ff @(posedge clk) begin
    if (accept) begin
      cookie_q       <= fields.cookie;
      payload_bits_q <= fields.payload_bits;
      pbch_q         <= fields.pbch;
      rnti_q         <= fields.rnti;
      coded_bits_q   <= fields.coded_bits;
      payload_q      <= fields.payload;
      out_addr_q     <= {fields.out_addr_hi, fields.out_addr_lo};
      index_q        <= desc.index;
      fetch_error_q  <= desc.fetch_error;
    end
  end

  // CHECKS
  logic [7:0] padded;
  logic [8:0] k;
  logic       invalid;

  assign padded = (!pbch_q && (payload_bits_q < 8'(DciPaddedBits))) ?
      8'(DciPaddedBits) : payload_bits_q;
  assign k = 9'(padded) + 9'(CrcBits);
  assign invalid = (pbch_q ? (payload_bits_q != 8'(PbchPayloadBits)) :
      ((payload_bits_q == '0) || (payload_bits_q > 8'(PolarEncodePayloadMax))))
      || (11'(k) > coded_bits_q) || (coded_bits_q > 11'(CodedBitsMax));

  always_ff @(posedge clk) begin
    if (state_q == ENC_CHECK) begin
      invalid_q <= invalid;
      padded_q  <= padded;
    end
  end

  // ENCODER
  logic                       code_start;
  logic                       code_done;
  logic [PolarLog2NWidth-1:0] log2_n;
  logic [      DataWidth-1:0] pattern;

  assign code_start = (state_q == ENC_CHECK) && !fetch_error_q && !invalid;

  sfec_penc_code u_code (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (code_start),
      .pbch        (pbch_q),
      .payload_bits(payload_bits_q),
      .padded_bits (padded),
      .e           (coded_bits_q),
      .rnti        (rnti_q),
      .payload     (payload_q),
      .first_byte  (out_addr_q[BeatBytesLog2-1:0]),
      .done        (code_done),
      .log2_n      (log2_n),
      .pattern     (pattern)
  );

  // OUTPUT BEATS
  // Sequence bit i of beat b is coded bit 512b + i - 8 * first_byte when that lies below E.
  logic                       write_start;
  logic                       write_done;
  logic                       write_error;
  logic  [BeatIndexWidth-1:0] beat_index;
  beat_t                      beat_data;
  logic  [ SequenceWidth-1:0] window_start;
  logic  [ SequenceWidth-1:0] window_end;
  logic  [ SequenceWidth-1:0] beat_base;
  logic  [ SequenceWidth-1:0] low;
  logic  [ SequenceWidth-1:0] high;
  logic  [     DataWidth-1:0] keep;

  assign window_start = SequenceWidth'({out_addr_q[BeatBytesLog2-1:0], 3'b000});
  assign window_end = window_start + SequenceWidth'(coded_bits_q);
  assign beat_base = SequenceWidth'(beat_index) << $clog2(DataWidth);
  assign low = (window_start > beat_base) ? window_start - beat_base : '0;
  assign high = (window_end - beat_base > SequenceWidth'(DataWidth)) ? SequenceWidth'(DataWidth) :
      window_end - beat_base;

  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      keep[index] = (SequenceWidth'(index) >= low) && (SequenceWidth'(index) < high);
    end
    for (int unsigned index = 0; index < DataWidth; index++) begin
      beat_data[8*(index/8)+7-(index%8)] = keep[index] && pattern[index];
    end
  end

  assign write_start = (state_q == ENC_CODE) && code_done;

  sfec_polar_writer #(
      .MaxBeats(MaxBeats)
  ) u_writer (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (write_start),
      .addr      (out_addr_q),
      .bytes     (ByteCountWidth'((coded_bits_q + 11'd7) >> 3)),
      .done      (write_done),
      .error     (write_error),
      .beat_index(beat_index),
      .beat_data (beat_data),
      .out_wr    (out_wr)
  );

  always_ff @(posedge clk) begin
    if (state_q == ENC_CHECK) begin
      axi_error_q <= 1'b0;
    end else if (write_done) begin
      axi_error_q <= write_error;
    end
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ENC_IDLE;
    end else begin
      case (state_q)
        ENC_IDLE: begin
          if (accept) state_q <= ENC_CHECK;
        end
        ENC_CHECK: begin
          state_q <= (fetch_error_q || invalid) ? ENC_COMPLETE : ENC_CODE;
        end
        ENC_CODE: begin
          if (code_done) state_q <= ENC_WRITE;
        end
        ENC_WRITE: begin
          if (write_done) state_q <= ENC_COMPLETE;
        end
        ENC_COMPLETE: begin
          if (cpl.ready) state_q <= ENC_IDLE;
        end
        default: state_q <= ENC_IDLE;
      endcase
    end
  end

  // COMPLETION
  polar_enc_result_t result;

  always_comb begin
    result        = '0;
    result.log2_n = log2_n;
    result.k      = padded_q + 8'(CrcBits);
  end

  always_comb begin
    cpl.record = '0;
    cpl.record.desc_index = index_q;
    if (fetch_error_q) begin
      cpl.record.status = STATUS_FETCH_ERROR;
    end else begin
      cpl.record.cookie = cookie_q;
      if (invalid_q) begin
        cpl.record.status = STATUS_INVALID_PARAM;
      end else if (axi_error_q) begin
        cpl.record.status = STATUS_AXI_ERROR;
      end else begin
        cpl.record.status = STATUS_OK;
        cpl.record.result = result;
      end
    end
  end

  assign cpl.valid = state_q == ENC_COMPLETE;

endmodule
