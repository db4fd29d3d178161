// DMA read engine with slot quotas, a shared slot buffer and in-order return per client.
module sfec_dma_read
  import sfec_pkg::*;
#(
    parameter int unsigned NumClients = NumReadClients,
    parameter int unsigned NumSlots = 32,
    parameter int unsigned SlotFloor[NumClients] = '{2, 2, 2, 1, 1},
    parameter int unsigned SlotCap[NumClients] = '{4, 20, 16, 12, 8}
) (
    input logic clk,
    input logic rst_n,

    input  logic       [NumClients-1:0]                    req_valid,
    output logic       [NumClients-1:0]                    req_ready,
    input  beat_addr_t [NumClients-1:0]                    req_addr,
    input  logic       [NumClients-1:0][BurstLenWidth-1:0] req_len,
    output logic       [NumClients-1:0]                    rsp_valid,
    input  logic       [NumClients-1:0]                    rsp_ready,
    output beat_t      [NumClients-1:0]                    rsp_data,
    output logic       [NumClients-1:0]                    rsp_last,
    output logic       [NumClients-1:0]                    rsp_error,

    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic  [AxiIdWidth-1:0] ar_id,
    output addr_t                  ar_addr,
    output logic  [           7:0] ar_len,
    input  logic                   r_valid,
    output logic                   r_ready,
    input  logic  [AxiIdWidth-1:0] r_id,
    input  beat_t                  r_data,
    input  logic  [           1:0] r_resp
);

  localparam int unsigned ClientWidth = $clog2(NumClients);
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);
  localparam int unsigned BufferDepth = NumSlots * MaxBurstBeats;
  localparam int unsigned BufferGroupBits = 64;  // one column of macros
  localparam int unsigned BufferGroups = DataWidth / BufferGroupBits;
  localparam int unsigned BufferAddrWidth = SlotWidth + BurstLenWidth;
  localparam int unsigned PendingWidth = BufferAddrWidth + 1;
  localparam int unsigned ArWidth = AxiIdWidth + BeatAddrWidth + BurstLenWidth;
  localparam int unsigned RspWidth = DataWidth + 2;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BurstLenWidth-1:0] beat_index_t;
  typedef logic [BufferAddrWidth-1:0] buffer_addr_t;
  typedef logic [PendingWidth-1:0] pending_t;

  // RESET GATING
  // Every ready and valid toward AXI is forced low while rst_n is low, even in the first
  // reset cycle. Those toward the clients are not, as the flops behind them clear then.
  assign r_ready = rst_n;

  // SLOT QUOTAS
  // A client may take a slot only if the free slots still cover every other client's
  // unused floor afterwards, so a client below its floor always finds a slot.
  logic   [  NumSlots-1:0] slot_free_q;
  count_t                  free_count_q;
  count_t                  held_q       [NumClients];
  count_t                  deficit      [NumClients];
  count_t                  deficit_sum;
  logic   [NumClients-1:0] quota_ok;

  always_comb begin
    deficit_sum = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      deficit[c]  = (held_q[c] < count_t'(SlotFloor[c])) ? count_t'(SlotFloor[c]) - held_q[c] : '0;
      deficit_sum = deficit_sum + deficit[c];
    end
    for (int unsigned c = 0; c < NumClients; c++) begin
      quota_ok[c] = (held_q[c] < count_t'(SlotCap[c]))
          && (free_count_q + count_t'(deficit[c] != '0) > deficit_sum);
    end
  end

  // ISSUE ARBITRATION
  logic                     ar_in_ready;
  logic    [NumClients-1:0] issue_request;
  logic    [NumClients-1:0] issue_grant;
  logic                     issue_fire;
  client_t                  issue_client;
  slot_t                    issue_slot;

  assign issue_request = req_valid & quota_ok & {NumClients{ar_in_ready}};
  assign issue_fire    = issue_grant != '0;
  assign req_ready     = issue_grant;

  sfec_dma_arbiter #(
      .Width(NumClients)
  ) u_issue_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(issue_request),
      .advance(issue_fire),
      .grant  (issue_grant)
  );

  always_comb begin
    issue_client = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (issue_grant[c]) issue_client = client_t'(c);
    end
  end

  // Lowest free slot
  always_comb begin
    issue_slot = '0;
    for (int s = int'(NumSlots) - 1; s >= 0; s--) begin
      if (slot_free_q[s]) issue_slot = slot_t'(s);
    end
  end

  // AR QUEUE
  logic        [ArWidth-1:0] ar_in_data;
  logic        [ArWidth-1:0] ar_out_data;
  logic                      ar_queue_valid;
  beat_addr_t                ar_beat_addr;
  beat_index_t               ar_beat_len;

  assign ar_in_data = {AxiIdWidth'(issue_client), req_addr[issue_client], req_len[issue_client]};

  sfec_skid #(
      .Width(ArWidth)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_fire),
      .in_ready (ar_in_ready),
      .in_data  (ar_in_data),
      .out_valid(ar_queue_valid),
      .out_ready(ar_ready),
      .out_data (ar_out_data)
  );

  assign ar_valid = ar_queue_valid && rst_n;
  assign {ar_id, ar_beat_addr, ar_beat_len} = ar_out_data;
  assign ar_addr = {ar_beat_addr, BeatBytesLog2'(0)};
  assign ar_len = 8'(ar_beat_len);

  // SLOT ORDER PER CLIENT
  // Each client keeps its slots in request order. The fill pointer follows the R beats
  // of the client's ID and the return pointer follows delivery.
  slot_t       order_q     [NumClients] [NumSlots];
  beat_index_t slot_len_q  [  NumSlots];
  slot_t       alloc_ptr_q [NumClients];
  slot_t       fill_ptr_q  [NumClients];
  slot_t       return_ptr_q[NumClients];

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (issue_grant[c]) order_q[c][alloc_ptr_q[c]] <= issue_slot;
    end
    if (issue_fire) slot_len_q[issue_slot] <= req_len[issue_client];
  end

  // R CAPTURE
  logic                   r_valid_q;
  logic  [AxiIdWidth-1:0] r_id_q;
  beat_t                  r_data_q;
  logic                   r_error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_valid && r_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_ready) begin
      r_id_q    <= r_id;
      r_data_q  <= r_data;
      r_error_q <= (r_resp == AXI_RESP_SLVERR) || (r_resp == AXI_RESP_DECERR);
    end
  end

  // SLOT FILL
  logic         fill_fire;
  client_t      fill_client;
  slot_t        fill_slot;
  beat_index_t  fill_beat;
  logic         fill_last;
  beat_index_t  fill_beat_q [NumClients];
  buffer_addr_t fill_addr;
  beat_t        fill_data;

  assign fill_fire   = r_valid_q && (r_id_q < AxiIdWidth'(NumClients));
  assign fill_client = client_t'(r_id_q);
  assign fill_slot   = order_q[fill_client][fill_ptr_q[fill_client]];
  assign fill_beat   = fill_beat_q[fill_client];
  assign fill_last   = fill_beat == slot_len_q[fill_slot];
  assign fill_addr   = {fill_slot, fill_beat};
  assign fill_data   = r_error_q ? '0 : r_data_q;

  // RETURN ARBITRATION
  // A client may have two beats buffered or in the buffer read, counting the one it
  // takes this cycle, so its output never overflows and runs at one beat a cycle.
  // The buffer address has half a cycle to reach the falling-edge registers, so the
  // client ready enters the request last and each client's next address is formed
  // ahead of the grant.
  logic         [NumClients-1:0]      rsp_spare_free;
  logic         [NumClients-1:0]      in_flight;
  logic         [NumClients-1:0]      request_room;
  logic         [NumClients-1:0]      request_on_pop;
  logic         [NumClients-1:0]      return_request;
  logic         [NumClients-1:0]      return_grant;
  logic                               return_fire;
  client_t                            return_client;
  slot_t                              return_slot;
  beat_index_t                        return_beat;
  logic                               return_last;
  beat_index_t                        return_beat_q  [NumClients];
  pending_t                           pending_q      [NumClients];
  buffer_addr_t                       head_addr      [NumClients];
  buffer_addr_t                       return_addr;

  logic         [NumClients-1:0][1:0] rsp_held;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      rsp_held[c] = 2'(rsp_valid[c]) + 2'(!rsp_spare_free[c]) + 2'(in_flight[c]);
      request_room[c] = (pending_q[c] != '0) && (rsp_held[c] <= 2'd1);
      request_on_pop[c] = (pending_q[c] != '0) && (rsp_held[c] == 2'd2) && rsp_valid[c];
      return_request[c] = request_room[c] || (request_on_pop[c] && rsp_ready[c]);
      head_addr[c] = {order_q[c][return_ptr_q[c]], return_beat_q[c]};
    end
  end

  sfec_dma_arbiter #(
      .Width(NumClients)
  ) u_return_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(return_request),
      .advance(return_fire),
      .grant  (return_grant)
  );

  always_comb begin
    return_client = '0;
    return_addr   = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (return_grant[c]) return_client = client_t'(c);
      return_addr = return_addr | (head_addr[c] & {BufferAddrWidth{return_grant[c]}});
    end
  end

  assign return_fire = return_grant != '0;
  assign {return_slot, return_beat} = return_addr;
  assign return_last = return_beat == slot_len_q[return_slot];

  // CLIENT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free_q  <= '1;
      free_count_q <= count_t'(NumSlots);
      for (int unsigned c = 0; c < NumClients; c++) begin
        held_q[c]        <= '0;
        alloc_ptr_q[c]   <= '0;
        fill_ptr_q[c]    <= '0;
        fill_beat_q[c]   <= '0;
        return_ptr_q[c]  <= '0;
        return_beat_q[c] <= '0;
        pending_q[c]     <= '0;
      end
    end else begin
      if (issue_fire) slot_free_q[issue_slot] <= 1'b0;
      if (return_fire && return_last) slot_free_q[return_slot] <= 1'b1;
      free_count_q <= free_count_q - count_t'(issue_fire) + count_t'(return_fire && return_last);

      for (int unsigned c = 0; c < NumClients; c++) begin
        if (issue_fire && issue_client == client_t'(c)) begin
          alloc_ptr_q[c] <= alloc_ptr_q[c] + 1'b1;
        end
        held_q[c] <= held_q[c] + count_t'(issue_fire && issue_client == client_t'(c))
            - count_t'(return_fire && return_last && return_client == client_t'(c));

        if (fill_fire && fill_client == client_t'(c)) begin
          fill_beat_q[c] <= fill_last ? '0 : fill_beat + 1'b1;
          if (fill_last) fill_ptr_q[c] <= fill_ptr_q[c] + 1'b1;
        end

        if (return_fire && return_client == client_t'(c)) begin
          return_beat_q[c] <= return_last ? '0 : return_beat + 1'b1;
          if (return_last) return_ptr_q[c] <= return_ptr_q[c] + 1'b1;
        end

        pending_q[c] <= pending_q[c] + pending_t'(fill_fire && fill_client == client_t'(c))
            - pending_t'(return_fire && return_client == client_t'(c));
      end
    end
  end

  // SLOT BUFFER
  // Errored beats are stored as zero, with their flag kept beside the buffer.
  beat_t                          buffer_rdata;
  logic         [BufferDepth-1:0] beat_error_q;
  logic                           read_valid_q;
  client_t                        read_client_q;
  logic                           read_last_q;
  buffer_addr_t                   read_addr_q;
  logic                           read_error;

  // One group per column of tiles, each with its own input registers, so no flop drives
  // more than four macro pins.
  for (genvar group = 0; group < BufferGroups; group++) begin : g_buffer
    sfec_ram_1r1w_group #(
        .Width(BufferGroupBits),
        .Depth(BufferDepth)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (fill_fire),
        .write_address(fill_addr),
        .write_data   (fill_data[group*BufferGroupBits+:BufferGroupBits]),
        .read_enable  (return_fire),
        .read_address (return_addr),
        .read_data    (buffer_rdata[group*BufferGroupBits+:BufferGroupBits])
    );
  end

  always_ff @(posedge clk) begin
    if (fill_fire) beat_error_q[fill_addr] <= r_error_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= return_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (return_fire) begin
      read_client_q <= return_client;
      read_last_q   <= return_last;
      read_addr_q   <= return_addr;
    end
  end

  // The flag is looked up from the registered address, off the arbitration path. A slot
  // freed by this read cannot be refilled before the next cycle.
  assign read_error = beat_error_q[read_addr_q];

  // CLIENT OUTPUTS
  for (genvar c = 0; c < NumClients; c++) begin : g_output
    logic                push;
    logic                queue_valid;
    logic [RspWidth-1:0] out_data;

    assign push = read_valid_q && read_client_q == client_t'(c);
    assign in_flight[c] = push;

    sfec_skid #(
        .Width(RspWidth)
    ) u_rsp_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (rsp_spare_free[c]),
        .in_data  ({buffer_rdata, read_last_q, read_error}),
        .out_valid(queue_valid),
        .out_ready(rsp_ready[c]),
        .out_data (out_data)
    );

    assign rsp_valid[c] = queue_valid;
    assign {rsp_data[c], rsp_last[c], rsp_error[c]} = out_data;
  end

endmodule
