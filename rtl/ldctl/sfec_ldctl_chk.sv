// Handshake, bank ownership and iteration rules of the LDPC controller, bound into sfec_ldctl.
module sfec_ldctl_chk
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    localparam int unsigned HdPayloadWidth = 67 + JobTagWidth + CbIndexWidth + IterWidth
) (
    input logic                                              clk,
    input logic                                              rst_n,
    // LLR STREAM
    input logic                                              llr_valid,
    input logic                                              llr_ready,
    input logic                                              llr_sop,
    input logic                                              llr_eop,
    input logic        [ColumnWidth-1:0]                     llr_column,
    input logic        [ GroupWidth-1:0]                     llr_group,
    // HARD DECISIONS
    input logic        [ NumEngines-1:0]                     hd_valid,
    input logic        [ NumEngines-1:0]                     hd_ready,
    input logic        [ NumEngines-1:0][HdPayloadWidth-1:0] hd_payload,
    input logic        [ NumEngines-1:0][     IterWidth-1:0] hd_iterations,
    input logic        [ NumEngines-1:0]                     hd_eop,
    // BANK OWNERSHIP
    input bank_state_e [ NumEngines-1:0][      NumBanks-1:0] bank_state,
    input logic        [ NumEngines-1:0]                     load_valid,
    input logic                                              load_bank,
    input logic        [ NumEngines-1:0]                     block_take,
    input logic        [ NumEngines-1:0]                     block_bank,
    input logic        [ NumEngines-1:0]                     engine_busy,
    input logic        [ NumEngines-1:0]                     decode_bank,
    input logic        [ NumEngines-1:0]                     release_valid,
    input logic        [ NumEngines-1:0]                     release_bank,
    // ITERATIONS
    input logic        [ NumEngines-1:0]                     commit,
    input logic        [ NumEngines-1:0][     IterWidth-1:0] result_iterations,
    input logic        [ NumEngines-1:0][     IterWidth-1:0] max_iter,
    // READ-OUT
    input logic        [ NumEngines-1:0]                     readout_start,
    input logic        [ NumEngines-1:0]                     power_busy,
    // OUTPUT BUFFER
    input logic        [ NumEngines-1:0]                     readout_issue,
    input logic        [ NumEngines-1:0]                     out_room,
    input logic        [ NumEngines-1:0]                     crc_done,
    input logic        [ NumEngines-1:0]                     discard,
    input logic        [ NumEngines-1:0]                     column_valid,
    input logic        [ NumEngines-1:0][               3:0] claim_quarters,
    input logic        [ NumEngines-1:0][               3:0] occupied,
    input logic        [ NumEngines-1:0][               3:0] held_quarters,
    input logic        [ NumEngines-1:0]                     stream_active,
    input logic        [ NumEngines-1:0][               3:0] stream_quarters,
    input logic        [ NumEngines-1:0]                     queue_push,
    input logic        [ NumEngines-1:0]                     queue_ready,
    input logic        [ NumEngines-1:0][               2:0] queue_count,
    input logic        [ NumEngines-1:0]                     selecting,
    input logic        [ NumEngines-1:0][   MaxSegments-1:0] candidates,
    input logic        [ NumEngines-1:0][   MaxSegments-1:0] segment_room,
    input logic        [ NumEngines-1:0][  SegmentWidth-1:0] readout_segment,
    // WRITE BYPASS
    input logic        [ NumEngines-1:0]                     rd_valid,
    input logic        [ NumEngines-1:0]                     rd_bypass,
    input logic        [ NumEngines-1:0][   BypassWidth-1:0] rd_source,
    input logic        [ NumEngines-1:0]                     wr_valid,
    input logic        [ NumEngines-1:0][   MaxSegments-1:0] wr_segments,
    input logic        [ NumEngines-1:0][   MaxSegments-1:0] active
);

  // LOWEST FREE CANDIDATE
  logic [NumEngines-1:0][MaxSegments-1:0] lowest_free;

  always_comb begin
    lowest_free = '0;
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      for (int segment = MaxSegments - 1; segment >= 0; segment--) begin
        if (candidates[engine][segment] && segment_room[engine][segment]) begin
          lowest_free[engine] = '0;
          lowest_free[engine][segment] = 1'b1;
        end
      end
    end
  end

  // WRITE SEGMENTS OF THE BYPASS WINDOW
  logic [NumEngines-1:0][BypassDepth-1:0][MaxSegments-1:0] window_segments;

  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < NumEngines; engine++) begin
      window_segments[engine][0] <= wr_valid[engine] ? wr_segments[engine] : '0;
      for (int unsigned age = 1; age < BypassDepth; age++) begin
        window_segments[engine][age] <= window_segments[engine][age-1];
      end
    end
  end

  // STREAM HANDSHAKES
  sfec_chk_handshake #(
      .Width(2 + ColumnWidth + GroupWidth)
  ) u_llr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (llr_valid),
      .ready  (llr_ready),
      .payload({llr_sop, llr_eop, llr_column, llr_group})
  );

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    sfec_chk_handshake #(
        .Width(HdPayloadWidth)
    ) u_hd_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (hd_valid[engine]),
        .ready  (hd_ready[engine]),
        .payload(hd_payload[engine])
    );

    // BANK OWNERSHIP
    // A load beat reaches the bank a cycle after its transfer, when the last one may already
    // see the bank full.
    a_load_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_valid[engine] |-> (bank_state[engine][load_bank] == BANK_LOADING) ||
        (bank_state[engine][load_bank] == BANK_FULL))
    else $error("load beat into a bank the load path does not own");

    a_take_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        block_take[engine] |-> bank_state[engine][block_bank[engine]] == BANK_FULL)
    else $error("engine took a bank that is not full");

    a_decode_owned :
    assert property (@(posedge clk) disable iff (!rst_n) engine_busy[engine] && !$past(
        block_take[engine]
    ) |-> bank_state[engine][decode_bank[engine]] == BANK_DECODING)
    else $error("engine decodes a bank it does not own");

    a_release_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[engine] |-> bank_state[engine][release_bank[engine]] == BANK_DECODING)
    else $error("engine released a bank it does not own");

    a_one_decoding :
    assert property (@(posedge clk) disable iff (!rst_n)
        !((bank_state[engine][0] == BANK_DECODING) && (bank_state[engine][1] == BANK_DECODING)))
    else $error("both banks of an engine are decoding");

    // ITERATIONS
    a_iterations_in_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit[engine] |-> (result_iterations[engine] != '0) &&
        (result_iterations[engine] <= max_iter[engine]) &&
        (max_iter[engine] <= IterWidth'(MaxIterations)))
    else $error("iteration count outside the block's limit");

    // The CRC unit's power of x is ready long before the first read-out can start.
    a_power_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        readout_start[engine] |-> !power_busy[engine])
    else $error("read-out started before the CRC set-up finished");

    // SCHEDULER AND OUTPUT BUFFER
    a_readout_after_room :
    assert property (@(posedge clk) disable iff (!rst_n) readout_issue[engine] && !$past(
        readout_issue[engine]
    ) |-> $past(
        out_room[engine]
    ))
    else $error("read-out started without room in the output buffer");

    // A candidate whose quarters still drain must not hold back a later one.
    a_lowest_free_candidate :
    assert property (@(posedge clk) disable iff (!rst_n)
        selecting[engine] && (lowest_free[engine] != '0) |=> readout_issue[engine] &&
        ((MaxSegments'(1'b1) << readout_segment[engine]) == $past(
        lowest_free[engine]
    )))
    else $error("read-out skipped a candidate segment with free lanes");

    a_claim_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        readout_start[engine] |-> (claim_quarters[engine] != '0) &&
        ((claim_quarters[engine] & occupied[engine]) == '0))
    else $error("read-out claimed lanes of the output buffer that are in use");

    a_column_into_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        column_valid[engine] |-> (held_quarters[engine] != '0) &&
        ((held_quarters[engine] & ~occupied[engine]) == '0) &&
        !(stream_active[engine] && ((held_quarters[engine] & stream_quarters[engine]) != '0)))
    else $error("read-out column written outside its own claimed lanes");

    a_verdict_after_crc :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit[engine] || discard[engine] |-> $past(
        crc_done[engine]
    ) && ((held_quarters[engine] & ~occupied[engine]) == '0))
    else $error("block committed or discarded without its CRC verdict");

    a_queue_never_full :
    assert property (@(posedge clk) disable iff (!rst_n) queue_push[engine] |-> queue_ready[engine])
    else $error("committed block lost at a full output queue");

    a_stream_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_active[engine] |-> (stream_quarters[engine] != '0) &&
        ((stream_quarters[engine] & ~occupied[engine]) == '0))
    else $error("stream drains lanes the output buffer does not hold");

    a_one_block_per_quarter :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_count[engine] + 3'(stream_active[engine]) <= 3'(unsigned'($countones(
        occupied[engine]
    ))))
    else $error("more blocks queued than lane quarters held");

    // A segment that skips the writing row keeps its bank value, so a bypass must not be used.
    a_bypass_whole_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[engine] && rd_bypass[engine] |->
        window_segments[engine][rd_source[engine]] == active[engine])
    else $error("bypassed read of a write that skipped a running segment");

    a_reported_iterations :
    assert property (@(posedge clk) disable iff (!rst_n)
        hd_valid[engine] && hd_eop[engine] |-> (hd_iterations[engine] != '0) &&
        (hd_iterations[engine] <= IterWidth'(MaxIterations)))
    else $error("reported iteration count out of range");
  end

endmodule

bind sfec_ldctl sfec_ldctl_chk u_ldctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_valid(llr_in.valid),
    .llr_ready(llr_in.ready),
    .llr_sop(llr_in.sop),
    .llr_eop(llr_in.eop),
    .llr_column(llr_in.column),
    .llr_group(llr_in.group),
    .hd_valid({hd1.valid, hd0.valid}),
    .hd_ready({hd1.ready, hd0.ready}),
    .hd_payload({
      {hd1.sop, hd1.eop, hd1.data, hd1.job, hd1.index, hd1.iterations, hd1.converged},
      {hd0.sop, hd0.eop, hd0.data, hd0.job, hd0.index, hd0.iterations, hd0.converged}
    }),
    .hd_iterations({hd1.iterations, hd0.iterations}),
    .hd_eop({hd1.eop, hd0.eop}),
    .bank_state(u_dispatch.bank_state),
    .load_valid(load_valid),
    .load_bank(load_bank),
    .block_take(block_take),
    .block_bank(block_bank),
    .engine_busy(engine_busy),
    .decode_bank({eng1.decode_bank, eng0.decode_bank}),
    .release_valid(release_valid),
    .release_bank(release_bank),
    .commit({u_engine1.commit, u_engine0.commit}),
    .result_iterations({u_engine1.result_iterations, u_engine0.result_iterations}),
    .max_iter({u_engine1.u_sched.max_iter, u_engine0.u_sched.max_iter}),
    .readout_start({u_engine1.readout_start, u_engine0.readout_start}),
    .power_busy({u_engine1.u_crc.power_busy, u_engine0.u_crc.power_busy}),
    .readout_issue({u_engine1.u_sched.readout_issue, u_engine0.u_sched.readout_issue}),
    .out_room({u_engine1.u_sched.out_free, u_engine0.u_sched.out_free}),
    .crc_done({u_engine1.crc_done, u_engine0.crc_done}),
    .discard({u_engine1.discard, u_engine0.discard}),
    .column_valid({u_engine1.column_valid, u_engine0.column_valid}),
    .claim_quarters({u_engine1.u_out.claim_quarters, u_engine0.u_out.claim_quarters}),
    .occupied({u_engine1.u_out.occupied, u_engine0.u_out.occupied}),
    .held_quarters({u_engine1.u_out.held_quarters, u_engine0.u_out.held_quarters}),
    .stream_active({u_engine1.u_out.stream_active, u_engine0.u_out.stream_active}),
    .stream_quarters({u_engine1.u_out.stream_quarters, u_engine0.u_out.stream_quarters}),
    .queue_push({u_engine1.u_out.queue_push, u_engine0.u_out.queue_push}),
    .queue_ready({u_engine1.u_out.queue_ready, u_engine0.u_out.queue_ready}),
    .queue_count({u_engine1.u_out.queue_count, u_engine0.u_out.queue_count}),
    .selecting({u_engine1.u_sched.selecting, u_engine0.u_sched.selecting}),
    .candidates({u_engine1.u_sched.candidates, u_engine0.u_sched.candidates}),
    .segment_room({u_engine1.segment_room, u_engine0.segment_room}),
    .readout_segment({u_engine1.readout_segment, u_engine0.readout_segment}),
    .rd_valid({eng1.rd_valid, eng0.rd_valid}),
    .rd_bypass({eng1.rd_bypass, eng0.rd_bypass}),
    .rd_source({eng1.rd_source, eng0.rd_source}),
    .wr_valid({eng1.wr_valid, eng0.wr_valid}),
    .wr_segments({eng1.wr_segments, eng0.wr_segments}),
    .active({u_engine1.u_sched.active, u_engine0.u_sched.active})
);
