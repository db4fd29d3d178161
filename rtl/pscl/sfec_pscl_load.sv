// Codeword input buffers of the list decoder, two deep, with the node classification.
module sfec_pscl_load
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned Lanes            = DefaultLanes,
    parameter  int unsigned MaxLog2N         = DefaultMaxLog2N,
    localparam int unsigned NodeWidth        = MaxLog2N,
    localparam int unsigned ChannelWordWidth = MaxLog2N - unsigned'($clog2(Lanes))
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               in_valid,
    output logic                                               in_ready,
    input  polar_cw_t                                          in_cw,
    input  logic        [PolarBeatPositions-1:0][LlrWidth-1:0] in_llr,
    input  polar_kind_e [PolarBeatPositions-1:0]               in_kind,
    input  logic                                               in_last,
    output logic                                               decode_ready,
    output polar_cw_t                                          decode_cw,
    input  logic                                               decode_release,
    input  logic        [        StageWidth-1:0]               class_stage,
    input  logic        [         NodeWidth-1:0]               class_node,
    output logic                                               class_frozen,
    output logic                                               class_info,
    input  logic                                               channel_read,
    input  logic        [  ChannelWordWidth-1:0]               channel_word,
    output logic        [             Lanes-1:0][LlrWidth-1:0] channel_data
);

  localparam int unsigned Positions = 1 << MaxLog2N;
  localparam int unsigned BeatWidth = $clog2(Positions / PolarBeatPositions);
  localparam int unsigned LaneWidth = $clog2(PolarBeatPositions);
  localparam int unsigned InfoStages = unsigned'($clog2(
      Lanes
  )) + 1;  // rate-1 nodes stop at one word
  localparam int unsigned ChannelRowLanes = 2 * PolarBeatPositions;
  localparam int unsigned ChannelRows = Positions / ChannelRowLanes;
  localparam int unsigned ChannelRowWidth = $clog2(ChannelRows);
  localparam int unsigned SliceWidth = $clog2(ChannelRowLanes / Lanes);
  typedef logic [Lanes-1:0][LlrWidth-1:0] channel_word_t;

  // BUFFER STATE
  logic                                             load_buffer;
  logic                                             decode_buffer;
  logic      [                   1:0]               buffer_full;
  logic      [         BeatWidth-1:0]               load_beat;
  logic                                             accept;
  logic      [PolarBeatPositions-1:0][LlrWidth-1:0] even_beat;
  polar_cw_t                                        buffer_cw     [2];
  logic      [                   1:0]               buffer_pc;
  logic      [         Positions-1:0]               kind_frozen   [2];
  logic      [         Positions-1:0]               kind_info     [2];

  // Ready is held low through reset and for the first cycle after it.
  logic                                             out_of_reset;

  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  assign in_ready = out_of_reset && !buffer_full[load_buffer];
  assign accept = in_valid && in_ready;
  assign decode_ready = buffer_full[decode_buffer];
  // The code has PC bits when its kind map has one, whatever has_pc says.
  always_comb begin
    decode_cw = buffer_cw[decode_buffer];
    decode_cw.has_pc = buffer_pc[decode_buffer];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_buffer   <= 1'b0;
      decode_buffer <= 1'b0;
      buffer_full   <= '0;
      load_beat     <= '0;
    end else begin
      if (accept) begin
        if (in_last) begin
          buffer_full[load_buffer] <= 1'b1;
          load_buffer <= !load_buffer;
          load_beat <= '0;
        end else begin
          load_beat <= load_beat + 1'b1;
        end
      end
      if (decode_release) begin
        buffer_full[decode_buffer] <= 1'b0;
        decode_buffer <= !decode_buffer;
      end
    end
  end

  // KIND MAP
  logic beat_pc;

  always_comb begin
    beat_pc = 1'b0;
    for (int unsigned lane = 0; lane < PolarBeatPositions; lane++) begin
      beat_pc |= in_kind[lane] == POLAR_PC;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      buffer_cw[load_buffer] <= in_cw;
      buffer_pc[load_buffer] <= (buffer_pc[load_buffer] && (load_beat != '0)) || beat_pc;
      for (int unsigned lane = 0; lane < PolarBeatPositions; lane++) begin
        logic [MaxLog2N-1:0] position;
        position = {load_beat, LaneWidth'(lane)};
        kind_frozen[load_buffer][position] <= in_kind[lane] == POLAR_FROZEN;
        kind_info[load_buffer][position]   <= in_kind[lane] == POLAR_INFO;
      end
      if (!load_beat[0]) begin
        even_beat <= in_llr;
      end
    end
  end

  // CHANNEL MEMORY
  // Two beats make one 64-position row. A codeword of one beat writes its row at once.
  logic                                channel_write;
  logic [           ChannelRowWidth:0] channel_write_address;
  logic [ChannelRowLanes*LlrWidth-1:0] channel_write_data;
  logic [ChannelRowLanes*LlrWidth-1:0] channel_read_data;

  assign channel_write = accept && (load_beat[0] || in_last);
  assign channel_write_address = {load_buffer, load_beat[BeatWidth-1:1]};
  assign channel_write_data = load_beat[0] ? {in_llr, even_beat} : {in_llr, in_llr};

  sfec_ram_1r1w #(
      .Width(ChannelRowLanes * LlrWidth),
      .Depth(2 * ChannelRows)
  ) u_channel (
      .clk  (clk),
      .we   (channel_write),
      .waddr(channel_write_address),
      .wdata(channel_write_data),
      .re   (channel_read),
      .raddr({decode_buffer, channel_word[ChannelWordWidth-1-:ChannelRowWidth]}),
      .rdata(channel_read_data)
  );

  // Fewer lanes than a row take the row a slice at a time.
  if (Lanes == ChannelRowLanes) begin : g_whole_row
    assign channel_data = channel_word_t'(channel_read_data);
  end else begin : g_row_slice
    typedef logic [ChannelRowLanes/Lanes-1:0][Lanes*LlrWidth-1:0] row_slices_t;

    logic        [SliceWidth-1:0] slice;
    row_slices_t                  row_slices;

    always_ff @(posedge clk) begin
      if (channel_read) begin
        slice <= channel_word[SliceWidth-1:0];
      end
    end

    assign row_slices   = row_slices_t'(channel_read_data);
    assign channel_data = channel_word_t'(row_slices[slice]);
  end

  // NODE CLASSIFICATION
  // Level s holds one flag per node of 2^s positions.
  logic [Positions-1:0] frozen_level[MaxLog2N+1];
  logic [Positions-1:0] info_level  [InfoStages];

  always_comb begin
    frozen_level[0] = kind_frozen[decode_buffer];
    info_level[0]   = kind_info[decode_buffer];
    for (int unsigned level = 1; level <= MaxLog2N; level++) begin
      frozen_level[level] = '0;
      for (int unsigned node = 0; node < (Positions >> level); node++) begin
        frozen_level[level][node] = frozen_level[level-1][2*node] &&
            frozen_level[level-1][2*node+1];
      end
    end
    for (int unsigned level = 1; level < InfoStages; level++) begin
      info_level[level] = '0;
      for (int unsigned node = 0; node < (Positions >> level); node++) begin
        info_level[level][node] = info_level[level-1][2*node] && info_level[level-1][2*node+1];
      end
    end
  end

  always_comb begin
    class_frozen = 1'b0;
    class_info   = 1'b0;
    for (int unsigned level = 0; level <= MaxLog2N; level++) begin
      if (class_stage == StageWidth'(level)) begin
        class_frozen = frozen_level[level][class_node];
      end
    end
    for (int unsigned level = 0; level < InfoStages; level++) begin
      if (class_stage == StageWidth'(level)) begin
        class_info = info_level[level][class_node];
      end
    end
  end

endmodule
