// Two-stage ranking of the sixteen candidate metrics, keeping the best eight.
module sfec_pscl_sort
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         issue,
    input  logic                         issue_fork,
    input  cost_t                        issue_metric   [Candidates],
    input  logic    [    Candidates-1:0] issue_valid,
    output logic                         commit,
    output logic                         commit_fork,
    output logic    [         Paths-1:0] survivor_valid,
    output logic    [CandidateWidth-1:0] survivor_source[     Paths],
    output metric_t                      survivor_metric[     Paths]
);

  // Balanced adder tree, so the count does not become a chain of increments.
  function automatic logic [CandidateWidth:0] ones_count(logic [Candidates-1:0] bits);
    logic [CandidateWidth:0] sums[CandidateWidth+1][Candidates];
    for (int unsigned index = 0; index < Candidates; index++) begin
      sums[0][index] = (CandidateWidth + 1)'(bits[index]);
    end
    for (int unsigned level = 1; level <= CandidateWidth; level++) begin
      for (int unsigned index = 0; index < Candidates; index++) begin
        sums[level][index] = '0;
        if (index < (Candidates >> level)) begin
          sums[level][index] = sums[level-1][2*index] + sums[level-1][2*index+1];
        end
      end
    end
    return sums[CandidateWidth][0];
  endfunction

  // CANDIDATES
  logic                   rank_stage;
  logic                   rank_fork;
  cost_t                  rank_metric[Candidates];
  logic  [Candidates-1:0] rank_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_stage <= 1'b0;
    end else begin
      rank_stage <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rank_fork   <= issue_fork;
      rank_metric <= issue_metric;
      rank_valid  <= issue_valid;
    end
  end

  // RANKS
  // Candidate j is ahead of i when it is valid and has a smaller metric, or an equal
  // metric and a lower number.
  logic [CandidateWidth:0] rank[Candidates];

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      logic [Candidates-1:0] ahead;
      ahead = '0;
      for (int unsigned other = 0; other < Candidates; other++) begin
        ahead[other] = (other != candidate) && rank_valid[other] &&
            (!rank_valid[candidate] || (rank_metric[other] < rank_metric[candidate]) ||
             ((rank_metric[other] == rank_metric[candidate]) && (other < candidate)));
      end
      rank[candidate] = ones_count(ahead);
    end
  end

  logic                     select_stage;
  logic                     select_fork;
  cost_t                    select_metric[Candidates];
  logic  [  Candidates-1:0] select_valid;
  logic  [CandidateWidth:0] select_rank  [Candidates];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_stage <= 1'b0;
    end else begin
      select_stage <= rank_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (rank_stage) begin
      select_fork   <= rank_fork;
      select_metric <= rank_metric;
      select_valid  <= rank_valid;
      select_rank   <= rank;
    end
  end

  // SURVIVORS
  cost_t smallest;

  always_comb begin
    smallest = '0;
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      if (select_valid[candidate] && (select_rank[candidate] == '0)) begin
        smallest = select_metric[candidate];
      end
    end
  end

  always_comb begin
    for (int unsigned survivor = 0; survivor < Paths; survivor++) begin
      cost_t chosen;
      cost_t difference;
      chosen = '0;
      survivor_valid[survivor] = 1'b0;
      survivor_source[survivor] = '0;
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        if (select_fork ? (select_valid[candidate] &&
                           (select_rank[candidate] == (CandidateWidth + 1)'(survivor)))
                        : (candidate == 2 * survivor)) begin
          chosen = select_metric[candidate];
          survivor_valid[survivor] = select_valid[candidate];
          survivor_source[survivor] = CandidateWidth'(candidate);
        end
      end
      difference = chosen - smallest;
      survivor_metric[survivor] = (difference > cost_t'({PathMetricWidth{1'b1}})) ?
          '1 : PathMetricWidth'(difference);
    end
  end

  assign commit = select_stage;
  assign commit_fork = select_fork;

endmodule
