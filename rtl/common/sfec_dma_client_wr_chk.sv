// Burst rules of a DMA write client, bound beside each unit's own checker.
module sfec_dma_client_wr_chk
  import sfec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           aw_valid,
    input logic                           aw_ready,
    input beat_addr_t                     aw_addr,
    input logic       [BurstLenWidth-1:0] aw_len,
    input dma_tag_t                       aw_tag,
    input logic                           w_valid,
    input logic                           w_ready,
    input beat_t                          w_data,
    input strb_t                          w_strb,
    input logic                           w_last,
    input logic                           b_valid
);

  localparam int unsigned PageBeatsLog2 = 6;
  localparam logic [PageBeatsLog2:0] PageBeats = 1 << PageBeatsLog2;
  localparam int unsigned BurstQueueDepth = 32;
  localparam int unsigned BurstQueueWidth = $clog2(BurstQueueDepth);

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(BeatAddrWidth + BurstLenWidth + DmaTagWidth)
  ) u_aw_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (aw_valid),
      .ready  (aw_ready),
      .payload({aw_addr, aw_len, aw_tag})
  );

  sfec_chk_handshake #(
      .Width(DataWidth + StrbWidth + 1)
  ) u_w_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (w_valid),
      .ready  (w_ready),
      .payload({w_data, w_strb, w_last})
  );

  // BURSTS
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid |-> ((PageBeatsLog2 + 1)'(aw_addr[PageBeatsLog2-1:0]) +
      (PageBeatsLog2 + 1)'(aw_len)) < PageBeats)
  else $error("write burst crosses a 4 KB page");

  // W BEATS
  // Bursts whose beats are still owed, oldest first
  logic [  BurstLenWidth-1:0] burst_len  [BurstQueueDepth];
  logic [BurstQueueWidth-1:0] burst_head;
  logic [BurstQueueWidth-1:0] burst_tail;
  logic [  BurstQueueWidth:0] burst_count;
  logic [  BurstLenWidth-1:0] beat_count;
  logic [  BurstQueueWidth:0] responses_owed;
  logic                       aw_take;
  logic                       w_take;

  assign aw_take = aw_valid && aw_ready;
  assign w_take  = w_valid && w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_head     <= '0;
      burst_tail     <= '0;
      burst_count    <= '0;
      beat_count     <= '0;
      responses_owed <= '0;
    end else begin
      if (aw_take) begin
        burst_len[burst_tail] <= aw_len;
        burst_tail <= burst_tail + 1'b1;
      end
      if (w_take) begin
        beat_count <= w_last ? '0 : (beat_count + 1'b1);
        if (w_last) burst_head <= burst_head + 1'b1;
      end
      burst_count <= burst_count + (BurstQueueWidth + 1)'(aw_take) -
          (BurstQueueWidth + 1)'(w_take && w_last);
      responses_owed <= responses_owed + (BurstQueueWidth + 1)'(aw_take) -
          (BurstQueueWidth + 1)'(b_valid);
    end
  end

  a_burst_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_take |-> burst_count < (BurstQueueWidth + 1)'(BurstQueueDepth))
  else $error("more write bursts owe beats than the checker tracks");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> burst_count != '0)
  else $error("write data before its address");

  a_w_last_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid && (burst_count != '0) |-> (w_last == (beat_count == burst_len[burst_head])))
  else $error("w_last does not match the burst length");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid |-> w_strb != '0)
  else $error("write beat with no byte enabled");

  // RESPONSES
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> responses_owed != '0)
  else $error("write response without an outstanding burst");

endmodule
