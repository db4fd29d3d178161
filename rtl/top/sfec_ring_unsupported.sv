// Completes every descriptor of a ring that has no pipeline in this build.
module sfec_ring_unsupported
  import sfec_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          sfec_desc_if.sink  desc,
          sfec_cpl_if.source cpl
);

  logic        pending_q;
  cpl_record_t record_q;

  assign desc.ready = rst_n && (!pending_q || cpl.ready);
  assign cpl.valid  = rst_n && pending_q;
  assign cpl.record = record_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (desc.valid && desc.ready) begin
      pending_q <= 1'b1;
    end else if (cpl.ready) begin
      pending_q <= 1'b0;
    end
  end

  // RECORD
  always_ff @(posedge clk) begin
    if (desc.valid && desc.ready) begin
      record_q            <= '0;
      record_q.desc_index <= desc.index;
      if (desc.fetch_error) begin
        record_q.status <= STATUS_FETCH_ERROR;
      end else begin
        record_q.status <= STATUS_UNSUPPORTED;
        record_q.cookie <= desc.desc[15:0];
      end
    end
  end

endmodule
