// CRC, CRC interleaver, polar kernel and rate matching of one DCI or PBCH payload.
module sfec_penc_code
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_crc_pkg::*;
  import sfec_polar_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic                       pbch,
    input  logic [                7:0] payload_bits,
    input  logic [                7:0] padded_bits,   // A' after padding to 12
    input  logic [               10:0] e,
    input  logic [               15:0] rnti,
    input  logic [              159:0] payload,       // descriptor bytes 12 to 31
    input  logic [  BeatBytesLog2-1:0] first_byte,
    output logic                       done,
    output logic [PolarLog2NWidth-1:0] log2_n,
    output logic [      DataWidth-1:0] pattern        // sequence bit i of every beat
);

  localparam int unsigned MaxLog2N = 9;
  localparam int unsigned MaxN = 1 << MaxLog2N;
  localparam int unsigned KMax = CrcInterleaveMax;
  localparam int unsigned MessageBits = 192;
  localparam int unsigned PayloadField = 160;
  localparam int unsigned CrcBits = 24;
  localparam int unsigned InterleaveLanes = 8;
  localparam int unsigned InterleaveRows = (KMax + InterleaveLanes - 1) / InterleaveLanes;
  localparam int unsigned InterleaveRowWidth = $clog2(InterleaveRows);
  localparam int unsigned PlaceLanes = 32;
  localparam int unsigned PlaceRowWidth = MaxLog2N - unsigned'($clog2(PlaceLanes));
  localparam int unsigned RankWidth = $clog2(KMax + 1);
  localparam int unsigned RotateWidth = $clog2(DataWidth);

  typedef enum logic [3:0] {
    CODE_IDLE,
    CODE_CRC,
    CODE_SEQUENCE,
    CODE_INTERLEAVE,
    CODE_WAIT_BUILD,
    CODE_PLACE,
    CODE_KERNEL,
    CODE_SUBBLOCK,
    CODE_ROTATE,
    CODE_DONE
  } state_e;

  state_e                     state_q;
  logic                       pbch_q;
  logic   [              7:0] payload_bits_q;
  logic   [              7:0] padded_bits_q;
  logic   [             10:0] e_q;
  logic   [             15:0] rnti_q;
  logic   [ PayloadField-1:0] payload_q;
  logic   [BeatBytesLog2-1:0] first_byte_q;
  logic   [              7:0] k;

  assign k = padded_bits_q + 8'(CrcBits);

  always_ff @(posedge clk) begin
    if (start && (state_q == CODE_IDLE)) begin
      pbch_q         <= pbch;
      payload_bits_q <= payload_bits;
      padded_bits_q  <= padded_bits;
      e_q            <= e;
      rnti_q         <= rnti;
      first_byte_q   <= first_byte;
      // Byte 12 leads the payload, so the bytes are reversed to put payload bit 0 on top
      for (int unsigned index = 0; index < PayloadField / 8; index++) begin
        payload_q[PayloadField-8-8*index+:8] <= payload[8*index+:8];
      end
    end
  end

  // CODE CONSTRUCTION
  logic                   build_done;
  // The sequence waits on done alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   build_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  polar_mode_e            mode;
  polar_kind_e [MaxN-1:0] kind;

  sfec_polar_build #(
      .MaxLog2N(MaxLog2N),
      .Lanes   (16)
  ) u_build (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start && (state_q == CODE_IDLE)),
      .k           (PolarPosWidth'(padded_bits) + PolarPosWidth'(CrcBits)),
      .e           (polar_e_t'(e)),
      .parity_check(1'b0),
      .busy        (build_busy),
      .done        (build_done),
      .log2_n      (log2_n),
      .mode        (mode),
      .kind        (kind)
  );

  logic build_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_ready_q <= 1'b0;
    end else if (state_q == CODE_IDLE) begin
      build_ready_q <= 1'b0;
    end else if (build_done) begin
      build_ready_q <= 1'b1;
    end
  end

  // CRC24C
  // The payload is right-aligned in a 192-bit message, so leading zeros leave the zero-start CRC unchanged.
  logic [PayloadField-1:0] payload_masked;
  logic [PayloadField-1:0] padded_payload;
  logic [ MessageBits-1:0] message;
  logic [             1:0] chunk_q;
  logic [     CrcBits-1:0] crc_q;
  logic [            63:0] message_chunk;

  always_comb begin
    case (chunk_q)
      2'd0:    message_chunk = message[191:128];
      2'd1:    message_chunk = message[127:64];
      default: message_chunk = message[63:0];
    endcase
  end

  assign payload_masked = payload_q & ~({PayloadField{1'b1}} >> payload_bits_q);
  assign padded_payload = payload_masked >> (8'(PayloadField) - padded_bits_q);
  assign message = pbch_q ? MessageBits'(padded_payload) :
      ((MessageBits'({CrcBits{1'b1}}) << padded_bits_q) | MessageBits'(padded_payload));

  always_ff @(posedge clk) begin
    if (state_q == CODE_IDLE) begin
      crc_q   <= '0;
      chunk_q <= '0;
    end else if (state_q == CODE_CRC) begin
      crc_q   <= crc24c_next(crc_q, message_chunk, 64);
      chunk_q <= chunk_q + 1'b1;
    end
  end

  // BIT SEQUENCE
  // reversed[163 - i] is bit i of the K-bit value {payload, CRC}, so c'_k = reversed[pattern(m)].
  logic [KMax-1:0] codeword_value;
  logic [KMax-1:0] reversed_q;

  logic [CrcBits-1:0] crc_final;

  assign crc_final = pbch_q ? crc_q : (crc_q ^ {8'h00, rnti_q});
  assign codeword_value = (KMax'(padded_payload) << CrcBits) | KMax'(crc_final);

  always_ff @(posedge clk) begin
    if (state_q == CODE_SEQUENCE) begin
      reversed_q <= {<<{codeword_value}};
    end
  end

  // CRC INTERLEAVER
  logic [     PlaceRowWidth-1:0] place_row_q;
  logic [        PlaceLanes-1:0] place_info;
  logic [                   5:0] place_rank         [     PlaceLanes];
  logic [                   5:0] place_taken;
  logic [              MaxN-1:0] u_q;
  logic [     PlaceRowWidth-1:0] place_last;
  logic [InterleaveRowWidth-1:0] interleave_row_q;
  logic [         RankWidth-1:0] interleave_count_q;
  logic [              KMax-1:0] interleaved_q;
  logic [         RankWidth-1:0] interleave_rank    [InterleaveLanes];
  logic [   InterleaveLanes-1:0] interleave_take;
  logic [                   7:0] interleave_source  [InterleaveLanes];
  logic [                   7:0] interleave_floor;

  assign interleave_floor = 8'(KMax) - k;

  always_comb begin
    logic [RankWidth-1:0] running;
    running = interleave_count_q;
    for (int unsigned lane = 0; lane < InterleaveLanes; lane++) begin
      int unsigned entry;
      entry = InterleaveLanes * 32'(interleave_row_q) + lane;
      interleave_source[lane] = (entry < KMax) ? CrcInterleavePattern[entry] : 8'd0;
      interleave_take[lane] = (entry < KMax) && (interleave_source[lane] >= interleave_floor);
      interleave_rank[lane] = running;
      running = running + RankWidth'(interleave_take[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CODE_SEQUENCE) begin
      interleave_row_q   <= '0;
      interleave_count_q <= '0;
    end else if (state_q == CODE_INTERLEAVE) begin
      interleave_row_q <= interleave_row_q + 1'b1;
      interleave_count_q <= interleave_rank[InterleaveLanes-1]
          + RankWidth'(interleave_take[InterleaveLanes-1]);
      for (int unsigned lane = 0; lane < InterleaveLanes; lane++) begin
        if (interleave_take[lane]) begin
          interleaved_q[interleave_rank[lane]] <= reversed_q[interleave_source[lane]];
        end
      end
    end else if (state_q == CODE_PLACE) begin
      interleaved_q <= interleaved_q >> place_taken;
    end
  end

  // BIT PLACEMENT
  // Information positions take c' in increasing position order, 32 positions a cycle.

  assign place_last = {PlaceRowWidth{1'b1}} >> (PolarLog2NWidth'(MaxLog2N) - log2_n);

  always_comb begin
    logic [5:0] running;
    running = '0;
    for (int unsigned lane = 0; lane < PlaceLanes; lane++) begin
      place_info[lane] = (kind[{place_row_q, 5'(lane)}] == POLAR_INFO);
      place_rank[lane] = running;
      running = running + 6'(place_info[lane]);
    end
    place_taken = running;
  end

  always_ff @(posedge clk) begin
    if (state_q == CODE_WAIT_BUILD) begin
      place_row_q <= '0;
      u_q <= '0;
    end else if (state_q == CODE_PLACE) begin
      place_row_q <= place_row_q + 1'b1;
      for (int unsigned lane = 0; lane < PlaceLanes; lane++) begin
        u_q[{place_row_q, 5'(lane)}] <= place_info[lane] && interleaved_q[8'(place_rank[lane])];
      end
    end
  end

  // KERNEL
  // The first N rows of G_512 are G_N followed by zeros, so one 512-bit transform serves every N.
  logic [MaxLog2N:0][MaxN-1:0] stage_bits;
  logic [MaxN-1:0] transform;
  logic [MaxN-1:0] codeword_q;

  assign stage_bits[0] = u_q;

  for (genvar stage = 0; stage < MaxLog2N; stage++) begin : g_stage
    for (genvar index = 0; index < MaxN; index++) begin : g_bit
      if ((index & (1 << stage)) == 0) begin : g_upper
        assign stage_bits[stage+1][index] = stage_bits[stage][index]
            ^ stage_bits[stage][index+(1<<stage)];
      end else begin : g_lower
        assign stage_bits[stage+1][index] = stage_bits[stage][index];
      end
    end
  end

  assign transform = stage_bits[MaxLog2N];

  always_ff @(posedge clk) begin
    if (state_q == CODE_KERNEL) codeword_q <= transform;
  end

  // SUB-BLOCK INTERLEAVER
  // tiled[i] is y[i mod N], so a repeated selection reads the same 512-bit pattern every beat.
  localparam int unsigned NumSizes = MaxLog2N - PolarMinLog2N + 1;

  logic [NumSizes-1:0][DataWidth-1:0] tiled_size;
  logic [DataWidth-1:0] tiled;
  logic [DataWidth-1:0] tiled_q;

  for (genvar size = 0; size < NumSizes; size++) begin : g_size
    for (genvar index = 0; index < DataWidth; index++) begin : g_bit
      localparam int unsigned BlockLog2 = PolarMinLog2N + size - SubblockLog2;
      localparam int unsigned Block = (index >> BlockLog2) % 32;
      localparam int unsigned Source = (int'(SubblockPattern[Block]) << BlockLog2)
          + (index % (1 << BlockLog2));
      assign tiled_size[size][index] = codeword_q[Source];
    end
  end

  always_comb begin
    tiled = tiled_size[0];
    for (int unsigned size = 1; size < NumSizes; size++) begin
      if (log2_n == PolarLog2NWidth'(PolarMinLog2N + size)) tiled = tiled_size[size];
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CODE_SUBBLOCK) tiled_q <= tiled;
  end

  // BIT SELECTION AND BYTE ALIGNMENT
  // Sequence bit i of every beat carries e_k with k = i - 8 * first_byte modulo 512, from
  // y[k + N - E] when puncturing.
  logic [RotateWidth-1:0] rotate;
  logic [  DataWidth-1:0] rotated;
  logic [  DataWidth-1:0] pattern_q;

  assign rotate = ((mode == POLAR_PUNCTURE) ?
      RotateWidth'(((PolarIndexWidth + 1)'(1'b1) << log2_n) - e_q) : '0)
      - {first_byte_q, 3'b000};

  always_comb begin
    rotated = tiled_q;
    for (int unsigned stage = 0; stage < RotateWidth; stage++) begin
      if (rotate[stage]) begin
        rotated = (rotated >> (1 << stage)) | (rotated << (DataWidth - (1 << stage)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CODE_ROTATE) pattern_q <= rotated;
  end

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CODE_IDLE;
    end else begin
      case (state_q)
        CODE_IDLE: begin
          if (start) state_q <= CODE_CRC;
        end
        CODE_CRC: begin
          if (chunk_q == 2'd2) state_q <= CODE_SEQUENCE;
        end
        CODE_SEQUENCE: state_q <= CODE_INTERLEAVE;
        CODE_INTERLEAVE: begin
          if (interleave_row_q == InterleaveRowWidth'(InterleaveRows - 1)) begin
            state_q <= CODE_WAIT_BUILD;
          end
        end
        CODE_WAIT_BUILD: begin
          if (build_ready_q) state_q <= CODE_PLACE;
        end
        CODE_PLACE: begin
          if (place_row_q == place_last) state_q <= CODE_KERNEL;
        end
        CODE_KERNEL: state_q <= CODE_SUBBLOCK;
        CODE_SUBBLOCK: state_q <= CODE_ROTATE;
        CODE_ROTATE: state_q <= CODE_DONE;
        CODE_DONE: state_q <= CODE_IDLE;
        default: state_q <= CODE_IDLE;
      endcase
    end
  end

  assign done    = (state_q == CODE_DONE);
  assign pattern = pattern_q;

endmodule
