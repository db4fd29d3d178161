// HARQ read and write exclusion of sfec_harq, against a planner, rate recovery and memory that follow the interface rules.
module sfec_harq_formal
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
#(
    parameter int unsigned TagBits   = 1,
    parameter int unsigned MaxBlocks = 3,
    parameter int unsigned BaseBits  = 2,
    parameter int unsigned Lead      = 2,
    parameter int unsigned Bursts    = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] free,
    input logic [63:0] choice  // error sources enabled in a run
);

  typedef struct packed {
    beat_addr_t start;
    beat_addr_t finish;
  } region_t;

  function automatic logic overlaps(region_t a, region_t b);
    return (a.start < b.finish) && (b.start < a.finish);
  endfunction

  function automatic region_t burst(beat_addr_t addr, logic [BurstLenWidth-1:0] len);
    return '{start: addr, finish: addr + beat_addr_t'(len) + 1'b1};
  endfunction

  // DESIGN
  sfec_cb_if cb_next ();
  sfec_llr_if llr_in ();
  sfec_llr_if llr_out ();
  sfec_dma_rd_if harq_rd ();
  sfec_dma_wr_if harq_wr ();
  sfec_evt_if evt ();
  sfec_status_if status ();

  sfec_harq u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cb_next(cb_next),
      .llr_in (llr_in),
      .llr_out(llr_out),
      .harq_rd(harq_rd),
      .harq_wr(harq_wr),
      .evt    (evt),
      .status (status)
  );

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) assume (!rst_n);
  end

  // PLANNER
  // Jobs of 1 to MaxBlocks blocks on TagBits-bit tags, each with a stride of one or two
  // beats at a base among the first 2^BaseBits beats, so regions overlap in every way.
  // A tag is reused only after the HARQ_DONE of its last job.
  logic       [ NumJobs-1:0] open_q;
  logic                      job_active_q;
  cb_cmd_t                   job_q;
  logic       [         1:0] blocks_left_q;
  beat_addr_t                block_addr_q;
  beat_addr_t                stride;
  beat_addr_t                base;
  logic       [         1:0] blocks;
  cb_cmd_t                   next;
  logic                      next_fire;
  logic                      done;

  logic       [NcbWidth-1:0] ncb;
  logic       [NcbWidth-1:0] span_a;
  logic       [NcbWidth-1:0] span_b;

  assign base = beat_addr_t'(free[20:18] & BaseBits'('1));
  assign blocks = (free[17:16] >= 2'(MaxBlocks)) ? 2'(MaxBlocks - 1) : free[17:16];
  assign stride = free[21] ? beat_addr_t'(2) : beat_addr_t'(1);
  assign done = evt.valid && evt.code == EVT_HARQ_DONE;

  // Spans lie within Ncb. Once the planner knows an error of the job, it skips and
  // aborts every later block.
  assign ncb = free[21] ? NcbWidth'(170) : NcbWidth'(85);
  assign span_a = (NcbWidth'(free[31:24]) > ncb) ? ncb : NcbWidth'(free[31:24]);
  assign span_b = (NcbWidth'(free[39:32]) > ncb) ? ncb : NcbWidth'(free[39:32]);

  always_comb begin
    next = '0;
    if (!job_active_q) begin
      next.job = job_tag_t'(free[15:14] & TagBits'('1));
      next.first = 1'b1;
      next.last = blocks == '0;
      next.ncb = ncb;
      next.harq_combine = free[22];
      next.harq_writeback = free[23];
      next.stored_span = free[22] ? span_a : '0;
      next.new_span = span_b;
      next.harq_addr = addr_t'({base, 6'b0});
      next.harq_region_end = addr_t'({base + stride * (beat_addr_t'(blocks) + 1'b1), 6'b0});
      next.abort = free[40] && choice[3];
    end else begin
      next = job_q;
      next.first = 1'b0;
      next.last = blocks_left_q == 2'd1;
      next.harq_addr = addr_t'({block_addr_q, 6'b0});
      next.abort = job_q.abort || (free[40] && choice[3]);
    end
    next.skip = next.abort;
    next.index = '0;
    next.z = ZWidth'(1);
  end

  assign next_fire = cb_next.valid && cb_next.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active_q <= 1'b0;
      open_q <= '0;
    end else begin
      if (next_fire) begin
        job_active_q <= !next.last;
        job_q <= next;
        blocks_left_q <= next.first ? blocks : blocks_left_q - 1'b1;
        block_addr_q <= next.harq_addr[AddrWidth-1:BeatBytesLog2] + stride_of(next);
      end
      for (int unsigned job = 0; job < NumJobs; job++) begin
        if (next_fire && next.first && next.job == job_tag_t'(job)) begin
          open_q[job] <= 1'b1;
        end else if (done && evt.job == job_tag_t'(job)) begin
          open_q[job] <= 1'b0;
        end
      end
    end
  end

  function automatic beat_addr_t stride_of(cb_cmd_t command);
    return (command.ncb == NcbWidth'(170)) ? beat_addr_t'(2) : beat_addr_t'(1);
  endfunction

  // RATE RECOVERY
  // The early command leads the block's beats by up to Lead blocks. A block has one or two
  // beats on punctured columns, so the merge reads and writes all its stored beats at the
  // block's end.
  localparam int unsigned LeadWidth = $clog2(Lead + 1);

  cb_cmd_t                 lead_cmd_q   [Lead];
  logic                    lead_single_q[Lead];
  logic                    lead_abort_q [Lead];  // an LLR read error of the job
  logic    [LeadWidth-1:0] lead_count_q;
  logic                    beat_q;
  logic                    llr_valid_q;
  logic                    llr_fire;
  logic                    block_end;

  assign cb_next.valid = rst_n && free[0] && lead_count_q != LeadWidth'(Lead) &&
      !(next.first && open_q[next.job]);
  assign cb_next.cmd = next;

  assign llr_in.valid = llr_valid_q;
  assign llr_in.sop = !beat_q;
  assign llr_in.eop = beat_q || lead_single_q[0];
  always_comb begin
    llr_in.cmd = lead_cmd_q[0];
    llr_in.cmd.abort = lead_cmd_q[0].abort || lead_abort_q[0];
  end
  assign llr_in.column = ColumnWidth'(free[12]);
  assign llr_in.group = '0;
  assign llr_in.llr = '0;
  assign llr_fire = llr_in.valid && llr_in.ready;
  assign block_end = llr_fire && llr_in.eop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_count_q <= '0;
      beat_q <= 1'b0;
      llr_valid_q <= 1'b0;
    end else begin
      lead_count_q <= lead_count_q + LeadWidth'(next_fire) - LeadWidth'(block_end);
      if (llr_fire) beat_q <= !llr_in.eop;
      if (!llr_valid_q || llr_fire) begin
        llr_valid_q <= free[1] && (lead_count_q > LeadWidth'(block_end));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Lead; slot++) begin
      if (block_end) begin
        if (slot + 1 < Lead) begin
          lead_cmd_q[slot] <= lead_cmd_q[slot+1];
          lead_single_q[slot] <= lead_single_q[slot+1];
          lead_abort_q[slot] <= lead_abort_q[slot+1];
        end
      end
    end
    if (next_fire) begin
      for (int unsigned slot = 0; slot < Lead; slot++) begin
        if (LeadWidth'(slot) == lead_count_q - LeadWidth'(block_end)) begin
          lead_cmd_q[slot] <= next;
          lead_single_q[slot] <= free[11];
          lead_abort_q[slot] <= free[41] && choice[2];
        end
      end
    end
  end

  assign llr_out.ready = free[2];
  assign status.poison_clear = rst_n && free[10];

  // READ MEMORY
  // Bursts return in request order, each beat possibly with an error.
  localparam int unsigned BurstWidth = $clog2(Bursts + 1);

  region_t                     read_q       [Bursts];
  logic    [BurstLenWidth-1:0] read_len_q   [Bursts];
  logic    [   BurstWidth-1:0] read_count_q;
  logic    [BurstLenWidth-1:0] read_beat_q;
  logic                        read_fire;
  logic                        read_end;

  assign harq_rd.req_ready = free[3] && read_count_q != BurstWidth'(Bursts);
  assign read_fire = harq_rd.req_valid && harq_rd.req_ready;
  assign harq_rd.rsp_valid = rst_n && free[4] && read_count_q != '0;
  assign harq_rd.rsp_last = read_beat_q == read_len_q[0];
  assign harq_rd.rsp_error = free[5] && choice[0];
  assign harq_rd.rsp_data = '0;
  assign read_end = harq_rd.rsp_valid && harq_rd.rsp_ready && harq_rd.rsp_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count_q <= '0;
      read_beat_q  <= '0;
    end else begin
      read_count_q <= read_count_q + BurstWidth'(read_fire) - BurstWidth'(read_end);
      if (harq_rd.rsp_valid && harq_rd.rsp_ready) begin
        read_beat_q <= harq_rd.rsp_last ? '0 : read_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Bursts; slot++) begin
      if (read_end && slot + 1 < Bursts) begin
        read_q[slot] <= read_q[slot+1];
        read_len_q[slot] <= read_len_q[slot+1];
      end
      if (read_fire && BurstWidth'(slot) == read_count_q - BurstWidth'(read_end)) begin
        read_q[slot] <= burst(harq_rd.req_addr, harq_rd.req_len);
        read_len_q[slot] <= harq_rd.req_len;
      end
    end
  end

  // WRITE MEMORY
  // W follows AW, and B answers bursts in AW order once their last beat is written.
  region_t                   write_q       [Bursts];
  dma_tag_t                  write_tag_q   [Bursts];
  logic     [BurstWidth-1:0] write_count_q;
  logic     [BurstWidth-1:0] written_q;
  logic                      aw_fire;
  logic                      w_end;

  assign harq_wr.aw_ready = free[6] && write_count_q != BurstWidth'(Bursts);
  assign aw_fire = harq_wr.aw_valid && harq_wr.aw_ready;
  assign harq_wr.w_ready = free[7] && written_q < write_count_q;
  assign w_end = harq_wr.w_valid && harq_wr.w_ready && harq_wr.w_last;
  assign harq_wr.b_valid = rst_n && free[8] && written_q != '0;
  assign harq_wr.b_tag = write_tag_q[0];
  assign harq_wr.b_error = free[9] && choice[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count_q <= '0;
      written_q <= '0;
    end else begin
      write_count_q <= write_count_q + BurstWidth'(aw_fire) - BurstWidth'(harq_wr.b_valid);
      written_q <= written_q + BurstWidth'(w_end) - BurstWidth'(harq_wr.b_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < Bursts; slot++) begin
      if (harq_wr.b_valid && slot + 1 < Bursts) begin
        write_q[slot] <= write_q[slot+1];
        write_tag_q[slot] <= write_tag_q[slot+1];
      end
      if (aw_fire && BurstWidth'(slot) == write_count_q - BurstWidth'(harq_wr.b_valid)) begin
        write_q[slot] <= burst(harq_wr.aw_addr, harq_wr.aw_len);
        write_tag_q[slot] <= harq_wr.aw_tag;
      end
    end
  end

  // EXCLUSION
  // A read request never overlaps a write that awaits its B response or is taken on AW in
  // the same cycle, and a write never overlaps a read whose last beat has not returned.
  logic read_clash;
  logic write_clash;

  always_comb begin
    region_t read_region;
    region_t write_region;
    read_region  = burst(harq_rd.req_addr, harq_rd.req_len);
    write_region = burst(harq_wr.aw_addr, harq_wr.aw_len);
    read_clash   = aw_fire && overlaps(read_region, write_region);
    write_clash  = 1'b0;
    for (int unsigned slot = 0; slot < Bursts; slot++) begin
      if (BurstWidth'(slot) < write_count_q && overlaps(read_region, write_q[slot])) begin
        read_clash = 1'b1;
      end
      if (BurstWidth'(slot) < read_count_q && overlaps(write_region, read_q[slot])) begin
        write_clash = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && !start_q) begin
      assert (!harq_rd.req_valid || !read_clash);
      assert (!harq_wr.aw_valid || !write_clash);
    end
  end

`ifdef FORMAL
  logic [NumJobs-1:0] used_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (next_fire && next.first) begin
      used_q[next.job] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !start_q) begin
      cover (harq_rd.req_valid && job_active_q && write_count_q != '0);
      cover (u_dut.u_front.older_overlap && u_dut.u_front.command_valid && write_count_q != '0);
      cover (u_dut.u_front.ahead_issue && write_count_q != '0);
      cover (u_dut.u_front.batch_close_valid && u_dut.u_front.batch_close_blocks == 2);
      cover (u_dut.u_track.poison_valid_q != '0);
      cover (u_dut.block_valid && u_dut.dep_valid);
      cover (next_fire && next.first && used_q[next.job]);
    end
  end
`else
  a_read_apart_from_writes :
  assert property (@(posedge clk) disable iff (!rst_n) harq_rd.req_valid |-> !read_clash)
  else $error("HARQ read request overlaps a write awaiting its response");

  a_write_apart_from_reads :
  assert property (@(posedge clk) disable iff (!rst_n) harq_wr.aw_valid |-> !write_clash)
  else $error("HARQ write overlaps a read still returning");
`endif

endmodule
