// Splits a run of beats into bursts of at most 16 beats within 4 KB pages.
module sfec_burst_split
  import sfec_pkg::*;
#(
    localparam int unsigned BeatCountWidth = 20
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    output logic                            in_ready,
    input  beat_addr_t                      in_addr,
    input  logic       [BeatCountWidth-1:0] in_beats,
    output logic                            out_valid,
    input  logic                            out_ready,
    output beat_addr_t                      out_addr,
    output logic       [ BurstLenWidth-1:0] out_len,
    output logic                            out_last
);

  localparam int unsigned PageBytesLog2 = 12;
  localparam int unsigned PageBeatsLog2 = PageBytesLog2 - BeatBytesLog2;
  localparam int unsigned BurstBeatsWidth = PageBeatsLog2 + 1;
  localparam logic [BurstBeatsWidth-1:0] PageBeats = BurstBeatsWidth'(1 << PageBeatsLog2);
  localparam logic [BurstBeatsWidth-1:0] BurstBeatsMax = BurstBeatsWidth'(MaxBurstBeats);

  logic                             active_q;
  beat_addr_t                       addr_q;
  logic       [ BeatCountWidth-1:0] remaining_q;
  logic       [BurstBeatsWidth-1:0] page_room;
  logic       [BurstBeatsWidth-1:0] burst_limit;
  logic       [BurstBeatsWidth-1:0] burst_beats;
  logic                             remaining_short;
  logic                             take;
  logic                             emit;

  // BURST LENGTH
  assign page_room = PageBeats - BurstBeatsWidth'(addr_q[PageBeatsLog2-1:0]);
  assign burst_limit = (page_room < BurstBeatsMax) ? page_room : BurstBeatsMax;
  assign remaining_short = (remaining_q <= BeatCountWidth'(burst_limit));
  assign burst_beats = remaining_short ? BurstBeatsWidth'(remaining_q) : burst_limit;

  assign out_valid = active_q;
  assign out_addr = addr_q;
  assign out_len = BurstLenWidth'(burst_beats - 1'b1);
  assign out_last = remaining_short;

  assign emit = out_valid && out_ready;
  assign in_ready = !active_q || (out_ready && out_last);
  assign take = in_valid && in_ready;

  // RUN STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= 1'b1;
    end else if (emit && out_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      addr_q <= in_addr;
      remaining_q <= in_beats;
    end else if (emit) begin
      addr_q <= addr_q + BeatAddrWidth'(burst_beats);
      remaining_q <= remaining_q - BeatCountWidth'(burst_beats);
    end
  end

endmodule
