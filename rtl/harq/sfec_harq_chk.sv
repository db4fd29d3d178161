// Handshake, interlock and event rules of sfec_harq.
module sfec_harq_chk
  import sfec_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    // Only the job and HARQ fields of the commands are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input cb_cmd_t                                         llr_in_cmd,
    input cb_cmd_t                                         next_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            llr_out_valid,
    input logic                                            llr_out_ready,
    input logic                                            llr_out_sop,
    input logic                                            llr_out_eop,
    input cb_cmd_t                                         llr_out_cmd,
    input logic                        [  ColumnWidth-1:0] llr_out_column,
    input logic                        [   GroupWidth-1:0] llr_out_group,
    input llr_group_t                                      llr_out_llr,
    input logic                                            rd_req_valid,
    input logic                                            rd_req_ready,
    input beat_addr_t                                      rd_req_addr,
    input logic                        [BurstLenWidth-1:0] rd_req_len,
    input logic                                            rd_rsp_valid,
    input logic                                            rd_rsp_ready,
    input logic                                            rd_rsp_last,
    input logic                                            read_buffer_ready,
    input logic                                            reads_done_valid,
    input logic                                            reads_done_full,
    input logic                                            batch_close_valid,
    input logic                                            batch_queue_ready,
    input logic                                            batch_open,
    input logic                                            read_run_valid,
    input logic                                            read_run_ready,
    input job_tag_t                                        read_run_job,
    input sfec_harq_pkg::batch_beats_t                     batch_beats,
    input logic                                            aw_valid,
    input logic                                            aw_ready,
    input beat_addr_t                                      aw_addr,
    input logic                        [BurstLenWidth-1:0] aw_len,
    // Only the job field of the tag is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input dma_tag_t                                        aw_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                            b_valid,
    input dma_tag_t                                        b_tag,
    input logic                                            evt_valid,
    input job_tag_t                                        evt_job,
    input job_event_e                                      evt_code,
    input logic                                            next_valid,
    input logic                                            next_ready,
    input logic                                            block_go,
    input job_tag_t                                        decision_job,
    input logic                                            decision_valid,
    input logic                                            poison_apply,
    input logic                                            older_overlap,
    input logic                                            plan_valid,
    input logic                                            plan_ready,
    input logic                                            plan_sop,
    input logic                                            plan_eop,
    input logic                        [      NumJobs-1:0] entry_valid,
    input logic                        [      NumJobs-1:0] blockers         [NumJobs]
);

  localparam int unsigned MaxWrites = 64;
  localparam int unsigned SlotWidth = $clog2(MaxWrites);

  // HANDSHAKES
  sfec_chk_handshake #(
      .Width(unsigned'($bits(sfec_harq_pkg::harq_beat_t)))
  ) u_llr_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (llr_out_valid),
      .ready  (llr_out_ready),
      .payload({llr_out_sop, llr_out_eop, llr_out_cmd, llr_out_column, llr_out_group, llr_out_llr})
  );

  a_read_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> read_buffer_ready)
  else $error("HARQ read data arrived with no buffer room");

  // READ RESPONSES
  // Beats of each request return in order with rsp_last on the request's last beat
  logic [BurstLenWidth-1:0] read_len_fifo[MaxWrites];
  logic [    SlotWidth-1:0] read_tail_q;
  logic [    SlotWidth-1:0] read_head_q;
  logic [      SlotWidth:0] reads_q;
  logic [BurstLenWidth-1:0] read_beat_q;
  logic                     rsp_fire;

  assign rsp_fire = rd_rsp_valid && rd_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_tail_q <= '0;
      read_head_q <= '0;
      reads_q     <= '0;
      read_beat_q <= '0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_len_fifo[read_tail_q] <= rd_req_len;
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (rsp_fire) begin
        read_beat_q <= rd_rsp_last ? '0 : read_beat_q + 1'b1;
        if (rd_rsp_last) begin
          read_head_q <= read_head_q + 1'b1;
        end
      end
      reads_q <= reads_q + (SlotWidth + 1)'(rd_req_valid && rd_req_ready) -
          (SlotWidth + 1)'(rsp_fire && rd_rsp_last);
    end
  end

  a_response_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire |-> (rd_rsp_last == (read_beat_q == read_len_fifo[read_head_q])))
  else $error("HARQ read rsp_last does not end the request");

  // OUTSTANDING WRITES
  // Responses of one client return in request order, so the oldest burst leaves first
  beat_addr_t                 write_first   [MaxWrites];
  beat_addr_t                 write_last    [MaxWrites];
  logic       [SlotWidth-1:0] write_head_q;
  logic       [SlotWidth-1:0] write_tail_q;
  logic       [  SlotWidth:0] write_count_q;
  logic                       aw_fire;
  logic                       read_fire;
  logic                       read_overlap;
  beat_addr_t                 read_last;

  assign aw_fire   = aw_valid && aw_ready;
  assign read_fire = rd_req_valid && rd_req_ready;
  assign read_last = rd_req_addr + BeatAddrWidth'(rd_req_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
    end else begin
      if (aw_fire) begin
        write_first[write_tail_q] <= aw_addr;
        write_last[write_tail_q]  <= aw_addr + BeatAddrWidth'(aw_len);
        write_tail_q              <= write_tail_q + 1'b1;
      end
      if (b_valid) begin
        write_head_q <= write_head_q + 1'b1;
      end
      write_count_q <= write_count_q + (SlotWidth + 1)'(aw_fire) - (SlotWidth + 1)'(b_valid);
    end
  end

  always_comb begin
    read_overlap = 1'b0;
    for (int unsigned slot = 0; slot < MaxWrites; slot++) begin
      if ((SlotWidth + 1)'((SlotWidth'(slot) - write_head_q)) < write_count_q &&
          (write_first[slot] <= read_last) && (rd_req_addr <= write_last[slot])) begin
        read_overlap = 1'b1;
      end
    end
  end

  a_no_read_over_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !read_overlap)
  else $error("HARQ read overlaps a HARQ write awaiting its response");

  // A request, accepted or not, also stays clear of a write taken on AW in the same cycle
  logic aw_overlap_now;

  assign aw_overlap_now = aw_fire && (aw_addr <= read_last) &&
      (rd_req_addr <= aw_addr + BeatAddrWidth'(aw_len));

  a_read_request_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid |-> !read_overlap && !aw_overlap_now)
  else $error("HARQ read request overlaps a HARQ write awaiting its response");

  // OPEN READS
  // No write goes out over a read whose last beat has not returned
  beat_addr_t read_first_fifo[MaxWrites];
  beat_addr_t read_last_fifo [MaxWrites];
  logic       write_overlap;

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_first_fifo[read_tail_q] <= rd_req_addr;
      read_last_fifo[read_tail_q]  <= read_last;
    end
  end

  always_comb begin
    write_overlap = 1'b0;
    for (int unsigned slot = 0; slot < MaxWrites; slot++) begin
      if ((SlotWidth + 1)'((SlotWidth'(slot) - read_head_q)) < reads_q &&
          (read_first_fifo[slot] <= aw_addr + BeatAddrWidth'(aw_len)) &&
          (aw_addr <= read_last_fifo[slot])) begin
        write_overlap = 1'b1;
      end
    end
  end

  a_write_apart_from_open_reads :
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> !write_overlap)
  else $error("HARQ write overlaps a HARQ read still returning");

  a_write_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_fire && !b_valid && (write_count_q == (SlotWidth + 1)'(MaxWrites))))
  else $error("more HARQ writes outstanding than the checker follows");

  // Tags carry the job in their low bits and zeros above
  job_tag_t b_job;

  assign b_job = job_tag_t'(b_tag);

  a_response_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> (b_tag[DmaTagWidth-1:JobTagWidth] == '0))
  else $error("HARQ write response with a foreign tag");

  // JOB EVENTS
  logic     [NumJobs-1:0] job_open_q;
  logic     [NumJobs-1:0] last_out_q;
  logic     [NumJobs-1:0] done_q;
  job_tag_t               out_job_q;
  logic                   out_last_q;
  logic                   in_first;
  logic                   out_end;
  job_tag_t               out_job;
  logic                   out_last;

  // A job opens with its first early command, since its stored beats may be read before
  // its first llr beat
  assign in_first = next_valid && next_ready && next_cmd.first;
  assign out_end  = llr_out_valid && llr_out_ready && llr_out_eop;
  assign out_job  = llr_out_sop ? llr_out_cmd.job : out_job_q;
  assign out_last = llr_out_sop ? llr_out_cmd.last : out_last_q;

  always_ff @(posedge clk) begin
    if (llr_out_valid && llr_out_ready && llr_out_sop) begin
      out_job_q  <= llr_out_cmd.job;
      out_last_q <= llr_out_cmd.last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open_q <= '0;
      last_out_q <= '0;
      done_q     <= '0;
    end else begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        if (in_first && (next_cmd.job == job_tag_t'(job))) begin
          job_open_q[job] <= 1'b1;
          last_out_q[job] <= 1'b0;
          done_q[job]     <= 1'b0;
        end else if (evt_valid && (evt_code == EVT_HARQ_DONE) && (evt_job == job_tag_t'(job))) begin
          job_open_q[job] <= 1'b0;
          done_q[job]     <= 1'b1;
        end
        if (out_end && out_last && (out_job == job_tag_t'(job))) begin
          last_out_q[job] <= 1'b1;
        end
      end
    end
  end

  a_event_for_open_job :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> job_open_q[evt_job])
  else $error("HARQ event for a job that is not open");

  a_done_after_last_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_code == EVT_HARQ_DONE) |-> last_out_q[evt_job])
  else $error("HARQ_DONE before the job's last block left");

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_code == EVT_HARQ_DONE) |-> !done_q[evt_job])
  else $error("second HARQ_DONE for a job");

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid |-> (evt_code inside {EVT_HARQ_READ_ERROR, EVT_HARQ_WRITE_ERROR,
                                      EVT_HARQ_DEP_FAIL, EVT_HARQ_DONE}))
  else $error("HARQ event with a foreign code");

  // Writes of a job are all acknowledged before its HARQ_DONE
  logic [SlotWidth:0] job_writes_q[NumJobs];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        job_writes_q[job] <= '0;
      end
    end else begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        job_writes_q[job] <= job_writes_q[job] +
            (SlotWidth + 1)'(aw_fire && (job_tag_t'(aw_tag) == job_tag_t'(job))) -
            (SlotWidth + 1)'(b_valid && (b_job == job_tag_t'(job)));
      end
    end
  end

  // Reads of a job, its own or read ahead, are queued only while no write of the job
  // awaits a response
  a_read_run_after_job_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_run_valid && read_run_ready |-> (job_writes_q[read_run_job] == '0))
  else $error("HARQ read run queued with writes of its job outstanding");

  a_tag_free_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_first |-> (job_writes_q[next_cmd.job] == '0))
  else $error("job tag reused while its HARQ writes are outstanding");

  // PLANNER RULES
  // The formal environment of sfec_harq relies on these
  logic [NumJobs-1:0] skipped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else if (next_valid && next_ready) begin
      skipped_q[next_cmd.job] <= next_cmd.skip || (skipped_q[next_cmd.job] && !next_cmd.first);
    end
  end

  a_tag_closed_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> !job_open_q[next_cmd.job])
  else $error("job tag reused before the HARQ_DONE of its last job");

  a_skip_with_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid |-> (next_cmd.skip == next_cmd.abort))
  else $error("block command skipped without abort or aborted without skip");

  a_skip_to_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid && !next_cmd.first && skipped_q[next_cmd.job] |-> next_cmd.skip)
  else $error("block command not skipped after an earlier block of its job was");

  a_spans_within_ncb :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_valid && !next_cmd.skip |-> (next_cmd.new_span <= next_cmd.ncb) &&
      (!next_cmd.harq_combine || (next_cmd.stored_span <= next_cmd.ncb)))
  else $error("block command with a HARQ span outside Ncb");

  // READS AFTER WRITES
  // A read belongs to the latest combining job whose stored beats, at any block's stride,
  // hold it, since later blocks may be read ahead of their first beat. No read is
  // accepted while a write of that block's job, or of any job whose HARQ region overlaps
  // the job's region, is outstanding, counting a burst on AW in the same cycle.
  typedef struct packed {
    beat_addr_t start;
    beat_addr_t finish;
  } region_t;

  region_t                                 job_region_q       [NumJobs];
  region_t                                 read_range_q       [NumJobs];
  beat_addr_t                              read_stride_q      [NumJobs];
  sfec_harq_pkg::run_beats_t               read_beats_q       [NumJobs];
  int unsigned                             read_order_q       [NumJobs];
  logic                      [NumJobs-1:0] read_range_valid_q;
  int unsigned                             order_q;
  logic                                    in_sop;
  logic                                    in_reads;
  region_t                                 in_region;
  sfec_harq_pkg::run_beats_t               in_beats;
  logic                      [NumJobs-1:0] writing;
  logic                                    reader_found;
  job_tag_t                                reader_job;
  logic                                    read_conflict;

  // Stored beats are read from the block's early command on, so the ranges are taken from
  // the command queue rather than from the llr stream
  assign in_sop = next_valid && next_ready;
  assign in_beats = sfec_harq_pkg::span_beats(next_cmd.stored_span);
  assign in_region.start = next_cmd.harq_addr[AddrWidth-1:BeatBytesLog2];
  assign in_region.finish = next_cmd.harq_region_end[AddrWidth-1:BeatBytesLog2];
  assign in_reads = next_cmd.harq_combine && !next_cmd.skip && (in_beats != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_range_valid_q <= '0;
      order_q <= 0;
    end else if (in_sop && next_cmd.first) begin
      read_range_valid_q[next_cmd.job] <= in_reads;
      if (in_reads) begin
        order_q <= order_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_sop && next_cmd.first) begin
      job_region_q[next_cmd.job] <= in_region;
    end
    if (in_sop && next_cmd.first && in_reads) begin
      read_range_q[next_cmd.job]  <= in_region;
      read_stride_q[next_cmd.job] <= BeatAddrWidth'(sfec_harq_pkg::span_beats(next_cmd.ncb));
      read_beats_q[next_cmd.job]  <= in_beats;
      read_order_q[next_cmd.job]  <= order_q;
    end
  end

  always_comb begin
    int unsigned latest;
    reader_found = 1'b0;
    reader_job = '0;
    latest = 0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      beat_addr_t offset;
      offset = rd_req_addr - read_range_q[job].start;
      if (read_range_valid_q[job] && (read_range_q[job].start <= rd_req_addr) &&
          (read_last < read_range_q[job].finish) && (read_stride_q[job] != '0) &&
          ((offset % read_stride_q[job]) + BeatAddrWidth'(rd_req_len) <
           BeatAddrWidth'(read_beats_q[job])) &&
          (!reader_found || (read_order_q[job] > latest))) begin
        reader_found = 1'b1;
        reader_job = job_tag_t'(job);
        latest = read_order_q[job];
      end
    end
    read_conflict = 1'b0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      writing[job] = (job_writes_q[job] != '0) ||
          (aw_fire && (job_tag_t'(aw_tag) == job_tag_t'(job)));
      if (writing[job] && (job_region_q[job].start < job_region_q[reader_job].finish) &&
          (job_region_q[reader_job].start < job_region_q[job].finish)) begin
        read_conflict = 1'b1;
      end
    end
  end

  a_read_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> reader_found)
  else $error("HARQ read outside the stored beats of every combining block");

  a_read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !read_conflict)
  else $error("HARQ read while a write of its job or an overlapping job is outstanding");

  a_reads_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_done_valid |-> !reads_done_full)
  else $error("HARQ writer lost count of the blocks whose reads are answered");

  // BATCHES
  a_batch_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) batch_close_valid |-> batch_queue_ready)
  else $error("HARQ batch closed with no room in the writer's batch queue");

  a_batch_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_open |-> (32'(batch_beats) <= sfec_harq_pkg::WriteBufferBeats))
  else $error("HARQ batch holds more write-back beats than the write buffer");

  // EARLY DECISIONS
  a_decision_ready :
  assert property (@(posedge clk) disable iff (!rst_n) block_go |-> decision_valid)
  else $error("HARQ block streamed without its decision");

  a_decision_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_go |-> (decision_job == llr_in_cmd.job))
  else $error("HARQ decision taken for another block than the one streamed");

  a_apply_seen :
  assert property (@(posedge clk) disable iff (!rst_n) poison_apply |=> older_overlap)
  else $error("HARQ poison update not visible as an older overlap");

  // A blocker is always a live entry, so a reused tag never inherits a wait
  logic [NumJobs-1:0] stale_blockers;

  always_comb begin
    stale_blockers = '0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      stale_blockers = stale_blockers | (blockers[job] & ~entry_valid);
    end
  end

  a_blockers_live :
  assert property (@(posedge clk) disable iff (!rst_n) stale_blockers == '0)
  else $error("HARQ interlock entry blocked by a released entry");

  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && (evt_code == EVT_HARQ_DONE) |-> (job_writes_q[evt_job] == '0))
  else $error("HARQ_DONE with writes of the job outstanding");

  // PLAN FRAMING
  // The merge clears its pack register only on a block's first beat, so the plan stream
  // must open with one after reset and after every block.
  logic plan_in_block_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_in_block_q <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      plan_in_block_q <= !plan_eop;
    end
  end

  a_plan_framed :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid && !plan_in_block_q |-> plan_sop)
  else $error("HARQ plan beat outside a block");

endmodule

bind sfec_harq sfec_harq_chk u_harq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .llr_in_cmd       (llr_in.cmd),
    .llr_out_valid    (llr_out.valid),
    .llr_out_ready    (llr_out.ready),
    .llr_out_sop      (llr_out.sop),
    .llr_out_eop      (llr_out.eop),
    .llr_out_cmd      (llr_out.cmd),
    .llr_out_column   (llr_out.column),
    .llr_out_group    (llr_out.group),
    .llr_out_llr      (llr_out.llr),
    .rd_req_valid     (harq_rd.req_valid),
    .rd_req_ready     (harq_rd.req_ready),
    .rd_req_addr      (harq_rd.req_addr),
    .rd_req_len       (harq_rd.req_len),
    .rd_rsp_valid     (harq_rd.rsp_valid),
    .rd_rsp_ready     (harq_rd.rsp_ready),
    .rd_rsp_last      (harq_rd.rsp_last),
    .read_buffer_ready(u_reader.fifo_ready),
    .reads_done_valid (u_reader.reads_done_valid),
    .reads_done_full  (&u_writer.answered_q),
    .batch_close_valid(u_front.batch_close_valid),
    .batch_queue_ready(u_writer.closed_ready),
    .batch_open       (u_front.ahead_valid_q),
    .read_run_valid   (u_front.read_run_valid),
    .read_run_ready   (u_front.read_run_ready),
    .read_run_job     (u_front.read_run.job),
    .batch_beats      (u_front.batch_beats_q),
    .aw_valid         (harq_wr.aw_valid),
    .aw_ready         (harq_wr.aw_ready),
    .aw_addr          (harq_wr.aw_addr),
    .aw_len           (harq_wr.aw_len),
    .aw_tag           (harq_wr.aw_tag),
    .b_valid          (harq_wr.b_valid),
    .b_tag            (harq_wr.b_tag),
    .evt_valid        (evt.valid),
    .evt_job          (evt.job),
    .evt_code         (evt.code),
    .next_valid       (cb_next.valid),
    .next_ready       (cb_next.ready),
    .next_cmd         (cb_next.cmd),
    .block_go         (u_front.go),
    .decision_job     (u_front.decision_head.job),
    .decision_valid   (u_front.decision_valid),
    .poison_apply     (u_track.apply_valid_q),
    .older_overlap    (u_track.older_overlap),
    .plan_valid       (plan_valid),
    .plan_ready       (plan_ready),
    .plan_sop         (plan.beat.sop),
    .plan_eop         (plan.beat.eop),
    .entry_valid      (u_track.entry_valid_q),
    .blockers         (u_track.blockers_q)
);

bind sfec_harq sfec_dma_client_rd_chk u_harq_rd_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(harq_rd.req_valid),
    .req_ready(harq_rd.req_ready),
    .req_addr (harq_rd.req_addr),
    .req_len  (harq_rd.req_len),
    .rsp_valid(harq_rd.rsp_valid),
    .rsp_ready(harq_rd.rsp_ready)
);

bind sfec_harq sfec_dma_client_wr_chk u_harq_wr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .aw_valid(harq_wr.aw_valid),
    .aw_ready(harq_wr.aw_ready),
    .aw_addr (harq_wr.aw_addr),
    .aw_len  (harq_wr.aw_len),
    .aw_tag  (harq_wr.aw_tag),
    .w_valid (harq_wr.w_valid),
    .w_ready (harq_wr.w_ready),
    .w_data  (harq_wr.w_data),
    .w_strb  (harq_wr.w_strb),
    .w_last  (harq_wr.w_last),
    .b_valid (harq_wr.b_valid)
);
