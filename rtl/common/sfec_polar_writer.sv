// Writes a short byte run of up to MaxBeats buffered beats and waits for every B response.
module sfec_polar_writer
  import sfec_pkg::*;
#(
    parameter  int unsigned MaxBeats       = 5,
    localparam int unsigned BeatIndexWidth = $clog2(MaxBeats),
    localparam int unsigned ByteCountWidth = $clog2(MaxBeats * StrbWidth + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  addr_t                                     addr,
    input  logic                 [ByteCountWidth-1:0] bytes,       // one or more
    output logic                                      done,
    output logic                                      error,
    output logic                 [BeatIndexWidth-1:0] beat_index,
    input  beat_t                                     beat_data,
           sfec_dma_wr_if.client                      out_wr
);

  localparam int unsigned PageBeatsLog2 = 12 - BeatBytesLog2;
  localparam int unsigned RunWidth = BeatIndexWidth + 1;
  localparam int unsigned OutstandingWidth = RunWidth;
  localparam logic [PageBeatsLog2:0] PageBeats = (PageBeatsLog2 + 1)'(1 << PageBeatsLog2);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_ADDRESS,
    WRITE_DATA,
    WRITE_RESPONSE
  } state_e;

  state_e                                      state_q;
  beat_addr_t                                  next_addr_q;
  logic       [                  RunWidth-1:0] remaining_q;  // beats not yet given to a burst
  logic       [                  RunWidth-1:0] total_q;
  logic       [             BurstLenWidth-1:0] burst_len_q;
  logic       [             BurstLenWidth-1:0] burst_beat_q;
  logic       [            BeatIndexWidth-1:0] beat_q;
  logic       [             BeatBytesLog2-1:0] first_lane_q;
  logic       [             BeatBytesLog2-1:0] last_lane_q;
  logic       [          OutstandingWidth-1:0] outstanding_q;
  logic                                        error_q;

  // RUN SIZE
  logic       [ByteCountWidth+BeatBytesLog2:0] end_byte;
  logic       [                  RunWidth-1:0] run_beats;

  assign end_byte  = (ByteCountWidth + BeatBytesLog2 + 1)'(addr[BeatBytesLog2-1:0])
      + (ByteCountWidth + BeatBytesLog2 + 1)'(bytes) - 1'b1;
  assign run_beats = RunWidth'((end_byte >> BeatBytesLog2) + 1'b1);

  // BURST SIZE
  // A burst ends at the 4 KB page boundary or after 16 beats.
  logic [PageBeatsLog2:0] page_room;
  logic [PageBeatsLog2:0] burst_beats;

  always_comb begin
    page_room   = PageBeats - (PageBeatsLog2 + 1)'(next_addr_q[PageBeatsLog2-1:0]);
    burst_beats = (PageBeatsLog2 + 1)'(remaining_q);
    if (page_room < burst_beats) burst_beats = page_room;
    if ((PageBeatsLog2 + 1)'(MaxBurstBeats) < burst_beats) begin
      burst_beats = (PageBeatsLog2 + 1)'(MaxBurstBeats);
    end
  end

  // SEQUENCE
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic burst_end;

  assign aw_fire   = out_wr.aw_valid && out_wr.aw_ready;
  assign w_fire    = out_wr.w_valid && out_wr.w_ready;
  assign b_fire    = out_wr.b_valid;
  assign burst_end = w_fire && (burst_beat_q == burst_len_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= WRITE_IDLE;
    end else begin
      case (state_q)
        WRITE_IDLE: begin
          if (start) state_q <= WRITE_ADDRESS;
        end
        WRITE_ADDRESS: begin
          if (aw_fire) state_q <= WRITE_DATA;
        end
        WRITE_DATA: begin
          if (burst_end) state_q <= (remaining_q == '0) ? WRITE_RESPONSE : WRITE_ADDRESS;
        end
        WRITE_RESPONSE: begin
          if ((outstanding_q == '0) || ((outstanding_q == OutstandingWidth'(1'b1)) && b_fire)) begin
            state_q <= WRITE_IDLE;
          end
        end
        default: state_q <= WRITE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WRITE_IDLE) begin
      if (start) begin
        next_addr_q  <= addr[AddrWidth-1:BeatBytesLog2];
        remaining_q  <= run_beats;
        total_q      <= run_beats;
        beat_q       <= '0;
        first_lane_q <= addr[BeatBytesLog2-1:0];
        last_lane_q  <= end_byte[BeatBytesLog2-1:0];
      end
    end else begin
      if (aw_fire) begin
        next_addr_q  <= next_addr_q + beat_addr_t'(burst_beats);
        remaining_q  <= remaining_q - RunWidth'(burst_beats);
        burst_len_q  <= BurstLenWidth'(burst_beats - 1'b1);
        burst_beat_q <= '0;
      end
      if (w_fire) begin
        burst_beat_q <= burst_beat_q + 1'b1;
        beat_q       <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      error_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(aw_fire) - OutstandingWidth'(b_fire);
      if (start && (state_q == WRITE_IDLE)) begin
        error_q <= 1'b0;
      end else if (b_fire && out_wr.b_error) begin
        error_q <= 1'b1;
      end
    end
  end

  // CHANNELS
  logic first_beat;
  logic last_beat;

  assign first_beat = (beat_q == '0);
  assign last_beat  = (RunWidth'(beat_q) == total_q - 1'b1);

  always_comb begin
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      out_wr.w_strb[lane] = (!first_beat || (BeatBytesLog2'(lane) >= first_lane_q))
          && (!last_beat || (BeatBytesLog2'(lane) <= last_lane_q));
    end
  end

  assign out_wr.aw_valid = state_q == WRITE_ADDRESS;
  assign out_wr.aw_addr = next_addr_q;
  assign out_wr.aw_len = BurstLenWidth'(burst_beats - 1'b1);
  assign out_wr.aw_tag = '0;
  assign out_wr.w_valid = state_q == WRITE_DATA;
  assign out_wr.w_data = beat_data;
  assign out_wr.w_last = (burst_beat_q == burst_len_q);

  assign beat_index = beat_q;
  assign done            = (state_q == WRITE_RESPONSE) && ((outstanding_q == '0) ||
                           ((outstanding_q == OutstandingWidth'(1'b1)) && b_fire));
  assign error = error_q || (b_fire && out_wr.b_error);

endmodule
