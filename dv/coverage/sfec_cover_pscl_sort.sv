module sfec_cover_pscl_sort
  import sfec_pkg::*;
  import sfec_pscl_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       commit,
    input logic                       fork_step,
    input cost_t                      metric         [Candidates],
    input logic  [    Candidates-1:0] valid,
    input logic  [  CandidateWidth:0] rank           [Candidates],
    input cost_t                      smallest,
    input logic  [         Paths-1:0] survivor_valid,
    input logic  [CandidateWidth-1:0] survivor_source[     Paths]
);

  logic boundary_tie;
  logic saturated;

  // Equal metrics on both sides of the cut decide survival by candidate number alone
  always_comb begin
    boundary_tie = 1'b0;
    for (int unsigned last = 0; last < Candidates; last++) begin
      for (int unsigned first = 0; first < Candidates; first++) begin
        boundary_tie |= valid[last] && valid[first]
            && rank[last] == (CandidateWidth + 1)'(Paths - 1) && rank[first] == (CandidateWidth + 1)'(Paths)
            && metric[last] == metric[first];
      end
    end
  end

  always_comb begin
    saturated = 1'b0;
    for (int unsigned path = 0; path < Paths; path++) begin
      saturated |= survivor_valid[path]
          && (metric[survivor_source[path]] - smallest) > cost_t'({PathMetricWidth{1'b1}});
    end
  end

  c_pscl_sort_tie :
  cover property (@(posedge clk) disable iff (!rst_n) commit && fork_step && boundary_tie);

  c_pscl_metric_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) commit && saturated);

endmodule
