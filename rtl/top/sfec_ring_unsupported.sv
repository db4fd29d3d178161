// Completes every descriptor of a ring that has no pipeline in this build.
module sfec_ring_unsupported
  import sfec_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          sfec_desc_if.sink  desc,
          sfec_cpl_if.source cpl
);

  logic        pending;
  cpl_record_t record;

  assign desc.ready = !pending || cpl.ready;
  assign cpl.valid  = pending;
  assign cpl.record = record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (desc.valid && desc.ready) begin
      pending <= 1'b1;
    end else if (cpl.ready) begin
      pending <= 1'b0;
    end
  end

  // RECORD
  always_ff @(posedge clk) begin
    if (desc.valid && desc.ready) begin
      record            <= '0;
      record.desc_index <= desc.index;
      if (desc.fetch_error) begin
        record.status <= STATUS_FETCH_ERROR;
      end else begin
        record.status <= STATUS_UNSUPPORTED;
        record.cookie <= desc.desc[15:0];
      end
    end
  end

endmodule
