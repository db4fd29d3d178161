// Data of each DMA read client returned in request order, against a memory whose beats
// carry their own address.
module sfec_dma_read_formal
  import sfec_pkg::*;
#(
    parameter int unsigned NumClients         = 2,
    parameter int unsigned NumSlots           = 4,
    parameter int unsigned Floors[NumClients] = '{1, 1},
    parameter int unsigned Caps  [NumClients] = '{3, 3}
) (
    input logic        clk,
`ifdef FORMAL
    input logic        formal_step,
`endif
    input logic        rst_n,
    input logic [63:0] free,
    input logic [31:0] choice
);

  localparam int unsigned TagWidth = 5;  // low address bits carried in the data
  localparam int unsigned SeqWidth = 3;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WaitLimit = 5;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // DESIGN
  logic       [NumClients-1:0]                    req_valid;
  logic       [NumClients-1:0]                    req_ready;
  beat_addr_t [NumClients-1:0]                    req_addr;
  logic       [NumClients-1:0][BurstLenWidth-1:0] req_len;
  logic       [NumClients-1:0]                    rsp_valid;
  logic       [NumClients-1:0]                    rsp_ready;
  beat_t      [NumClients-1:0]                    rsp_data;
  logic       [NumClients-1:0]                    rsp_last;
  logic       [NumClients-1:0]                    rsp_error;
  logic                                           ar_valid;
  logic                                           ar_ready;
  logic       [AxiIdWidth-1:0]                    ar_id;
  addr_t                                          ar_addr;
  logic       [           7:0]                    ar_len;
  logic                                           r_valid;
  logic                                           r_ready;
  logic       [AxiIdWidth-1:0]                    r_id;
  beat_t                                          r_data;
  logic       [           1:0]                    r_resp;

  sfec_dma_read #(
      .NumClients(NumClients),
      .NumSlots  (NumSlots),
      .SlotFloor (Floors),
      .SlotCap   (Caps)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr (req_addr),
      .req_len  (req_len),
      .rsp_valid(rsp_valid),
      .rsp_ready(rsp_ready),
      .rsp_data (rsp_data),
      .rsp_last (rsp_last),
      .rsp_error(rsp_error),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_id    (ar_id),
      .ar_addr  (ar_addr),
      .ar_len   (ar_len),
      .r_valid  (r_valid),
      .r_ready  (r_ready),
      .r_id     (r_id),
      .r_data   (r_data),
      .r_resp   (r_resp)
  );

  // Beats answered with an error are those whose low address bits match a chosen value
  function automatic logic faulty(tag_t tag);
    return choice[10] && tag[1:0] == choice[9:8];
  endfunction

  // MEMORY
  // One queue of accepted bursts per ID. Each cycle may return one beat of any ID's
  // oldest burst, so beats of different IDs interleave.
  tag_t       queue_addr_q [NumClients] [QueueDepth];
  logic [1:0] queue_len_q  [NumClients] [QueueDepth];
  logic [1:0] queue_head_q [NumClients];
  logic [2:0] queue_count_q[NumClients];
  logic [1:0] beat_q       [NumClients];
  logic       r_pick;
  tag_t       r_tag;
  logic       r_end;

  assign ar_ready = free[0];
  assign r_pick   = free[1];
  assign r_valid  = rst_n && free[2] && queue_count_q[r_pick] != '0;
  assign r_id     = AxiIdWidth'(r_pick);
  assign r_tag    = queue_addr_q[r_pick][queue_head_q[r_pick]] + tag_t'(beat_q[r_pick]);
  assign r_end    = beat_q[r_pick] == queue_len_q[r_pick][queue_head_q[r_pick]];
  assign r_resp   = faulty(r_tag) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign r_data   = DataWidth'(r_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClients; c++) begin
        queue_head_q[c]  <= '0;
        queue_count_q[c] <= '0;
        beat_q[c]        <= '0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (ar_valid && ar_ready && ar_id == AxiIdWidth'(c)) begin
          queue_addr_q[c][2'(queue_head_q[c]+2'(queue_count_q[c]))] <= tag_t'(ar_addr >> 6);
          queue_len_q[c][2'(queue_head_q[c]+2'(queue_count_q[c]))]  <= 2'(ar_len);
        end
        queue_count_q[c] <= queue_count_q[c]
            + 3'(ar_valid && ar_ready && ar_id == AxiIdWidth'(c))
            - 3'(r_valid && r_ready && r_end && r_pick == 1'(c));
        if (r_valid && r_ready && r_pick == 1'(c)) begin
          beat_q[c] <= r_end ? '0 : beat_q[c] + 1'b1;
          if (r_end) queue_head_q[c] <= queue_head_q[c] + 1'b1;
        end
      end
    end
  end

  // CLIENTS
  // A request holds until taken. Its address carries the request number and the client,
  // and its length of one or two beats follows from both.
  function automatic logic long_burst(seq_t number, int client);
    return number[0] ^ number[1] ^ 1'(client) ^ choice[0];
  endfunction

  logic start_q = 1'b1;
  logic [31:0] choice_q;

  always_ff @(posedge clk) begin
    start_q  <= 1'b0;
    choice_q <= choice;
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && !start_q) cover (u_dut.free_count_q == '0 && r_valid);
  end

  // CLOCK
  // The slot buffer registers its inputs on the falling edge, so the model has both
  // edges. Each formal step is a half cycle, and the inputs change only at a rising edge.
  // The registers below run on formal_step, which the script binds to the global clock.
  logic        clk_last_q;
  logic        rst_n_last_q;
  logic [63:0] free_last_q;
  logic [31:0] choice_last_q;

  always_ff @(posedge formal_step) begin
    clk_last_q    <= clk;
    rst_n_last_q  <= rst_n;
    free_last_q   <= free;
    choice_last_q <= choice;
  end

  always_comb begin
    assume (clk != clk_last_q);
    if (!clk) begin
      assume (rst_n == rst_n_last_q);
      assume (free == free_last_q);
      assume (choice == choice_last_q);
    end
  end
`endif

  always_comb begin
    if (start_q) assume (!rst_n);
    if (!start_q && rst_n) assume (choice == choice_q);
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    seq_t req_seq_q;
    logic req_valid_q;
    seq_t rsp_seq_q;
    logic rsp_beat_q;
    logic pop;
    tag_t expected_tag;
    logic expected_error;
    logic expected_last;

    assign req_valid[c] = req_valid_q;
    assign req_addr[c]  = beat_addr_t'({req_seq_q, 1'(c), 1'b0});
    assign req_len[c]   = BurstLenWidth'(long_burst(req_seq_q, c));
    assign rsp_ready[c] = free[8+c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_valid_q <= 1'b0;
        req_seq_q   <= '0;
      end else begin
        if (!req_valid_q || req_ready[c]) req_valid_q <= free[4+c];
        req_seq_q <= req_seq_q + seq_t'(req_valid[c] && req_ready[c]);
      end
    end

    // SCOREBOARD
    // Every returned beat must be the next beat of the oldest request not yet returned
    assign pop            = rsp_valid[c] && rsp_ready[c];
    assign expected_tag   = {rsp_seq_q, 1'(c), rsp_beat_q};
    assign expected_error = faulty(expected_tag);
    assign expected_last  = rsp_beat_q == long_burst(rsp_seq_q, c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_seq_q  <= '0;
        rsp_beat_q <= 1'b0;
      end else if (pop) begin
        rsp_beat_q <= !rsp_last[c] && !rsp_beat_q;
        rsp_seq_q  <= rsp_seq_q + seq_t'(rsp_last[c]);
      end
    end

    // PROGRESS
    // Beats taken from R wait for the client in the slot buffer. While the client is
    // ready, one of them reaches it within WaitLimit cycles.
    logic [5:0] held_q;
    logic [2:0] wait_q;
    logic       r_here;

    assign r_here = r_valid && r_ready && r_id == AxiIdWidth'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q <= '0;
        wait_q <= '0;
      end else begin
        held_q <= held_q + 6'(r_here) - 6'(pop);
        if (pop || held_q == '0 || !rsp_ready[c]) begin
          wait_q <= '0;
        end else if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
      end
    end

    // PROPERTIES
    always_ff @(posedge clk) begin
      if (rst_n && !start_q) begin
        assert (32'(wait_q) < WaitLimit);
        assert (!pop || req_seq_q != rsp_seq_q);
        assert (!pop || (rsp_data[c][TagWidth-1:0] == (expected_error ? '0 : expected_tag)
            && rsp_error[c] == expected_error && rsp_last[c] == expected_last));
        cover (pop && rsp_last[c] && rsp_seq_q == 3'd1);
        cover (pop && rsp_error[c] && wait_q != '0);
      end
    end

`ifdef FORMAL_REACH
    // ORDER ENTRY REUSE
    // Burst NumSlots of a client takes its first order entry again. This assertion fails
    // once a beat of that burst is delivered, and the reach task expects it to fail.
    always_ff @(posedge clk) begin
      if (rst_n && !start_q) begin
        reuse_delivered : assert (!(pop && rsp_seq_q == seq_t'(NumSlots)));
      end
    end
`endif

`ifndef FORMAL
    a_no_extra_burst :
    assert property (@(posedge clk) disable iff (!rst_n) pop |-> req_seq_q != rsp_seq_q)
    else $error("client %0d given a burst it did not request", c);

    a_beat_reaches_client :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q) < WaitLimit)
    else $error("client %0d ready but no buffered beat delivered", c);

    a_in_request_order :
    assert property (@(posedge clk) disable iff (!rst_n) pop |->
        rsp_data[c][TagWidth-1:0] == (expected_error ? '0 : expected_tag)
        && rsp_error[c] == expected_error && rsp_last[c] == expected_last)
    else $error("client %0d beat out of request order", c);
`endif
  end

endmodule
