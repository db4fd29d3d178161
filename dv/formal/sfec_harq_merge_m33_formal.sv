// Reset value of the pack register of sfec_harq_merge, or of its copy with planted fault M33, never read.
module sfec_harq_merge_m33_formal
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

  // DESIGN
  logic     plan_ready;
  logic     stored_ready;
  logic     pack_valid;
  beat_t    pack_data;
  logic     last_valid;
  job_tag_t last_job;

  sfec_llr_if llr_out ();

  assign llr_out.ready = out_ready;

`ifdef PLANTED
  sfec_harq_merge_m33 u_dut (
`else
  sfec_harq_merge u_dut (
`endif
      .clk         (clk),
      .rst_n       (rst_n),
      .plan_valid  (plan_valid),
      .plan_ready  (plan_ready),
      .plan        (plan),
      .stored_valid(stored_valid),
      .stored_ready(stored_ready),
      .stored_data (stored_data),
      .pack_valid  (pack_valid),
      .pack_ready  (pack_ready),
      .pack_data   (pack_data),
      .last_valid  (last_valid),
      .last_job    (last_job),
      .llr_out     (llr_out)
  );

  // ENVIRONMENT
  // After reset the plan stream opens with a start of block, as a_plan_framed in
  // sfec_harq_chk asserts for every build of sfec_harq
  logic start_q = 1'b1;
  logic framed_q;
  logic cleared_q;
  logic sop_taken;

  assign sop_taken = plan_valid && plan_ready && plan.beat.sop;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    if (!rst_n) begin
      framed_q  <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      framed_q  <= framed_q || sop_taken;
      cleared_q <= sop_taken;
    end
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    if (rst_n && plan_valid && !framed_q) assume (plan.beat.sop);
  end

  // PROPERTIES
  // Until the first start of block is taken, no pack beat is offered and the merge stays
  // in its stream state at bit offset zero, so the pack register holds its reset value
  // unread. Taking that beat clears the register.
  always_comb begin
    if (rst_n && !start_q) begin
      assert (framed_q || (!pack_valid && u_dut.state_q == 1'b0 && u_dut.pack_offset_q == '0));
      assert (!cleared_q || u_dut.pack_q == '0);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && !start_q) cover (framed_q && pack_valid && pack_ready);
  end
`endif

endmodule
