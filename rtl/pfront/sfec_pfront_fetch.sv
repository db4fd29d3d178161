// Reads the LLR bytes of one segment into the beat store, clamped to six bits.
module sfec_pfront_fetch
  import sfec_pkg::*;
  import sfec_polar_pkg::*;
  import sfec_pfront_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  addr_t                addr,       // first LLR byte of the segment
    input  polar_e_t             bytes,      // E_r, at least one
    output logic                 done,       // level, every beat is stored
    output logic                 error,      // valid with done
           sfec_dma_rd_if.client llr_rd,
    // STORE READ
    input  logic                 read,
    input  store_addr_t          read_addr,
    output store_word_t          read_data
);

  localparam int unsigned BeatCountWidth = 20;

  // RUN
  beat_addr_t  first_beat;
  beat_addr_t  last_beat;
  store_addr_t run_beats;
  store_addr_t expected_q;
  store_addr_t received_q;
  logic        active_q;
  logic        error_q;

  assign first_beat = addr[AddrWidth-1:BeatBytesLog2];
  assign last_beat  = beat_addr_t'((addr + addr_t'(bytes) - 1'b1) >> BeatBytesLog2);
  assign run_beats  = StoreAddrWidth'(last_beat - first_beat) + 1'b1;

  // BURSTS
  // The store holds the whole segment, so every burst has room when it is requested.
  // A run starts only after the previous one is stored, so the split is always free
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           split_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           split_valid;
  logic                           split_ready;
  beat_addr_t                     split_addr;
  logic       [BurstLenWidth-1:0] split_len;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           split_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           request_valid_q;
  beat_addr_t                     request_addr_q;
  logic       [BurstLenWidth-1:0] request_len_q;

  sfec_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (split_in_ready),
      .in_addr  (first_beat),
      .in_beats (BeatCountWidth'(run_beats)),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_addr (split_addr),
      .out_len  (split_len),
      .out_last (split_last)
  );

  assign split_ready = !request_valid_q || llr_rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (split_valid && split_ready) begin
      request_valid_q <= 1'b1;
    end else if (llr_rd.req_ready) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (split_valid && split_ready) begin
      request_addr_q <= split_addr;
      request_len_q  <= split_len;
    end
  end

  assign llr_rd.req_valid = request_valid_q;
  assign llr_rd.req_addr  = request_addr_q;
  assign llr_rd.req_len   = request_len_q;

  // RESPONSES
  // An errored beat arrives as zeros and is stored as zeros.
  logic        response;
  store_word_t response_word;

  assign llr_rd.rsp_ready = 1'b1;
  assign response = llr_rd.rsp_valid && llr_rd.rsp_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < StoreLanes; lane++) begin
      response_word[lane] = clamp_channel(llr_rd.rsp_data[lane*ChannelLlrWidth+:ChannelLlrWidth]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (response && (received_q + 1'b1 == expected_q)) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      expected_q <= run_beats;
      received_q <= '0;
      error_q    <= 1'b0;
    end else if (response) begin
      received_q <= received_q + 1'b1;
      error_q    <= error_q || llr_rd.rsp_error;
    end
  end

  assign done  = !active_q;
  assign error = error_q;

  // STORE
  // Only an E_r above 32,704 from a late byte offset reaches beat 512, which is held in flops
  // so that the RAM keeps a depth of 512 words.
  localparam int unsigned RamBeats = StoreBeats - 1;
  localparam int unsigned RamAddrWidth = $clog2(RamBeats);

  logic        [$bits(store_word_t)-1:0] ram_data;
  store_word_t                           spill_q;
  logic                                  spill_write;
  logic                                  spill_read_q;

  assign spill_write = response && (received_q == StoreAddrWidth'(RamBeats));

  sfec_ram_1p_group #(
      .Width($bits(store_word_t)),
      .Depth(RamBeats)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      ((response && !spill_write) || read),
      .write_enable(response && !spill_write),
      .address     (response ? received_q[RamAddrWidth-1:0] : read_addr[RamAddrWidth-1:0]),
      .write_data  ($bits(store_word_t)'(response_word)),
      .read_data   (ram_data)
  );

  always_ff @(posedge clk) begin
    if (spill_write) spill_q <= response_word;
  end

  always_ff @(posedge clk) begin
    if (read) spill_read_q <= (read_addr == StoreAddrWidth'(RamBeats));
  end

  assign read_data = spill_read_q ? spill_q : store_word_t'(ram_data);

endmodule
