// Outputs of the HARQ merge and of its planted-fault copy compared from reset.
module sfec_harq_merge_miter
  import sfec_pkg::*;
  import sfec_harq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       plan_valid,
    input harq_plan_t plan,
    input logic       stored_valid,
    input beat_t      stored_data,
    input logic       pack_ready,
    input logic       out_ready
);

  // DESIGNS
  logic       gold_plan_ready;
  logic       gold_stored_ready;
  logic       gold_pack_valid;
  beat_t      gold_pack_data;
  logic       gold_last_valid;
  job_tag_t   gold_last_job;
  logic       gate_plan_ready;
  logic       gate_stored_ready;
  logic       gate_pack_valid;
  beat_t      gate_pack_data;
  logic       gate_last_valid;
  job_tag_t   gate_last_job;
  harq_beat_t gold_out;
  harq_beat_t gate_out;

  sfec_llr_if gold_llr ();
  sfec_llr_if gate_llr ();

  assign gold_llr.ready = out_ready;
  assign gate_llr.ready = out_ready;
  assign gold_out = '{
          sop: gold_llr.sop,
          eop: gold_llr.eop,
          cmd: gold_llr.cmd,
          column: gold_llr.column,
          group: gold_llr.group,
          llr: gold_llr.llr
      };
  assign gate_out = '{
          sop: gate_llr.sop,
          eop: gate_llr.eop,
          cmd: gate_llr.cmd,
          column: gate_llr.column,
          group: gate_llr.group,
          llr: gate_llr.llr
      };

  sfec_harq_merge u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .plan_valid  (plan_valid),
      .plan_ready  (gold_plan_ready),
      .plan        (plan),
      .stored_valid(stored_valid),
      .stored_ready(gold_stored_ready),
      .stored_data (stored_data),
      .pack_valid  (gold_pack_valid),
      .pack_ready  (pack_ready),
      .pack_data   (gold_pack_data),
      .last_valid  (gold_last_valid),
      .last_job    (gold_last_job),
      .llr_out     (gold_llr)
  );

  sfec_harq_merge_mutant u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .plan_valid  (plan_valid),
      .plan_ready  (gate_plan_ready),
      .plan        (plan),
      .stored_valid(stored_valid),
      .stored_ready(gate_stored_ready),
      .stored_data (stored_data),
      .pack_valid  (gate_pack_valid),
      .pack_ready  (pack_ready),
      .pack_data   (gate_pack_data),
      .last_valid  (gate_last_valid),
      .last_job    (gate_last_job),
      .llr_out     (gate_llr)
  );

  // ENVIRONMENT
  // The plan stream is framed from reset on, as sfec_harq_chk asserts (a_plan_framed)
  logic start_q = 1'b1;
  logic in_block_q;
  logic plan_take;

  assign plan_take = plan_valid && gold_plan_ready;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    if (!rst_n) begin
      in_block_q <= 1'b0;
    end else if (plan_take) begin
      in_block_q <= !plan.beat.eop;
    end
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    if (rst_n && plan_valid && !in_block_q) assume (plan.beat.sop);
  end

  // PROPERTIES
  // Every output equals the original's. The pack register differs only until the first
  // block starts, which clears it in both.
  logic started_q;
  logic out_started_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      out_started_q <= 1'b0;
    end else begin
      if (plan_take && plan.beat.sop) started_q <= 1'b1;
      if (gold_llr.valid && out_ready && gold_llr.sop) out_started_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !start_q) begin
      assert (gold_plan_ready == gate_plan_ready);
      assert (gold_stored_ready == gate_stored_ready);
      assert (gold_pack_valid == gate_pack_valid);
      assert (!gold_pack_valid || gold_pack_data == gate_pack_data);
      assert (gold_last_valid == gate_last_valid);
      assert (!gold_last_valid || gold_last_job == gate_last_job);
      assert (gold_llr.valid == gate_llr.valid);
      assert (!gold_llr.valid || gold_out == gate_out);

      // Induction helpers
      assert (u_gold.state_q == u_gate.state_q);
      assert (u_gold.read_left_q == u_gate.read_left_q);
      assert (u_gold.write_left_q == u_gate.write_left_q);
      assert (u_gold.window_valid_q == u_gate.window_valid_q);
      assert (!u_gold.window_valid_q[0] || u_gold.window_q[0] == u_gate.window_q[0]);
      assert (!u_gold.window_valid_q[1] || u_gold.window_q[1] == u_gate.window_q[1]);
      assert (u_gold.offset_q == u_gate.offset_q);
      assert (u_gold.pack_offset_q == u_gate.pack_offset_q);
      assert (!started_q || u_gold.pack_q == u_gate.pack_q);
      assert (started_q || (u_gold.pack_offset_q == '0 && u_gold.state_q == 1'b0 && !in_block_q
          && !u_gold.u_out.out_valid_q && !u_gold.u_out.skid_valid_q));
      assert (!u_gold.u_out.skid_valid_q || u_gold.u_out.out_valid_q);
      assert (started_q || !out_started_q);
      assert (!started_q || out_started_q || u_gold.u_out.out_valid_q);
      assert (out_started_q || !u_gold.u_out.out_valid_q || u_gold.u_out.out_data_q[$bits(
          harq_beat_t)-1]);
      assert (u_gold.u_out.out_valid_q == u_gate.u_out.out_valid_q);
      assert (u_gold.u_out.skid_valid_q == u_gate.u_out.skid_valid_q);
      assert (!u_gold.u_out.out_valid_q || u_gold.u_out.out_data_q == u_gate.u_out.out_data_q);
      assert (!u_gold.u_out.skid_valid_q
          || u_gold.u_out.skid_data_q == u_gate.u_out.skid_data_q);
      assert (!out_started_q || u_gold.job_q == u_gate.job_q);
      assert (!out_started_q || u_gold.last_q == u_gate.last_q);
      cover (started_q && gold_pack_valid && pack_ready);
    end
  end

endmodule
