// Decided-bit memory, CRC check of every path, final choice and result beats.
module sfec_pscl_out
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
#(
    parameter  int unsigned MaxLog2N        = DefaultMaxLog2N,
    localparam int unsigned StreamWordWidth = MaxLog2N - ResultIndexWidth,
    localparam int unsigned StreamWords     = 1 << StreamWordWidth
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         stream_write,
    input  logic    [StreamWordWidth-1:0]                stream_address,
    input  logic    [PolarResultBits-1:0]                stream_data   [Paths],
    input  logic                                         start,
    input  logic    [  PolarPosWidth-1:0]                info_bits,
    input  logic                                         crc11,
    input  logic    [  PolarPosWidth-1:0]                info_count,
    input  logic    [ PathCountWidth-1:0]                path_count,
    input  metric_t                                      path_metric   [Paths],
    input  logic    [    StreamWords-1:0][PathWidth-1:0] stream_pointer[Paths],
    output logic                                         done,
    output logic                                         out_valid,
    input  logic                                         out_ready,
    output logic    [PolarResultBits-1:0]                out_bits,
    output logic                                         out_last,
    output logic                                         out_crc_ok,
    output metric_t                                      out_metric,
    output logic    [                3:0]                out_crc_paths
);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_CHECK,
    OUT_CHOOSE,
    OUT_READ,
    OUT_SHOW
  } out_state_e;

  // STREAM MEMORY
  logic                             read_valid;
  logic [      StreamWordWidth-1:0] read_address;
  logic [Paths*PolarResultBits-1:0] write_bus;
  logic [Paths*PolarResultBits-1:0] read_bus;
  logic [      PolarResultBits-1:0] read_word    [Paths];

  always_comb begin
    for (int unsigned slot = 0; slot < Paths; slot++) begin
      write_bus[slot*PolarResultBits+:PolarResultBits] = stream_data[slot];
      read_word[slot] = read_bus[slot*PolarResultBits+:PolarResultBits];
    end
  end

  sfec_ram_1r1w #(
      .Width(Paths * PolarResultBits),
      .Depth(StreamWords)
  ) u_stream (
      .clk  (clk),
      .we   (stream_write),
      .waddr(stream_address),
      .wdata(write_bus),
      .re   (read_valid),
      .raddr(read_address),
      .rdata(read_bus)
  );

  // SEQUENCE
  out_state_e                       state;
  logic       [  StreamWordWidth:0] word_index;
  logic       [  StreamWordWidth:0] check_words;
  logic       [  StreamWordWidth:0] out_words;
  logic                             data_valid;
  logic       [StreamWordWidth-1:0] data_word;
  logic       [  PolarPosWidth-1:0] bit_limit;

  assign check_words = (StreamWordWidth + 1)'((info_count + PolarPosWidth'(PolarResultBits - 1)) >>
                                              ResultIndexWidth);
  assign out_words = (StreamWordWidth + 1)'((info_bits +
                                             PolarPosWidth'(PolarResultBits - 1)) >> ResultIndexWidth);
  assign bit_limit = (info_bits < info_count) ? info_bits : info_count;
  assign read_address = word_index[StreamWordWidth-1:0];
  assign read_valid = ((state == OUT_CHECK) && (word_index < check_words)) || (state == OUT_READ);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= OUT_IDLE;
      word_index <= '0;
      data_valid <= 1'b0;
    end else begin
      data_valid <= (state == OUT_CHECK) && read_valid;
      case (state)
        OUT_IDLE: begin
          word_index <= '0;
          if (start) begin
            state <= OUT_CHECK;
          end
        end
        OUT_CHECK: begin
          if (read_valid) begin
            word_index <= word_index + 1'b1;
          end else if (!data_valid) begin
            state <= OUT_CHOOSE;
          end
        end
        OUT_CHOOSE: begin
          word_index <= '0;
          state <= (out_words == '0) ? OUT_IDLE : OUT_READ;
        end
        OUT_READ: begin
          state <= OUT_SHOW;
        end
        OUT_SHOW: begin
          if (out_ready) begin
            word_index <= word_index + 1'b1;
            state <= out_last ? OUT_IDLE : OUT_READ;
          end
        end
        default: begin
          state <= OUT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    data_word <= read_address;
  end

  // CRC CHECK
  // Bits past the information count are zero, and trailing zeros do not change whether
  // the remainder is zero, so whole words are checked.
  logic [CrcWidth-1:0] remainder[Paths];

  always_ff @(posedge clk) begin
    for (int unsigned path = 0; path < Paths; path++) begin
      if (start) begin
        remainder[path] <= '0;
      end else if (data_valid) begin
        logic [PolarResultBits-1:0] word;
        logic [PolarResultBits-1:0] reversed;
        word = read_word[stream_pointer[path][data_word]];
        for (int unsigned index = 0; index < PolarResultBits; index++) begin
          reversed[PolarResultBits-1-index] = word[index];
        end
        if (crc11) begin
          remainder[path] <= sfec_crc_pkg::crc11_next(remainder[path], reversed, PolarResultBits);
        end else begin
          remainder[path] <=
              CrcWidth'(sfec_crc_pkg::crc6_next(remainder[path][5:0], reversed, PolarResultBits));
        end
      end
    end
  end

  // CHOICE
  // Lowest metric, lowest path number on ties, among the paths that pass, else among all.
  logic  [Paths-1:0] live;
  logic  [Paths-1:0] passed;
  logic  [Paths-1:0] eligible;
  path_t             best;
  path_t             chosen;
  logic              chosen_passed;
  logic  [      3:0] passed_count;

  always_comb begin
    for (int unsigned path = 0; path < Paths; path++) begin
      live[path]   = path < path_count;
      passed[path] = live[path] && (remainder[path] == '0);
    end
    eligible = (passed != '0) ? passed : live;
  end

  always_comb begin
    path_t pair_best[Paths/2];
    path_t quad_best[Paths/4];
    logic  pair_ok  [Paths/2];
    logic  quad_ok  [Paths/4];
    for (int unsigned pair = 0; pair < Paths / 2; pair++) begin
      pair_ok[pair] = eligible[2*pair] || eligible[2*pair+1];
      pair_best[pair] = (eligible[2*pair] && (!eligible[2*pair+1] ||
                                              (path_metric[2*pair] <= path_metric[2*pair+1]))) ?
          path_t'(2 * pair) : path_t'(2 * pair + 1);
    end
    for (int unsigned quad = 0; quad < Paths / 4; quad++) begin
      quad_ok[quad] = pair_ok[2*quad] || pair_ok[2*quad+1];
      quad_best[quad] = (pair_ok[2*quad] && (!pair_ok[2*quad+1] ||
          (path_metric[pair_best[2*quad]] <= path_metric[pair_best[2*quad+1]]))) ?
          pair_best[2*quad] : pair_best[2*quad+1];
    end
    best = (quad_ok[0] && (!quad_ok[1] ||
                           (path_metric[quad_best[0]] <= path_metric[quad_best[1]]))) ?
        quad_best[0] : quad_best[1];
  end

  always_ff @(posedge clk) begin
    if (state == OUT_CHOOSE) begin
      chosen        <= best;
      chosen_passed <= passed[best];
      passed_count  <= 4'(unsigned'($countones(passed)));
    end
  end

  // RESULT BEATS
  logic [PolarResultBits-1:0] beat_bits;

  always_comb begin
    beat_bits = read_word[stream_pointer[chosen][data_word]];
    for (int unsigned index = 0; index < PolarResultBits; index++) begin
      if (PolarPosWidth'({data_word, ResultIndexWidth'(index)}) >= bit_limit) begin
        beat_bits[index] = 1'b0;
      end
    end
  end

  assign out_valid = state == OUT_SHOW;
  assign out_bits = beat_bits;
  assign out_last = word_index == out_words - 1'b1;
  assign out_crc_ok = chosen_passed;
  assign out_metric = path_metric[chosen];
  assign out_crc_paths = passed_count;
  assign done          = ((state == OUT_SHOW) && out_ready && out_last) ||
      ((state == OUT_CHOOSE) && (out_words == '0));

endmodule
