// Self-checking testbench of sfec_harq with a memory behind both DMA clients.
module tb_harq;
  import sfec_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  int errors = 0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    errors++;
    if (errors < 100000) $display("FAIL [%0d]: %s", cycle, message);
  endtask

  sfec_cb_if cb_next ();
  sfec_llr_if llr_in ();
  sfec_llr_if llr_out ();
  sfec_dma_rd_if rd ();
  sfec_dma_wr_if wr ();
  sfec_evt_if evt ();
  sfec_status_if status ();

  sfec_harq u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cb_next(cb_next),
      .llr_in (llr_in),
      .llr_out(llr_out),
      .harq_rd(rd),
      .harq_wr(wr),
      .evt    (evt),
      .status (status)
  );

  // TRAFFIC SHAPE
  // Percentages of cycles in which each side is willing
  int out_ready_pct = 80;
  int in_valid_pct = 85;
  int rd_ready_pct = 70;
  int wr_ready_pct = 70;
  int latency_min = 10;
  int latency_max = 60;
  int response_min = 10;
  int response_max = 60;

  // MEMORY
  beat_t memory[longint];
  longint read_error_addr[$];
  longint write_error_addr[$];

  // An injected error hits the first burst that covers its address, once
  function automatic bit hit(ref longint addresses[$], input longint first, input longint last);
    foreach (addresses[i]) begin
      if (addresses[i] >= first && addresses[i] <= last) begin
        addresses.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // READ CLIENT MODEL
  typedef struct {
    longint addr;
    int     beats;
    longint due;
    bit     error;
  } burst_t;
  burst_t read_queue[$];

  always @(negedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
    end else if (rd.req_valid && rd.req_ready) begin
      burst_t burst;
      burst.addr  = longint'(rd.req_addr);
      burst.beats = int'(rd.req_len) + 1;
      burst.due   = cycle + longint'($urandom_range(latency_min, latency_max));
      burst.error = hit(read_error_addr, burst.addr, burst.addr + longint'(burst.beats) - 1);
      read_queue.push_back(burst);
    end
  end

  int read_beat = 0;
  initial begin
    rd.req_ready = 0;
    rd.rsp_valid = 0;
    rd.rsp_data  = '0;
    rd.rsp_last  = 0;
    rd.rsp_error = 0;
    forever begin
      @(negedge clk);
      if (rd.rsp_valid && rd.rsp_ready) begin
        read_beat++;
        if (read_beat == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
      @(posedge clk);
      #1;
      rd.req_ready = rst_n && ($urandom_range(0, 99) < rd_ready_pct);
      rd.rsp_valid = 0;
      if (rst_n && read_queue.size() != 0 && read_queue[0].due <= cycle && $urandom_range(
              0, 99
          ) < 90) begin
        longint addr;
        addr = read_queue[0].addr + read_beat;
        rd.rsp_valid = 1;
        rd.rsp_error = read_queue[0].error;
        rd.rsp_last = (read_beat == read_queue[0].beats - 1);
        rd.rsp_data = (read_queue[0].error || !memory.exists(addr)) ? '0 : memory[addr];
      end
    end
  end

  // READ ERROR TIMING
  // First read request of a watched region and first errored beat returned, in cycles
  longint watched_region = -1;
  longint watched_read_cycle = -1;
  longint error_return_cycle = -1;

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && rd.req_valid && rd.req_ready && longint'(rd.req_addr) == watched_region &&
          watched_read_cycle < 0) begin
        watched_read_cycle = cycle;
      end
      if (rst_n && rd.rsp_valid && rd.rsp_error && error_return_cycle < 0) begin
        error_return_cycle = cycle;
      end
    end
  end

  // WRITE CLIENT MODEL
  typedef struct {
    longint   addr;
    int       beats;
    dma_tag_t tag;
    bit       error;
  } write_t;
  write_t aw_queue[$];
  typedef struct {
    dma_tag_t tag;
    bit       error;
    longint   due;
  } response_t;
  response_t response_queue[$];
  int w_beat = 0;
  int write_bursts = 0;

  initial begin
    wr.aw_ready = 0;
    wr.w_ready = 0;
    wr.b_valid = 0;
    wr.b_tag = '0;
    wr.b_error = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        aw_queue.delete();
        response_queue.delete();
        w_beat = 0;
      end else begin
        if (wr.aw_valid && wr.aw_ready) begin
          write_t burst;
          burst.addr  = longint'(wr.aw_addr);
          burst.beats = int'(wr.aw_len) + 1;
          burst.tag   = wr.aw_tag;
          burst.error = hit(write_error_addr, burst.addr, burst.addr + longint'(burst.beats) - 1);
          aw_queue.push_back(burst);
          write_bursts++;
        end
        if (wr.w_valid && wr.w_ready) begin
          if (aw_queue.size() == 0) begin
            fail("W beat before AW");
          end else begin
            longint addr;
            addr = aw_queue[0].addr + w_beat;
            if (!aw_queue[0].error) memory[addr] = wr.w_data;
            if (wr.w_strb !== '1) fail("partial HARQ write strobe");
            w_beat++;
            if (wr.w_last != (w_beat == aw_queue[0].beats)) fail("w_last misplaced");
            if (w_beat == aw_queue[0].beats) begin
              response_t response;
              response.tag   = aw_queue[0].tag;
              response.error = aw_queue[0].error;
              response.due   = cycle + longint'($urandom_range(response_min, response_max));
              response_queue.push_back(response);
              void'(aw_queue.pop_front());
              w_beat = 0;
            end
          end
        end
      end
      @(posedge clk);
      #1;
      wr.aw_ready = rst_n && ($urandom_range(0, 99) < wr_ready_pct);
      wr.w_ready  = rst_n && ($urandom_range(0, 99) < wr_ready_pct);
      wr.b_valid  = 0;
      if (rst_n && response_queue.size() != 0 && response_queue[0].due <= cycle) begin
        wr.b_valid = 1;
        wr.b_tag   = response_queue[0].tag;
        wr.b_error = response_queue[0].error;
        void'(response_queue.pop_front());
      end
    end
  end

  // REFERENCE SOFT BUFFERS
  // Expected contents of every beat a successful write-back has defined
  beat_t expect_memory[longint];

  function automatic int stored_value(longint base, int position);
    int bit_index = position * 6;
    logic [5:0] value;
    for (int b = 0; b < 6; b++) begin
      longint addr = base + (bit_index + b) / 512;
      value[b] = expect_memory.exists(addr) ? expect_memory[addr][(bit_index+b)%512] : 1'b0;
    end
    return int'(signed'(value));
  endfunction

  function automatic int saturate(int value);
    return (value > 31) ? 31 : (value < -31) ? -31 : value;
  endfunction

  // JOB DESCRIPTION
  typedef struct {
    bit     bg2;
    int     z;
    int     blocks;
    int     k_prime;
    int     ncb;
    int     stored_span;
    int     new_span;
    bit     combine;
    bit     writeback;
    bit     skip;
    longint base;
    int     abort_block;         // block carrying cmd.abort, -1 for none
    bit     expect_dep;
    bit     expect_read_error;
    bit     expect_write_error;
    bit     expect_fail;         // the write-back may leave any data
    bit     barrier;             // start only after every earlier job is done
    bit     clear_before;        // pulse poison_clear before the job starts
  } job_t;

  typedef struct {
    llr_group_t llr;
    bit         sop;
    bit         eop;
    int         job;
    int         block;
    bit         check_values;
    bit         expect_abort;
  } expect_t;

  expect_t expect_queue      [$];
  job_t    jobs              [$];
  int      done_count        [int];
  int      dep_count         [int];
  int      read_error_count  [int];
  int      write_error_count [int];
  int      jobs_started = 0;
  int      job_in_flight = 0;

  function automatic int stride_beats(int ncb);
    return (ncb * 6 + 511) / 512;
  endfunction

  function automatic bit regions_overlap(job_t a, job_t b);
    longint a_end = a.base + longint'(a.blocks * stride_beats(a.ncb));
    longint b_end = b.base + longint'(b.blocks * stride_beats(b.ncb));
    return (a.base < b_end) && (b.base < a_end);
  endfunction

  // READS AGAINST OUTSTANDING WRITES
  // Reads are matched in order to the combining blocks driven. None may be accepted while a
  // write of its job, or of a job whose region overlaps, is outstanding, counting an AW
  // accepted in the same cycle.
  typedef struct {
    int     job;
    int     block;
    longint addr;
    int     beats;
  } read_block_t;

  read_block_t read_blocks[$];
  int read_offset = 0;
  int tag_writes[NumJobs];
  int job_of_tag[NumJobs];
  int out_job = -1;
  int out_block = -1;
  int out_position = 0;
  int packed_at_last_read = 0;  // largest write-back a block had packed at its last read

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        read_blocks.delete();
        read_offset = 0;
        foreach (tag_writes[tag]) tag_writes[tag] = 0;
      end else begin
        if (wr.aw_valid && wr.aw_ready) tag_writes[job_tag_t'(wr.aw_tag)]++;
        if (rd.req_valid && rd.req_ready) begin
          longint addr;
          int beats;
          addr  = longint'(rd.req_addr);
          beats = int'(rd.req_len) + 1;
          if (read_blocks.size() == 0) begin
            fail($sformatf("HARQ read of %h with no combining block waiting", addr));
          end else begin
            read_block_t block;
            int reader_tag;
            block = read_blocks[0];
            reader_tag = block.job % NumJobs;
            if (addr != block.addr + longint'(read_offset) ||
                read_offset + beats > block.beats) begin
              fail($sformatf(
                   "job %0d block %0d: read of %0d beats at %h out of order",
                   block.job,
                   block.block,
                   beats,
                   addr
                   ));
            end
            for (int tag = 0; tag < NumJobs; tag++) begin
              if (tag_writes[tag] == 0) continue;
              if (tag == reader_tag) begin
                fail($sformatf(
                     "job %0d block %0d: read while %0d of its writes are outstanding",
                     block.job,
                     block.block,
                     tag_writes[tag]
                     ));
              end else if (regions_overlap(jobs[job_of_tag[tag]], jobs[block.job])) begin
                fail($sformatf(
                     "job %0d block %0d: read while job %0d writes an overlapping region",
                     block.job,
                     block.block,
                     job_of_tag[tag]
                     ));
              end
            end
            read_offset += beats;
            if (read_offset >= block.beats) begin
              if (out_job == block.job && out_block == block.block) begin
                int packed_beats;
                packed_beats = (out_position * 6) / 512;
                if (packed_beats > packed_at_last_read) packed_at_last_read = packed_beats;
              end
              void'(read_blocks.pop_front());
              read_offset = 0;
            end
          end
        end
        if (wr.b_valid) tag_writes[job_tag_t'(wr.b_tag)]--;
      end
    end
  end

  function automatic int columns_of(job_t job);
    int info = job.bg2 ? 10 : 22;
    int rows = (job.new_span + 2 * job.z + job.z - 1) / job.z - info;
    int max_rows = job.bg2 ? 42 : 46;
    if (rows < 4) rows = 4;
    if (rows > max_rows) rows = max_rows;
    return info + rows;
  endfunction

  function automatic cb_cmd_t block_cmd(job_t job, int tag, int block);
    cb_cmd_t cmd;
    int stride = stride_beats(job.ncb);
    longint block_base = job.base + longint'(block * stride);
    cmd = '0;
    cmd.job = job_tag_t'(tag);
    cmd.index = CbIndexWidth'(block);
    cmd.first = (block == 0);
    cmd.last = (block == job.blocks - 1);
    cmd.skip = job.skip;
    cmd.abort = job.skip || (block == job.abort_block);
    cmd.base_graph = job.bg2;
    cmd.z = ZWidth'(job.z);
    cmd.k_prime = KWidth'(job.k_prime);
    cmd.k = KWidth'(job.bg2 ? 10 * job.z : 22 * job.z);
    cmd.ncb = NcbWidth'(job.ncb);
    cmd.harq_combine = job.combine;
    cmd.harq_writeback = job.writeback;
    cmd.stored_span = NcbWidth'(job.stored_span);
    cmd.new_span = NcbWidth'(job.new_span);
    cmd.harq_addr = addr_t'(block_base << 6);
    cmd.harq_region_end = addr_t'((job.base + longint'(job.blocks * stride)) << 6);
    return cmd;
  endfunction

  // EARLY COMMANDS
  // The abort of an llr read error is known only when the block's beats go out, so the
  // early command carries the planner's abort alone
  cb_cmd_t early_queue[$];

  initial begin
    bit handed;
    cb_next.valid = 0;
    cb_next.cmd   = '0;
    forever begin
      @(negedge clk);
      handed = cb_next.valid && cb_next.ready;
      @(posedge clk);
      #1;
      if (!rst_n) early_queue.delete();
      else if (handed) void'(early_queue.pop_front());
      cb_next.valid = rst_n && (early_queue.size() != 0);
      if (cb_next.valid) cb_next.cmd = early_queue[0];
    end
  end

  // DRIVER
  task automatic drive_beat(cb_cmd_t cmd, bit sop, bit eop, int column, int group, llr_group_t llr);
    while ($urandom_range(
        0, 99
    ) >= in_valid_pct) begin
      llr_in.valid = 0;
      @(posedge clk);
      #1;
    end
    llr_in.valid = 1;
    llr_in.sop = sop;
    llr_in.eop = eop;
    llr_in.cmd = cmd;
    llr_in.column = ColumnWidth'(column);
    llr_in.group = GroupWidth'(group);
    llr_in.llr = llr;
    forever begin
      @(negedge clk);
      if (llr_in.ready) break;
    end
    @(posedge clk);
    #1;
    llr_in.valid = 0;
  endtask

  task automatic run_job(int index);
    job_t job = jobs[index];
    int   k = job.bg2 ? 10 * job.z : 22 * job.z;
    int   columns = columns_of(job);
    int   groups = (job.z + 31) / 32;
    int   stride = stride_beats(job.ncb);
    bit   active_combine;
    bit   defines_memory;
    int   tag = index % NumJobs;
    active_combine = job.combine && !job.skip && !job.expect_dep;
    defines_memory = job.writeback && !job.skip && !job.expect_dep && !job.expect_fail;

    // Wait for the tag and any barrier
    if (index >= NumJobs) begin
      while (done_count[index-NumJobs] == 0) @(posedge clk);
    end
    if (job.barrier) begin
      for (int earlier = 0; earlier < index; earlier++) begin
        while (done_count[earlier] == 0) @(posedge clk);
      end
    end
    if (job.clear_before) begin
      #1;
      status.poison_clear = 1;
      @(posedge clk);
      #1;
      status.poison_clear = 0;
    end
    #1;

    job_in_flight = index;

    // Stored beats of later blocks may be read ahead of their llr beats
    if (active_combine && job.stored_span > 0) begin
      for (int block = 0; block < job.blocks; block++) begin
        read_block_t reads;
        reads.job   = index;
        reads.block = block;
        reads.addr  = job.base + longint'(block * stride);
        reads.beats = (job.stored_span * 6 + 511) / 512;
        read_blocks.push_back(reads);
      end
    end

    // Every command of the job is handed over ahead of its llr beats
    for (int block = 0; block < job.blocks; block++) begin
      cb_cmd_t cmd;
      cmd = block_cmd(job, tag, block);
      cmd.abort = job.skip;
      early_queue.push_back(cmd);
    end

    for (int block = 0; block < job.blocks; block++) begin
      cb_cmd_t cmd;
      longint block_base = job.base + longint'(block * stride);
      int writeback_values[];
      writeback_values = new[job.new_span];
      cmd = block_cmd(job, tag, block);

      for (int column = 0; column < columns; column++) begin
        for (int group = 0; group < groups; group++) begin
          llr_group_t llr;
          expect_t expected;
          llr = '0;
          expected.llr = '0;
          for (int lane = 0; lane < 32; lane++) begin
            int lane_in_column = group * 32 + lane;
            int bit_index = column * job.z + lane_in_column;
            int position = bit_index - 2 * job.z;
            int value = 0;
            int result;
            if (column >= 2 && lane_in_column < job.z) begin
              if (bit_index >= job.k_prime && bit_index < k) value = 31;
              else if (position < job.ncb) value = $urandom_range(0, 62) - 31;
            end
            result = value;
            if (column >= 2 && lane_in_column < job.z) begin
              if (bit_index >= job.k_prime && bit_index < k) begin
                result = 31;
              end else if (active_combine && position < job.stored_span) begin
                result = saturate(value + stored_value(block_base, position));
              end
              if (position < job.new_span) writeback_values[position] = result;
            end
            llr[lane] = LlrWidth'(value);
            expected.llr[lane] = LlrWidth'(result);
          end
          expected.sop = (column == 0 && group == 0);
          expected.eop = (column == columns - 1 && group == groups - 1);
          expected.job = index;
          expected.block = block;
          expected.check_values = !job.expect_read_error;
          expected.expect_abort = job.skip || (block == job.abort_block) ||
              (job.expect_read_error && block > 0);
          expect_queue.push_back(expected);
          drive_beat(cmd, expected.sop, expected.eop, column, group, llr);
        end
      end

      // Expected write-back of the block
      if (defines_memory) begin
        int beats = (job.new_span * 6 + 511) / 512;
        for (int beat = 0; beat < beats; beat++) begin
          beat_t data = '0;
          for (int b = 0; b < 512; b++) begin
            int position = (beat * 512 + b) / 6;
            if (position < job.new_span) begin
              data[b] = writeback_values[position][(beat*512+b)%6];
            end
          end
          expect_memory[block_base+beat] = data;
        end
      end else if (job.writeback && job.expect_fail) begin
        for (int beat = 0; beat < stride; beat++) expect_memory.delete(block_base + beat);
      end
    end
    jobs_started++;
  endtask

  // JOB RUNNER
  // Every job but the one cut by reset is driven from this one process, in the order
  // queued. A task that waits is copied into each place that calls it, and sixteen copies
  // of run_job took most of the build time.
  int run_queue[$];
  event run_request;
  event run_finished;

  initial begin
    forever begin
      while (run_queue.size() == 0) @(run_request);
      run_job(run_queue[0]);
      void'(run_queue.pop_front());
      ->run_finished;
    end
  end

  task automatic run_jobs(int first, int last);
    for (int index = first; index <= last; index++) run_queue.push_back(index);
    ->run_request;
    while (run_queue.size() != 0) @(run_finished);
  endtask

  // OUTPUT CHECK
  longint beats_out = 0;
  initial begin
    llr_out.ready = 0;
    forever begin
      @(negedge clk);
      if (rst_n && llr_out.valid && llr_out.ready) begin
        if (expect_queue.size() == 0) begin
          fail("unexpected output beat");
        end else begin
          expect_t expected;
          expected = expect_queue.pop_front();
          beats_out++;
          begin
            int z;
            int end_lane;
            z = jobs[expected.job].z;
            end_lane = (int'(llr_out.group) + 1) * 32;
            out_job = expected.job;
            out_block = expected.block;
            if (end_lane > z) end_lane = z;
            out_position = (int'(llr_out.column) - 2) * z + end_lane;
            if (out_position > jobs[expected.job].new_span) begin
              out_position = jobs[expected.job].new_span;
            end
          end
          if (llr_out.sop != expected.sop || llr_out.eop != expected.eop) begin
            fail($sformatf(
                 "job %0d block %0d: framing sop %0d eop %0d expected %0d %0d column %0d group %0d",
                 expected.job,
                 expected.block,
                 llr_out.sop,
                 llr_out.eop,
                 expected.sop,
                 expected.eop,
                 llr_out.column,
                 llr_out.group
                 ));
          end
          if (expected.check_values && llr_out.llr !== expected.llr) begin
            fail($sformatf(
                 "job %0d block %0d: values %h expected %h",
                 expected.job,
                 expected.block,
                 llr_out.llr,
                 expected.llr
                 ));
          end
          if (llr_out.sop && llr_out.cmd.abort != expected.expect_abort) begin
            fail($sformatf(
                 "job %0d block %0d: abort %0d", expected.job, expected.block, llr_out.cmd.abort));
          end
        end
      end
      @(posedge clk);
      #1;
      llr_out.ready = ($urandom_range(0, 99) < out_ready_pct);
    end
  end

  // EVENTS
  always @(negedge clk) begin
    if (rst_n && llr_in.valid && llr_in.ready && llr_in.sop && llr_in.cmd.first) begin
      job_of_tag[llr_in.cmd.job] = job_in_flight;
    end
    if (rst_n && evt.valid) begin
      int index;
      index = job_of_tag[evt.job];
      case (evt.code)
        EVT_HARQ_DONE: done_count[index]++;
        EVT_HARQ_DEP_FAIL: dep_count[index]++;
        EVT_HARQ_READ_ERROR: read_error_count[index]++;
        EVT_HARQ_WRITE_ERROR: write_error_count[index]++;
        default: fail("unknown event");
      endcase
    end
  end

  // SCENARIO
  function automatic job_t plain_job(bit bg2, int z, int blocks, longint base, int new_span);
    job_t job;
    job = '{default: 0};
    job.bg2 = bg2;
    job.z = z;
    job.blocks = blocks;
    job.k_prime = (bg2 ? 10 : 22) * z - z / 2;
    job.ncb = (bg2 ? 50 : 66) * z;
    job.new_span = new_span;
    job.writeback = 1;
    job.base = base;
    job.abort_block = -1;
    return job;
  endfunction

  function automatic job_t again(job_t first, int new_span, bit writeback);
    job_t job = first;
    job.combine = 1;
    job.stored_span = first.new_span;
    job.new_span = new_span;
    job.writeback = writeback;
    job.expect_dep = 0;
    job.expect_read_error = 0;
    job.expect_write_error = 0;
    job.expect_fail = 0;
    job.barrier = 0;
    job.clear_before = 0;
    job.abort_block = -1;
    return job;
  endfunction

  localparam longint RegionA = 64'h10000;
  localparam longint RegionB = 64'h20010;
  localparam longint RegionC = 64'h30020;
  localparam longint RegionD = 64'h40030;
  localparam longint RegionE = 64'h50000;
  localparam longint RegionF = 64'h60000;
  localparam longint RegionG = 64'h70000;
  localparam longint RegionH = 64'h80000;

  task automatic build_scenario();
    job_t job;
    job_t first_a;
    job_t first_d;
    job_t first_e;
    job_t first_f;

    // Combining and interlock on one region, then a combine without write-back
    first_a = plain_job(0, 64, 2, RegionA, 2000);
    jobs.push_back(first_a);
    job = again(first_a, 3000, 1);
    jobs.push_back(job);
    jobs.push_back(again(job, 3000, 0));

    // Full circular buffer, Z not a multiple of 32
    job = plain_job(1, 104, 1, RegionB, 5200);
    jobs.push_back(job);
    jobs.push_back(again(job, 5200, 1));

    // Smallest lifting size
    job = plain_job(1, 2, 3, RegionC, 60);
    jobs.push_back(job);
    jobs.push_back(again(job, 100, 1));

    // Read error poisons, the next combine fails, a first transmission clears
    first_d = plain_job(0, 384, 1, RegionD, 9600);
    jobs.push_back(first_d);
    job = again(first_d, 9600, 1);
    job.expect_read_error = 1;
    job.expect_fail = 1;
    jobs.push_back(job);
    read_error_addr.push_back(RegionD + 3);
    job = again(first_d, 9600, 1);
    job.expect_dep = 1;
    jobs.push_back(job);
    job = plain_job(0, 384, 1, RegionD, 12000);
    jobs.push_back(job);
    jobs.push_back(again(job, 12000, 1));

    // Write error and LLR abort poison their regions
    first_e = plain_job(0, 96, 2, RegionE, 3000);
    first_e.expect_write_error = 1;
    first_e.expect_fail = 1;
    jobs.push_back(first_e);
    write_error_addr.push_back(RegionE + 2);
    first_f = plain_job(0, 96, 2, RegionF, 3000);
    first_f.abort_block = 1;
    first_f.expect_fail = 1;
    jobs.push_back(first_f);
    job = again(first_f, 3000, 1);
    job.expect_dep = 1;
    jobs.push_back(job);
    job = again(first_e, 3000, 0);
    job.expect_dep = 1;
    jobs.push_back(job);

    // Combining from a buffer of arbitrary values still pins the fillers
    job = plain_job(0, 40, 2, RegionH, 2400);
    for (int beat = 0; beat < 2 * stride_beats(job.ncb); beat++) begin
      beat_t data;
      for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom();
      memory[RegionH+beat] = data;
      expect_memory[RegionH+beat] = data;
    end
    job.combine = 1;
    job.stored_span = 2400;
    jobs.push_back(job);

    // A skipped job touches nothing
    job = again(first_a, 3000, 1);
    job.skip = 1;
    jobs.push_back(job);

    // Seven more poisoned regions fill the table, the ninth sets the sticky flag
    for (int region = 0; region < 7; region++) begin
      job = plain_job(1, 16, 1, RegionG + region * 64, 400);
      job.expect_write_error = 1;
      job.expect_fail = 1;
      write_error_addr.push_back(RegionG + region * 64);
      jobs.push_back(job);
    end
    job = again(first_a, 3000, 0);
    job.stored_span = 3000;
    job.expect_dep = 1;
    job.barrier = 1;
    jobs.push_back(job);
    job = again(first_a, 3000, 1);
    job.stored_span = 3000;
    job.barrier = 1;
    job.clear_before = 1;
    jobs.push_back(job);
  endtask

  task automatic check_jobs(int first, int last);
    for (int index = first; index <= last; index++) begin
      job_t job = jobs[index];
      if (done_count[index] != 1)
        fail($sformatf("job %0d: %0d HARQ_DONE", index, done_count[index]));
      if ((dep_count[index] != 0) != job.expect_dep)
        fail($sformatf("job %0d: dependency event", index));
      if ((read_error_count[index] != 0) != job.expect_read_error) begin
        fail($sformatf("job %0d: read error events %0d", index, read_error_count[index]));
      end
      if ((write_error_count[index] != 0) != job.expect_write_error) begin
        fail($sformatf("job %0d: write error events %0d", index, write_error_count[index]));
      end
      if (dep_count[index] > 1 || read_error_count[index] > 1 || write_error_count[index] > 1) begin
        fail($sformatf("job %0d: repeated event", index));
      end
    end
  endtask

  task automatic wait_idle(int last);
    int waited = 0;
    while ((done_count[last] == 0 || expect_queue.size() != 0) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) fail("time-out waiting for the jobs to finish");
    repeat (50) @(posedge clk);
  endtask

  // Blocks from the one carrying abort on must leave their strides untouched
  task automatic check_suppressed();
    foreach (jobs[index]) begin
      job_t job = jobs[index];
      if (job.abort_block >= 0 && job.writeback) begin
        int stride = stride_beats(job.ncb);
        for (int block = job.abort_block; block < job.blocks; block++) begin
          for (int beat = 0; beat < stride; beat++) begin
            if (memory.exists(job.base + longint'(block * stride + beat))) begin
              fail($sformatf("job %0d block %0d written after abort", index, block));
            end
          end
        end
      end
    end
  endtask

  task automatic check_memory();
    int checked = 0;
    foreach (expect_memory[addr]) begin
      checked++;
      if (!memory.exists(addr)) fail($sformatf("beat %h never written", addr));
      else if (memory[addr] !== expect_memory[addr]) fail($sformatf("beat %h differs", addr));
    end
    if (checked < 100) fail($sformatf("only %0d write-back beats checked", checked));
  endtask

  // A first transmission fills the buffers, then a retransmission of four blocks is timed.
  // Blocks of one batch pay the read latency once. Four 297-beat blocks need two batches,
  // and the turn between them costs the first batch's write-back and both latencies.
  task automatic measure_combining(int span, longint base, int limit);
    int     first;
    job_t   job;
    longint start_cycle;
    longint start_beats;
    longint expected_beats;
    longint block_cycles;
    out_ready_pct = 100;
    in_valid_pct = 100;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    latency_min = 200;
    latency_max = 200;
    response_min = 200;
    response_max = 200;
    first = jobs.size();
    job = plain_job(0, 384, 4, base, span);
    jobs.push_back(job);
    run_jobs(first, first);
    wait_idle(first);
    job = again(job, span, 1);
    jobs.push_back(job);
    expected_beats = columns_of(job) * 12 * job.blocks;
    start_cycle = cycle;
    start_beats = beats_out;
    run_jobs(first + 1, first + 1);
    while (beats_out - start_beats < expected_beats) @(posedge clk);
    block_cycles = (cycle - start_cycle) / job.blocks;
    $display("combining, %0d stored beats a block: %0d cycles a block for %0d llr beats",
             stride_beats(span), block_cycles, columns_of(job) * 12);
    if (block_cycles > limit) begin
      fail($sformatf("combining takes %0d cycles a block, limit %0d", block_cycles, limit));
    end
    wait_idle(first + 1);
    check_jobs(first, first + 1);
    check_memory();
  endtask

  // Jobs A and B combine back to back on separate regions, and the last stored burst of A's
  // first block fails. Only A may see the error: A is poisoned, a second block of A carries
  // the abort, and B combines and writes back normally. With the spans the planner sends, B's
  // reads start only after A's last stored beat is used. With past_columns, A's stored span
  // reaches beyond its 26 columns, so its last 189 stored beats are taken after its last llr
  // beat and B reads while A's failed burst is in flight.
  task automatic read_error_own_job(longint base, int blocks_a, bit past_columns);
    int   first;
    job_t job_a;
    job_t job_b;
    job_t retry;
    int   reads_a;

    out_ready_pct = 80;
    in_valid_pct = 100;
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    latency_min = 250;
    latency_max = 300;
    // Write responses come later than any read, so A's read error is known when its
    // write-back is acknowledged and decides the poisoning
    response_min = 400;
    response_max = 600;

    job_a = plain_job(0, 384, blocks_a, base, 4000);
    job_a.combine = 1;
    job_a.stored_span = past_columns ? 66 * 384 : 4000;
    job_a.expect_read_error = 1;
    job_a.expect_fail = 1;
    job_b = plain_job(0, 384, 1, base + 64'h10000, 9600);
    job_b.combine = 1;
    job_b.stored_span = 9600;
    for (int beat = 0; beat < blocks_a * stride_beats(job_a.ncb); beat++) begin
      beat_t data;
      for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom();
      memory[job_a.base+longint'(beat)] = data;
    end
    for (int beat = 0; beat < stride_beats(job_b.ncb); beat++) begin
      beat_t data;
      for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom();
      memory[job_b.base+longint'(beat)] = data;
      expect_memory[job_b.base+longint'(beat)] = data;
    end

    // Fail the last burst of A's first block
    reads_a = (job_a.stored_span * 6 + 511) / 512;
    read_error_addr.push_back(job_a.base + longint'(reads_a) - 1);
    watched_region = job_b.base;
    watched_read_cycle = -1;
    error_return_cycle = -1;

    first = jobs.size();
    jobs.push_back(job_a);
    jobs.push_back(job_b);
    retry = again(job_a, 4000, 1);
    retry.expect_dep = 1;
    jobs.push_back(retry);
    run_jobs(first, jobs.size() - 1);

    // B's write-back is acknowledged after the retry has failed
    for (int index = first; index < jobs.size(); index++) wait_idle(index);
    check_jobs(first, jobs.size() - 1);
    check_memory();

    $display("read error of job A returned at cycle %0d, first read of job B at cycle %0d",
             error_return_cycle, watched_read_cycle);
    if (error_return_cycle < 0) fail("the failed burst of job A never returned");
    if (past_columns && (watched_read_cycle < 0 || watched_read_cycle >= error_return_cycle)) begin
      fail("job B did not read before the failed burst of job A returned");
    end
    watched_region = -1;
  endtask

  // POISON ORDER AND TRIMMING
  // B is a new TB inside A's region whose first block carries an llr read error. B has no
  // writes and is done long before A's slow B responses, yet A's clean write-back must take
  // effect first, so C, B's retransmission, fails HARQ_DEP.
  task automatic poison_order(longint base);
    int   first;
    job_t job_a;
    job_t job_b;
    job_t job;
    out_ready_pct = 100;
    in_valid_pct = 100;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    latency_min = 20;
    latency_max = 40;
    response_min = 900;
    response_max = 1000;
    first = jobs.size();
    job_a = plain_job(0, 384, 1, base, 9600);
    jobs.push_back(job_a);
    job_b = plain_job(1, 16, 1, base, 400);
    job_b.abort_block = 0;
    job_b.expect_fail = 1;
    jobs.push_back(job_b);
    job = again(job_b, 400, 1);
    job.expect_dep = 1;
    jobs.push_back(job);
    run_jobs(first, jobs.size() - 1);
    wait_idle(jobs.size() - 1);
    response_min = 20;
    response_max = 60;

    // A clean first transmission on the process clears it
    job = plain_job(0, 384, 1, base, 9600);
    jobs.push_back(job);
    jobs.push_back(again(job, 9600, 1));
    run_jobs(first + 3, jobs.size() - 1);
    wait_idle(jobs.size() - 1);
    check_jobs(first, jobs.size() - 1);
  endtask

  // A smaller clean TB trims a poisoned region at either end, or splits it in two
  task automatic poison_trimming(longint base, longint split_base);
    int first;
    job_t job;
    job_t part;
    longint stride;
    first = jobs.size();
    stride = longint'(stride_beats(66 * 384));

    // Four poisoned blocks, the first two written again cleanly, then blocks 3 and 4
    job = plain_job(0, 384, 4, base, 9600);
    job.expect_write_error = 1;
    job.expect_fail = 1;
    write_error_addr.push_back(base + 2 * stride + 1);
    jobs.push_back(job);
    part = plain_job(0, 384, 2, base, 9600);
    jobs.push_back(part);
    jobs.push_back(again(part, 9600, 1));
    part = plain_job(0, 384, 2, base + 3 * stride, 9600);
    jobs.push_back(part);
    jobs.push_back(again(part, 9600, 0));
    job = again(plain_job(0, 384, 1, base + 2 * stride, 9600), 9600, 0);
    job.expect_dep = 1;
    jobs.push_back(job);

    // Blocks 1 and 2 of a poisoned four-block region written cleanly leave two entries
    stride = longint'(stride_beats(50 * 16));
    job = plain_job(1, 16, 4, split_base, 400);
    job.expect_write_error = 1;
    job.expect_fail = 1;
    write_error_addr.push_back(split_base);
    jobs.push_back(job);
    part = plain_job(1, 16, 2, split_base + stride, 400);
    jobs.push_back(part);
    jobs.push_back(again(part, 400, 1));
    job = again(plain_job(1, 16, 1, split_base, 400), 400, 0);
    job.expect_dep = 1;
    jobs.push_back(job);
    job = again(plain_job(1, 16, 1, split_base + 3 * stride, 400), 400, 0);
    job.expect_dep = 1;
    jobs.push_back(job);

    run_jobs(first, jobs.size() - 1);
    wait_idle(jobs.size() - 1);
    check_jobs(first, jobs.size() - 1);
    check_memory();
  endtask

  // SEQUENCE
  initial begin
    int sticky_seen;
    llr_in.valid = 0;
    llr_in.sop = 0;
    llr_in.eop = 0;
    llr_in.cmd = '0;
    llr_in.column = '0;
    llr_in.group = '0;
    llr_in.llr = '0;
    status.poison_clear = 0;
    sticky_seen = 0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;

    // Functional scenario under back-pressure
    build_scenario();
    fork
      begin
        run_jobs(0, jobs.size() - 1);
      end
      begin
        while (jobs_started < jobs.size()) begin
          @(posedge clk);
          if (status.poison_sticky) sticky_seen = 1;
        end
      end
    join
    wait_idle(jobs.size() - 1);
    check_jobs(0, jobs.size() - 1);
    check_memory();
    check_suppressed();
    if (!sticky_seen) fail("sticky flag never set");
    if (status.poison_sticky) fail("sticky flag still set after the clear");

    poison_order(64'hA00000);
    poison_trimming(64'hB00000, 64'hC00000);

    // Read error on the last stored burst of a block with the next job right behind
    read_error_own_job(64'h800000, 1, 0);
    read_error_own_job(64'h820000, 1, 1);
    read_error_own_job(64'h840000, 2, 0);

    // Throughput of first transmissions with write-back
    begin
      int first;
      longint start_cycle;
      longint start_beats;
      longint expected_beats;
      real rate;
      first = jobs.size();
      expected_beats = 0;
      out_ready_pct = 100;
      in_valid_pct = 100;
      rd_ready_pct = 100;
      wr_ready_pct = 100;
      latency_min = 150;
      latency_max = 200;
      response_min = 150;
      response_max = 200;
      for (int block = 0; block < 6; block++) begin
        job_t job;
        job = plain_job(0, 384, 1, 64'h100000 + block * 512, 9600);
        jobs.push_back(job);
        expected_beats += columns_of(job) * 12;
      end
      start_cycle = cycle;
      start_beats = beats_out;
      run_jobs(first, jobs.size() - 1);
      while (beats_out - start_beats < expected_beats) @(posedge clk);
      rate = real'(expected_beats) / real'(cycle - start_cycle);
      $display("throughput: %0d beats in %0d cycles, %.3f beats a cycle", expected_beats,
               cycle - start_cycle, rate);
      if (rate < 0.95) fail("first transmissions do not stream at one beat a cycle");
      wait_idle(jobs.size() - 1);
      check_jobs(first, jobs.size() - 1);
      check_memory();
    end

    // Full circular buffers of 297 stored beats, long reads and slow responses
    begin
      int   first;
      job_t job;
      out_ready_pct = 80;
      in_valid_pct = 85;
      wr_ready_pct = 70;
      latency_min = 250;
      latency_max = 320;
      response_min = 400;
      response_max = 600;
      packed_at_last_read = 0;
      // Stored beats are requested well ahead of the llr beats, so only a read port that
      // rarely takes a request leaves the last read of a block behind its write-back
      rd_ready_pct = 1;
      first = jobs.size();
      job = plain_job(0, 384, 2, 64'h400000, 66 * 384);
      jobs.push_back(job);
      job = again(job, 66 * 384, 1);
      jobs.push_back(job);
      jobs.push_back(again(job, 66 * 384, 1));
      run_jobs(first, jobs.size() - 1);
      wait_idle(jobs.size() - 1);
      check_jobs(first, jobs.size() - 1);
      check_memory();
      rd_ready_pct = 70;
      $display("297-beat blocks: %0d write-back beats packed before a block's last read",
               packed_at_last_read);
      if (packed_at_last_read < 160) begin
        fail("the write-back never had to wait long for the reads of its block");
      end
    end

    // Cycles a combining block takes, read latency and responses of 200 cycles
    measure_combining(9600, 64'h500000, 420);
    measure_combining(66 * 384, 64'h600000, 1200);

    // Reset in mid-traffic, then a job whose first beat meets the first cycle after reset
    begin
      int killed;
      longint region = 64'h200000;
      out_ready_pct = 80;
      rd_ready_pct = 70;
      wr_ready_pct = 70;
      latency_min = 10;
      latency_max = 60;
      response_min = 10;
      response_max = 60;
      killed = jobs.size();
      jobs.push_back(plain_job(0, 384, 2, region, 9600));
      fork
        run_job(killed);
      join_none
      repeat (700) @(posedge clk);
      #1;
      rst_n = 0;
      disable fork;
      llr_in.valid = 0;
      repeat (4) @(posedge clk);
      expect_queue.delete();
      for (longint beat = 0; beat < 2 * stride_beats(66 * 384); beat++) begin
        expect_memory.delete(region + beat);
      end
      if (evt.valid || llr_out.valid || rd.req_valid || wr.aw_valid || wr.w_valid) begin
        fail("a port is active in reset");
      end
      #1;
      rst_n = 1;
      jobs.push_back(plain_job(1, 208, 2, 64'h300000, 9000));
      jobs.push_back(again(jobs[jobs.size()-1], 10400, 1));
      in_valid_pct = 100;
      run_jobs(killed + 1, killed + 1);
      in_valid_pct = 85;
      run_jobs(killed + 2, killed + 2);
      wait_idle(jobs.size() - 1);
      check_jobs(killed + 1, jobs.size() - 1);
      check_memory();
    end

    if (errors != 0) $fatal(1, "test-harq: %0d errors", errors);
    $display("test-harq: 1 passed, 0 failed");
    $finish;
  end

  // A clean run ends near 510,000, so a hang stops at about four times that
  initial begin
    #2000000;
    $fatal(1, "test-harq: simulation time-out");
  end

endmodule
