// DMA write engine that streams W in AW order and tracks every burst to its response.
module sfec_dma_write
  import sfec_pkg::*;
#(
    parameter int unsigned NumClients = NumWriteClients,
    parameter int unsigned MaxWrites  = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic       [NumClients-1:0]                    aw_valid,
    output logic       [NumClients-1:0]                    aw_ready,
    input  beat_addr_t [NumClients-1:0]                    aw_addr,
    input  logic       [NumClients-1:0][BurstLenWidth-1:0] aw_len,
    input  dma_tag_t   [NumClients-1:0]                    aw_tag,
    input  logic       [NumClients-1:0]                    w_valid,
    output logic       [NumClients-1:0]                    w_ready,
    input  beat_t      [NumClients-1:0]                    w_data,
    input  strb_t      [NumClients-1:0]                    w_strb,
    output logic       [NumClients-1:0]                    b_valid,
    output dma_tag_t                                       b_tag,
    output logic                                           b_error,

    output logic                   axi_aw_valid,
    input  logic                   axi_aw_ready,
    output logic  [AxiIdWidth-1:0] axi_aw_id,
    output addr_t                  axi_aw_addr,
    output logic  [           7:0] axi_aw_len,
    output logic                   axi_w_valid,
    input  logic                   axi_w_ready,
    output beat_t                  axi_w_data,
    output strb_t                  axi_w_strb,
    output logic                   axi_w_last,
    input  logic                   axi_b_valid,
    output logic                   axi_b_ready,
    input  logic  [AxiIdWidth-1:0] axi_b_id,
    input  logic  [           1:0] axi_b_resp
);

  localparam int unsigned ClientWidth = $clog2(NumClients);
  localparam int unsigned EntryWidth = $clog2(MaxWrites);
  localparam int unsigned CountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned AwWidth = AxiIdWidth + BeatAddrWidth + BurstLenWidth;
  localparam int unsigned WWidth = DataWidth + StrbWidth + 1;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BurstLenWidth-1:0] beat_index_t;

  // RESET GATING
  // Every ready and valid toward AXI is forced low while rst_n is low, even in the first
  // reset cycle. Those toward the clients are not, as the flops behind them clear then.
  assign axi_b_ready = rst_n;

  // AW ARBITRATION
  // A burst is taken only when its AW can enter the AW queue and a tracker entry is free.
  logic    [ MaxWrites-1:0] entry_free_q;
  count_t                   outstanding_q;
  logic                     aw_in_ready;
  logic    [NumClients-1:0] aw_request;
  logic    [NumClients-1:0] aw_grant;
  logic                     aw_fire;
  client_t                  aw_client;
  entry_t                   aw_entry;

  assign aw_request = aw_valid
      & {NumClients{aw_in_ready && outstanding_q < count_t'(MaxWrites)}};
  assign aw_fire = aw_grant != '0;
  assign aw_ready = aw_grant;

  sfec_dma_arbiter #(
      .Width(NumClients)
  ) u_aw_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(aw_request),
      .advance(aw_fire),
      .grant  (aw_grant)
  );

  always_comb begin
    aw_client = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (aw_grant[c]) aw_client = client_t'(c);
    end
  end

  // Lowest free tracker entry
  always_comb begin
    aw_entry = '0;
    for (int e = int'(MaxWrites) - 1; e >= 0; e--) begin
      if (entry_free_q[e]) aw_entry = entry_t'(e);
    end
  end

  // AW QUEUE
  logic        [AwWidth-1:0] aw_in_data;
  logic        [AwWidth-1:0] aw_out_data;
  logic                      aw_queue_valid;
  beat_addr_t                aw_out_beat_addr;
  beat_index_t               aw_out_beat_len;

  assign aw_in_data = {AxiIdWidth'(aw_client), aw_addr[aw_client], aw_len[aw_client]};

  sfec_skid #(
      .Width(AwWidth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (aw_in_ready),
      .in_data  (aw_in_data),
      .out_valid(aw_queue_valid),
      .out_ready(axi_aw_ready),
      .out_data (aw_out_data)
  );

  assign axi_aw_valid = aw_queue_valid && rst_n;
  assign {axi_aw_id, aw_out_beat_addr, aw_out_beat_len} = aw_out_data;
  assign axi_aw_addr = {aw_out_beat_addr, BeatBytesLog2'(0)};
  assign axi_aw_len = 8'(aw_out_beat_len);

  // BURST ORDER
  // Accepted bursts wait here in AW order for the W stream. A burst starts without waiting
  // for its AW handshake, because a slave may hold AWREADY until it sees WVALID.
  // The queue holds at most one entry per tracker entry and cannot overflow.
  client_t     order_client_q[MaxWrites];
  beat_index_t order_len_q   [MaxWrites];
  entry_t      order_head_q;
  entry_t      order_tail_q;
  count_t      order_count_q;
  logic        burst_start;

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      order_client_q[order_tail_q] <= aw_client;
      order_len_q[order_tail_q]    <= aw_len[aw_client];
    end
  end

  // W STREAM
  logic                     busy_q;
  client_t                  w_client_q;
  beat_index_t              w_len_q;
  beat_index_t              w_beat_q;
  logic                     w_in_ready;
  logic                     w_fire;
  logic                     w_last_beat;
  logic        [WWidth-1:0] w_in_data;
  logic        [WWidth-1:0] w_out_data;
  logic                     w_queue_valid;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      w_ready[c] = busy_q && w_in_ready && w_client_q == client_t'(c);
    end
  end

  assign w_fire      = busy_q && w_in_ready && w_valid[w_client_q];
  assign w_last_beat = w_beat_q == w_len_q;
  assign w_in_data   = {w_data[w_client_q], w_strb[w_client_q], w_last_beat};
  assign burst_start = (order_count_q != '0) && (!busy_q || (w_fire && w_last_beat));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      w_beat_q      <= '0;
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (aw_fire) order_tail_q <= order_tail_q + 1'b1;
      if (burst_start) order_head_q <= order_head_q + 1'b1;
      order_count_q <= order_count_q + count_t'(aw_fire) - count_t'(burst_start);

      if (burst_start) begin
        busy_q   <= 1'b1;
        w_beat_q <= '0;
      end else if (w_fire) begin
        busy_q   <= !w_last_beat;
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (burst_start) begin
      w_client_q <= order_client_q[order_head_q];
      w_len_q    <= order_len_q[order_head_q];
    end
  end

  sfec_skid #(
      .Width(WWidth)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_fire),
      .in_ready (w_in_ready),
      .in_data  (w_in_data),
      .out_valid(w_queue_valid),
      .out_ready(axi_w_ready),
      .out_data (w_out_data)
  );

  assign axi_w_valid = w_queue_valid && rst_n;
  assign {axi_w_data, axi_w_strb, axi_w_last} = w_out_data;

  // B CAPTURE
  logic                  b_valid_q;
  logic [AxiIdWidth-1:0] b_id_q;
  logic                  b_resp_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= axi_b_valid && axi_b_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_b_valid && axi_b_ready) begin
      b_id_q         <= axi_b_id;
      b_resp_error_q <= (axi_b_resp == AXI_RESP_SLVERR) || (axi_b_resp == AXI_RESP_DECERR);
    end
  end

  // WRITE TRACKER
  // Outstanding bursts of each client form a linked list in AW order, which is also the
  // order of that client's B responses.
  dma_tag_t entry_tag_q   [ MaxWrites];
  entry_t   entry_next_q  [ MaxWrites];
  entry_t   head_q        [NumClients];
  entry_t   tail_q        [NumClients];
  count_t   listed_q      [NumClients];
  logic     retire;
  client_t  retire_client;
  entry_t   retire_entry;

  assign retire_client = client_t'(b_id_q);
  assign retire = b_valid_q && (b_id_q < AxiIdWidth'(NumClients))
      && (listed_q[retire_client] != '0);
  assign retire_entry = head_q[retire_client];

  logic [NumClients-1:0] list_push;
  logic [NumClients-1:0] list_pop;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      list_push[c] = aw_fire && aw_client == client_t'(c);
      list_pop[c]  = retire && retire_client == client_t'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      entry_tag_q[aw_entry] <= aw_tag[aw_client];
      if (listed_q[aw_client] != '0) entry_next_q[tail_q[aw_client]] <= aw_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_free_q  <= '1;
      outstanding_q <= '0;
      for (int unsigned c = 0; c < NumClients; c++) begin
        head_q[c]   <= '0;
        tail_q[c]   <= '0;
        listed_q[c] <= '0;
      end
    end else begin
      if (aw_fire) entry_free_q[aw_entry] <= 1'b0;
      if (retire) entry_free_q[retire_entry] <= 1'b1;
      outstanding_q <= outstanding_q + count_t'(aw_fire) - count_t'(retire);

      for (int unsigned c = 0; c < NumClients; c++) begin
        listed_q[c] <= listed_q[c] + count_t'(list_push[c]) - count_t'(list_pop[c]);
        if (list_push[c]) tail_q[c] <= aw_entry;
        if (list_push[c] && (listed_q[c] == '0 || (list_pop[c] && listed_q[c] == 1))) begin
          head_q[c] <= aw_entry;
        end else if (list_pop[c]) begin
          head_q[c] <= entry_next_q[head_q[c]];
        end
      end
    end
  end

  // B TO CLIENTS
  logic [NumClients-1:0] b_valid_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_out_q <= '0;
    end else begin
      b_valid_out_q <= list_pop;
    end
  end

  assign b_valid = b_valid_out_q;

  always_ff @(posedge clk) begin
    if (retire) begin
      b_tag   <= entry_tag_q[retire_entry];
      b_error <= b_resp_error_q;
    end
  end

endmodule
