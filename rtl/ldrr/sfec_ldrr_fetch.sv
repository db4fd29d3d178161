// Burst issue for the channel LLRs of each code block, and the returned beats.
module sfec_ldrr_fetch
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
#(
    parameter int unsigned BufferBeats = 128,
    parameter int unsigned TagDepth = 16,
    localparam int unsigned CreditWidth = $clog2(BufferBeats + 1)
) (
    input logic clk,
    input logic rst_n,

    sfec_cb_if.sink       cb,
    sfec_dma_rd_if.client llr_rd,
    sfec_evt_if.source    evt,

    output logic      job_valid,
    input  logic      job_ready,
    output ldrr_job_t job,

    output logic         record_valid,
    input  logic         record_ready,
    output ldrr_record_t record,

    output logic       beat_valid,
    output ldrr_beat_t beat,
    input  logic       beat_release
);

  // STATE
  logic                            active_q;
  job_tag_t                        burst_job_q;
  logic       [       NumJobs-1:0] read_error_q;
  logic       [   CreditWidth-1:0] reserved_q;
  logic                            request_valid_q;
  beat_addr_t                      request_addr_q;
  logic       [ BurstLenWidth-1:0] request_len_q;
  logic                            beat_valid_q;
  ldrr_beat_t                      beat_q;
  logic                            event_valid_q;
  job_tag_t                        event_job_q;

  // COMMAND INTAKE
  logic                            accept;
  logic                            nodata;
  logic       [BeatCountWidth-1:0] block_beats;
  beat_addr_t                      last_beat;
  logic                            split_in_ready;

  assign last_beat = beat_addr_t'((cb.cmd.llr_addr + addr_t'(cb.cmd.e) - 1'b1) >> BeatBytesLog2);
  assign block_beats = BeatCountWidth'(last_beat - cb.cmd.llr_addr[AddrWidth-1:BeatBytesLog2]) +
                       1'b1;
  assign nodata = cb.cmd.skip || (read_error_q[cb.cmd.job] && !cb.cmd.first);

  assign cb.ready = active_q && job_ready && split_in_ready;
  assign accept = cb.valid && cb.ready;

  assign job_valid = cb.valid && active_q && split_in_ready;
  assign job.cmd = cb.cmd;
  assign job.nodata = nodata;
  assign job.beats = block_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_job_q <= '0;
    end else if (accept) begin
      burst_job_q <= cb.cmd.job;
    end
  end

  // BURSTS
  // Blocks end by beat count, and the tag queue bounds the outstanding bursts by itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  split_last;
  logic       [$clog2(TagDepth + 1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                  split_valid;
  logic                                  split_ready;
  beat_addr_t                            split_addr;
  logic       [       BurstLenWidth-1:0] split_len;
  logic                                  skip_burst;
  logic                                  credit_ok;
  logic                                  tag_in_ready;
  logic                                  load;
  logic                                  request_free;

  sfec_burst_split u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && !nodata),
      .in_ready (split_in_ready),
      .in_addr  (cb.cmd.llr_addr[AddrWidth-1:BeatBytesLog2]),
      .in_beats (block_beats),
      .out_valid(split_valid),
      .out_ready(split_ready),
      .out_addr (split_addr),
      .out_len  (split_len),
      .out_last (split_last)
  );

  // The skip decision is taken when a burst is loaded, so a request already offered stays
  // valid until the DMA takes it.
  assign skip_burst = read_error_q[burst_job_q];
  assign credit_ok = (CreditWidth + 1)'(reserved_q) + (CreditWidth + 1)'(split_len) + 1'b1 <=
                     (CreditWidth + 1)'(BufferBeats);
  assign request_free = !request_valid_q || llr_rd.req_ready;
  assign split_ready = record_ready && (skip_burst || (request_free && credit_ok && tag_in_ready));
  assign load = split_valid && split_ready;

  assign record_valid = split_valid && split_ready;
  assign record.skipped = skip_burst;
  assign record.len = split_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (load && !skip_burst) begin
      request_valid_q <= 1'b1;
    end else if (llr_rd.req_ready) begin
      request_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load && !skip_burst) begin
      request_addr_q <= split_addr;
      request_len_q  <= split_len;
    end
  end

  assign llr_rd.req_valid = request_valid_q;
  assign llr_rd.req_addr  = request_addr_q;
  assign llr_rd.req_len   = request_len_q;

  // CREDITS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q
          + ((load && !skip_burst) ? CreditWidth'(split_len) + 1'b1 : '0)
          - CreditWidth'(beat_release);
    end
  end

  // BURST TAGS
  logic     tag_valid;
  job_tag_t tag_job;
  logic     response;

  assign response = llr_rd.rsp_valid && llr_rd.rsp_ready;

  sfec_fifo #(
      .Width(JobTagWidth),
      .Depth(TagDepth)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load && !skip_burst),
      .in_ready (tag_in_ready),
      .in_data  (burst_job_q),
      .out_valid(tag_valid),
      .out_ready(response && llr_rd.rsp_last),
      .out_data (tag_job),
      .count    (tag_count)
  );

  // RESPONSES
  assign llr_rd.rsp_ready = active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= response;
    end
  end

  always_ff @(posedge clk) begin
    if (response) begin
      beat_q.error <= llr_rd.rsp_error;
      for (int unsigned byte_index = 0; byte_index < BeatBytes; byte_index++) begin
        beat_q.data[byte_index] <= llr_rd.rsp_error ? '0 :
            clamp_llr(llr_rd.rsp_data[byte_index*ChannelLlrWidth+:ChannelLlrWidth]);
      end
    end
  end

  assign beat_valid = beat_valid_q;
  assign beat = beat_q;

  // READ ERRORS
  logic new_error;

  assign new_error = response && llr_rd.rsp_error && tag_valid && !read_error_q[tag_job];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_error_q <= '0;
    end else begin
      if (accept && cb.cmd.first) begin
        read_error_q[cb.cmd.job] <= 1'b0;
      end
      if (new_error) begin
        read_error_q[tag_job] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= new_error;
    end
  end

  always_ff @(posedge clk) begin
    if (new_error) begin
      event_job_q <= tag_job;
    end
  end

  assign evt.valid = event_valid_q;
  assign evt.job   = event_job_q;
  assign evt.code  = EVT_LLR_READ_ERROR;

endmodule
