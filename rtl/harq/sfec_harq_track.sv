// Interlock entries, poison table, per-job write accounting and job events of the HARQ unit.
module sfec_harq_track
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRONT QUERY
    // Results follow one cycle after the region of the waiting block
    input  job_tag_t                 query_job,
    input  beat_addr_t               query_start,
    input  beat_addr_t               query_end,
    output logic                     older_overlap,
    output logic                     poison_hit,
    output logic                     poison_sticky,
    output logic       [NumJobs-1:0] job_writes_busy,
    output logic       [NumJobs-1:0] job_read_error,
    output logic       [NumJobs-1:0] job_error,

    // JOB START
    input logic     start_valid,
    input job_tag_t start_job,
    input logic     start_abort,
    input logic     alloc_valid,
    input logic     alloc_combine,

    // BLOCK STREAM
    input logic     block_valid,
    input job_tag_t block_job,
    input logic     block_abort,
    input logic     dep_valid,
    input logic     write_run_valid,

    // BLOCK END
    input logic     last_valid,
    input job_tag_t last_job,

    // MEMORY TRAFFIC
    input logic     read_error_valid,
    input job_tag_t read_error_job,
    input logic     burst_issue_valid,
    input job_tag_t burst_issue_job,
    input logic     run_done_valid,
    input job_tag_t run_done_job,
    input logic     response_valid,
    input job_tag_t response_job,
    input logic     response_error,

    input logic              poison_clear,
          sfec_evt_if.source evt
);

  localparam int unsigned RunCountWidth = CbIndexWidth + 1;
  localparam int unsigned OutstandingWidth = $clog2(MaxWriteBursts + 1);

  typedef struct packed {
    beat_addr_t start;
    beat_addr_t finish;
  } region_t;

  function automatic logic overlaps(region_t a, region_t b);
    return (a.start < b.finish) && (b.start < a.finish);
  endfunction

  // JOB STATE
  logic     [         NumJobs-1:0] entry_valid_q;
  region_t                         entry_region_q     [      NumJobs];
  logic     [         NumJobs-1:0] entry_combine_q;
  logic     [         NumJobs-1:0] last_passed_q;
  logic     [   RunCountWidth-1:0] runs_q             [      NumJobs];
  logic     [OutstandingWidth-1:0] outstanding_q      [      NumJobs];
  logic     [         NumJobs-1:0] error_q;
  logic     [         NumJobs-1:0] read_error_q;
  logic     [         NumJobs-1:0] write_error_q;

  // POISON TABLE
  logic     [   PoisonEntries-1:0] poison_valid_q;
  region_t                         poison_region_q    [PoisonEntries];
  logic                            sticky_q;

  // PENDING EVENTS
  logic     [         NumJobs-1:0] pending_read_q;
  logic     [         NumJobs-1:0] pending_write_q;
  logic     [         NumJobs-1:0] pending_dep_q;
  logic     [         NumJobs-1:0] pending_done_q;

  region_t                         query_region;
  logic     [         NumJobs-1:0] query_overlap_q;
  logic                            older_q;
  logic     [         NumJobs-1:0] blockers_q         [      NumJobs];
  logic     [         NumJobs-1:0] releasable;
  logic     [         NumJobs-1:0] release_onehot;
  logic                            release_any;
  job_tag_t                        release_job;

  // POISON UPDATE
  logic     [   PoisonEntries-1:0] poison_free_onehot;
  logic                            apply_valid_q;
  logic                            apply_insert_q;
  region_t                         apply_region_q;

  assign query_region = '{start: query_start, finish: query_end};

  // QUERY
  // A release or table update in progress counts as an older overlap, so the poison check
  // of a waiting block never sees the table before a released entry has taken effect.
  always_ff @(posedge clk) begin
    logic hit;
    logic [NumJobs-1:0] overlap;
    hit = 1'b0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      overlap[job] = entry_valid_q[job] && (job_tag_t'(job) != query_job) &&
          overlaps(entry_region_q[job], query_region);
    end
    for (int unsigned slot = 0; slot < PoisonEntries; slot++) begin
      if (poison_valid_q[slot] && overlaps(poison_region_q[slot], query_region)) begin
        hit = 1'b1;
      end
    end
    query_overlap_q <= overlap;
    older_q <= (overlap != '0) || release_any || apply_valid_q;
    poison_hit <= hit;
  end

  assign older_overlap = older_q;
  assign poison_sticky = sticky_q;
  assign job_read_error = read_error_q;
  assign job_error = error_q;

  // RELEASE
  // An entry leaves only after every older entry that overlapped it when it was made, so
  // poison decisions take effect in ring order whatever order the B responses come in.
  // Tags wrap, so age is kept as a blocker set per entry rather than read from the tag.
  // The overlap is registered a cycle before the entry is made, so it is masked with the
  // entries still valid. An entry released in that cycle would otherwise stay a blocker, and
  // a later job that takes its tag and overlaps this entry would wait on it forever.
  always_comb begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      job_writes_busy[job] = (runs_q[job] != '0) || (outstanding_q[job] != '0);
      releasable[job] = entry_valid_q[job] && last_passed_q[job] && !job_writes_busy[job] &&
          ((blockers_q[job] & entry_valid_q) == '0) && !apply_valid_q;
    end
  end

  always_comb begin
    release_onehot = releasable & (~releasable + 1'b1);
    release_any = (releasable != '0);
    release_job = '0;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      if (release_onehot[job]) begin
        release_job = job_tag_t'(job);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      if (!rst_n) begin
        blockers_q[job] <= '0;
      end else if (alloc_valid && (start_job == job_tag_t'(job))) begin
        blockers_q[job] <= query_overlap_q & entry_valid_q & ~release_onehot;
      end else begin
        blockers_q[job] <= blockers_q[job] & ~release_onehot;
      end
    end
  end

  // POISON TABLE
  // A released entry is applied one cycle later. A clean write-back may have to split
  // several entries that hold its region strictly inside, one a cycle, so the update stays
  // until no such entry is left or its split budget is spent. The budget is the number of
  // entries free before the update, so an entry dropped by the same write-back never
  // takes an upper part.
  localparam int unsigned BudgetWidth = $clog2(PoisonEntries + 1);

  logic                        apply_first_q;
  logic    [  BudgetWidth-1:0] split_budget_q;
  logic    [  BudgetWidth-1:0] split_budget;
  logic    [PoisonEntries-1:0] covered;
  logic    [PoisonEntries-1:0] lower_cut;
  logic    [PoisonEntries-1:0] upper_cut;
  logic    [PoisonEntries-1:0] splitting;
  logic    [PoisonEntries-1:0] split_onehot;
  logic    [PoisonEntries-1:0] free_onehot;
  logic    [PoisonEntries-1:0] table_valid;
  logic                        split_now;
  logic                        split_more;
  logic                        split_blocked;
  region_t                     split_upper;

  always_comb begin
    for (int unsigned slot = 0; slot < PoisonEntries; slot++) begin
      logic below;
      logic above;
      below = poison_region_q[slot].start < apply_region_q.start;
      above = poison_region_q[slot].finish > apply_region_q.finish;
      covered[slot] = poison_valid_q[slot] && !below && !above;
      lower_cut[slot] = poison_valid_q[slot] && below && !above &&
          overlaps(poison_region_q[slot], apply_region_q);
      upper_cut[slot] = poison_valid_q[slot] && !below && above &&
          overlaps(poison_region_q[slot], apply_region_q);
      splitting[slot] = poison_valid_q[slot] && below && above;
    end
    split_onehot = splitting & (~splitting + 1'b1);
    table_valid  = poison_valid_q & ~covered;
    free_onehot  = ~table_valid & (table_valid + 1'b1);
    split_budget = split_budget_q;
    if (apply_first_q) begin
      split_budget = '0;
      for (int unsigned slot = 0; slot < PoisonEntries; slot++) begin
        split_budget = split_budget + BudgetWidth'(!poison_valid_q[slot]);
      end
    end
    split_now = (splitting != '0) && (split_budget != '0);
    split_more = (splitting & ~split_onehot) != '0;
    split_blocked = (splitting != '0) && (split_budget == '0);
    split_upper = '{start: apply_region_q.finish, finish: '0};
    for (int unsigned slot = 0; slot < PoisonEntries; slot++) begin
      if (split_onehot[slot]) begin
        split_upper.finish = poison_region_q[slot].finish;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_first_q <= 1'b0;
    end else begin
      apply_first_q <= release_any;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid_q <= 1'b0;
    end else if (release_any) begin
      apply_valid_q <= error_q[release_job] || !entry_combine_q[release_job];
    end else if (apply_valid_q && (apply_insert_q || poison_clear || !split_now || !split_more)) begin
      apply_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (release_any) begin
      apply_insert_q <= error_q[release_job];
      apply_region_q <= entry_region_q[release_job];
    end
    split_budget_q <= split_budget - BudgetWidth'(split_now);
  end

  // A decision applied in the cycle of a clear acts on the emptied table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_valid_q <= '0;
      sticky_q <= 1'b0;
    end else if (poison_clear) begin
      poison_valid_q <= (apply_valid_q && apply_insert_q) ? PoisonEntries'(1) : '0;
      sticky_q <= 1'b0;
    end else if (apply_valid_q && apply_insert_q) begin
      if (poison_free_onehot != '0) begin
        poison_valid_q <= poison_valid_q | poison_free_onehot;
      end else begin
        sticky_q <= 1'b1;
      end
    end else if (apply_valid_q) begin
      poison_valid_q <= table_valid | (split_now ? free_onehot : '0);
      if (split_blocked) begin
        sticky_q <= 1'b1;
      end
    end
  end

  always_comb begin
    poison_free_onehot = ~poison_valid_q & (poison_valid_q + 1'b1);
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < PoisonEntries; slot++) begin
      if (apply_valid_q && apply_insert_q) begin
        if (poison_clear ? (slot == 0) : poison_free_onehot[slot]) begin
          poison_region_q[slot] <= apply_region_q;
        end
      end else if (apply_valid_q && !poison_clear) begin
        if (lower_cut[slot] || (split_now && split_onehot[slot])) begin
          poison_region_q[slot].finish <= apply_region_q.start;
        end else if (upper_cut[slot]) begin
          poison_region_q[slot].start <= apply_region_q.finish;
        end else if (split_now && free_onehot[slot]) begin
          poison_region_q[slot] <= split_upper;
        end
      end
    end
  end

  // ENTRIES AND COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      last_passed_q <= '0;
      error_q <= '0;
      read_error_q <= '0;
      write_error_q <= '0;
      for (int unsigned job = 0; job < NumJobs; job++) begin
        runs_q[job] <= '0;
        outstanding_q[job] <= '0;
      end
    end else begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        logic starting;
        starting = start_valid && (start_job == job_tag_t'(job));

        if (starting) begin
          error_q[job] <= start_abort;
          read_error_q[job] <= 1'b0;
          write_error_q[job] <= 1'b0;
          last_passed_q[job] <= 1'b0;
        end else begin
          if ((block_valid && block_abort && (block_job == job_tag_t'(job))) ||
              (read_error_valid && (read_error_job == job_tag_t'(job))) ||
              (response_valid && response_error && (response_job == job_tag_t'(job)))) begin
            error_q[job] <= 1'b1;
          end
          if (read_error_valid && (read_error_job == job_tag_t'(job))) begin
            read_error_q[job] <= 1'b1;
          end
          if (response_valid && response_error && (response_job == job_tag_t'(job))) begin
            write_error_q[job] <= 1'b1;
          end
          if (last_valid && (last_job == job_tag_t'(job)) && entry_valid_q[job]) begin
            last_passed_q[job] <= 1'b1;
          end else if (release_onehot[job]) begin
            last_passed_q[job] <= 1'b0;
          end
        end

        if (alloc_valid && (start_job == job_tag_t'(job))) begin
          entry_valid_q[job] <= 1'b1;
        end else if (release_onehot[job]) begin
          entry_valid_q[job] <= 1'b0;
        end

        runs_q[job] <= runs_q[job] +
            RunCountWidth'(block_valid && write_run_valid && (block_job == job_tag_t'(job))) -
            RunCountWidth'(run_done_valid && (run_done_job == job_tag_t'(job)));
        outstanding_q[job] <= outstanding_q[job] +
            OutstandingWidth'(burst_issue_valid && (burst_issue_job == job_tag_t'(job))) -
            OutstandingWidth'(response_valid && (response_job == job_tag_t'(job)));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      if (alloc_valid && (start_job == job_tag_t'(job))) begin
        entry_region_q[job]  <= query_region;
        entry_combine_q[job] <= alloc_combine;
      end
    end
  end

  // EVENTS
  // Errors and the dependency failure of a job leave before its HARQ_DONE
  logic       [NumJobs-1:0] set_read;
  logic       [NumJobs-1:0] set_write;
  logic       [NumJobs-1:0] set_dep;
  logic       [NumJobs-1:0] set_done;
  logic       [NumJobs-1:0] any_error;
  logic       [NumJobs-1:0] error_pick;
  logic       [NumJobs-1:0] done_pick;
  logic                     evt_valid_q;
  job_tag_t                 evt_job_q;
  job_event_e               evt_code_q;
  job_tag_t                 pick_job;
  job_event_e               pick_code;
  logic                     pick_valid;

  always_comb begin
    for (int unsigned job = 0; job < NumJobs; job++) begin
      set_read[job] = read_error_valid && (read_error_job == job_tag_t'(job)) && !read_error_q[job];
      set_write[job] = response_valid && response_error &&
          (response_job == job_tag_t'(job)) && !write_error_q[job];
      set_dep[job] = block_valid && dep_valid && (block_job == job_tag_t'(job));
      set_done[job] = (last_valid && (last_job == job_tag_t'(job)) && !entry_valid_q[job]) ||
          release_onehot[job];
    end
  end

  assign any_error  = pending_read_q | pending_write_q | pending_dep_q;
  assign error_pick = any_error & (~any_error + 1'b1);
  assign done_pick  = (any_error == '0) ? (pending_done_q & (~pending_done_q + 1'b1)) : '0;

  always_comb begin
    pick_valid = (any_error != '0) || (pending_done_q != '0);
    pick_job   = '0;
    pick_code  = EVT_HARQ_DONE;
    for (int unsigned job = 0; job < NumJobs; job++) begin
      if (error_pick[job] || done_pick[job]) begin
        pick_job = job_tag_t'(job);
      end
    end
    if (any_error != '0) begin
      if (pending_read_q[pick_job]) begin
        pick_code = EVT_HARQ_READ_ERROR;
      end else if (pending_write_q[pick_job]) begin
        pick_code = EVT_HARQ_WRITE_ERROR;
      end else begin
        pick_code = EVT_HARQ_DEP_FAIL;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_read_q <= '0;
      pending_write_q <= '0;
      pending_dep_q <= '0;
      pending_done_q <= '0;
      evt_valid_q <= 1'b0;
      evt_job_q <= '0;
      evt_code_q <= EVT_HARQ_DONE;
    end else begin
      for (int unsigned job = 0; job < NumJobs; job++) begin
        logic picked;
        picked = pick_valid && (pick_job == job_tag_t'(job));
        pending_read_q[job] <= set_read[job] ||
            (pending_read_q[job] && !(picked && (pick_code == EVT_HARQ_READ_ERROR)));
        pending_write_q[job] <= set_write[job] ||
            (pending_write_q[job] && !(picked && (pick_code == EVT_HARQ_WRITE_ERROR)));
        pending_dep_q[job] <= set_dep[job] ||
            (pending_dep_q[job] && !(picked && (pick_code == EVT_HARQ_DEP_FAIL)));
        pending_done_q[job] <= set_done[job] ||
            (pending_done_q[job] && !(picked && (pick_code == EVT_HARQ_DONE)));
      end
      evt_valid_q <= pick_valid;
      evt_job_q   <= pick_job;
      evt_code_q  <= pick_code;
    end
  end

  assign evt.valid = evt_valid_q;
  assign evt.job   = evt_job_q;
  assign evt.code  = evt_code_q;

endmodule
