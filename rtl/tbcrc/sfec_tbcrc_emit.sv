// Issues the code-block commands of planned TBs in order, one a cycle.
module sfec_tbcrc_emit
  import sfec_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           plan_valid,
    output logic                           plan_ready,
    input  tb_plan_t                       plan,
    input  logic             [NumJobs-1:0] job_error,
           sfec_cb_if.source               cb,
    output logic                           sent_valid,
    output job_tag_t                       sent_job
);

  tb_plan_t                      plan_q;
  logic                          active_q;
  logic     [  CbIndexWidth-1:0] index_q;
  logic                          cmd_valid_q;
  cb_cmd_t                       cmd_q;
  logic                          load;
  logic                          last_block;
  logic     [CodedBitsWidth-1:0] e_block;
  logic                          failed;

  // BLOCK SELECTION
  assign last_block = (index_q == plan_q.num_cb - 1'b1);
  assign e_block = (index_q <= plan_q.last_short) ? plan_q.e_short : plan_q.e_long;
  assign failed = job_error[plan_q.job];
  assign load = active_q && (!cmd_valid_q || cb.ready);
  assign plan_ready = !active_q;

  // BLOCK WALK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (plan_valid && plan_ready) begin
      active_q <= 1'b1;
    end else if (load && last_block) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (plan_valid && plan_ready) begin
      index_q <= '0;
    end else if (load) begin
      index_q <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_valid && plan_ready) begin
      plan_q <= plan;
    end else if (load) begin
      plan_q.llr_addr  <= plan_q.llr_addr + addr_t'(e_block);
      plan_q.harq_addr <= plan_q.harq_addr + addr_t'(plan_q.harq_stride_bytes);
    end
  end

  // COMMAND REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (load) begin
      cmd_valid_q <= 1'b1;
    end else if (cb.ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cmd_q.job             <= plan_q.job;
      cmd_q.index           <= index_q;
      cmd_q.first           <= (index_q == '0);
      cmd_q.last            <= last_block;
      cmd_q.skip            <= failed;
      cmd_q.abort           <= failed;
      cmd_q.base_graph      <= plan_q.base_graph;
      cmd_q.z               <= plan_q.z;
      cmd_q.z_set           <= plan_q.z_set;
      cmd_q.k_prime         <= plan_q.k_prime;
      cmd_q.k               <= plan_q.k;
      cmd_q.ncb             <= plan_q.ncb;
      cmd_q.k0              <= plan_q.k0;
      cmd_q.e               <= e_block;
      cmd_q.qm              <= plan_q.qm;
      cmd_q.rows            <= plan_q.rows;
      cmd_q.max_iter        <= plan_q.max_iter;
      cmd_q.early_term      <= plan_q.early_term;
      cmd_q.crc_sel         <= plan_q.crc_sel;
      cmd_q.harq_combine    <= plan_q.harq_combine;
      cmd_q.harq_writeback  <= plan_q.harq_writeback;
      cmd_q.stored_span     <= plan_q.stored_span;
      cmd_q.new_span        <= plan_q.new_span;
      cmd_q.llr_addr        <= plan_q.llr_addr;
      cmd_q.harq_addr       <= plan_q.harq_addr;
      cmd_q.harq_region_end <= plan_q.harq_region_end;
    end
  end

  assign cb.valid = cmd_valid_q;
  assign cb.cmd = cmd_q;

  // JOB SENT
  assign sent_valid = load && last_block;
  assign sent_job = plan_q.job;

endmodule
