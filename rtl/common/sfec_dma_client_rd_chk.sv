// Burst rules of a DMA read client, bound beside each unit's own checker.
module sfec_dma_client_rd_chk
  import sfec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           req_valid,
    input logic                           req_ready,
    input beat_addr_t                     req_addr,
    input logic       [BurstLenWidth-1:0] req_len,
    input logic                           rsp_valid,
    input logic                           rsp_ready
);

  localparam int unsigned PageBeatsLog2 = 6;
  localparam logic [PageBeatsLog2:0] PageBeats = 1 << PageBeatsLog2;
  localparam int unsigned BeatCountWidth = 12;

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(BeatAddrWidth + BurstLenWidth)
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload({req_addr, req_len})
  );

  // BURSTS
  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> ((PageBeatsLog2 + 1)'(req_addr[PageBeatsLog2-1:0]) +
      (PageBeatsLog2 + 1)'(req_len)) < PageBeats)
  else $error("read burst crosses a 4 KB page");

  // RESPONSES
  logic [BeatCountWidth-1:0] requested;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= '0;
    end else begin
      requested <= requested
          + ((req_valid && req_ready) ? BeatCountWidth'(req_len) + 1'b1 : '0)
          - BeatCountWidth'(rsp_valid && rsp_ready);
    end
  end

  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && rsp_ready |-> (requested != '0))
  else $error("read beat without an outstanding request");

endmodule
