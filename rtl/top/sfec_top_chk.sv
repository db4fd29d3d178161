// Memory-port invariants of the whole block.
module sfec_top_chk
  import sfec_pkg::*;
#(
    parameter int unsigned MaxHarqWrites = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic  [AxiIdWidth-1:0] m_axi_awid,
    input addr_t                  m_axi_awaddr,
    input logic  [           7:0] m_axi_awlen,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic  [AxiIdWidth-1:0] m_axi_bid,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic  [AxiIdWidth-1:0] m_axi_arid,
    input addr_t                  m_axi_araddr,
    input logic  [           7:0] m_axi_arlen,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic                   m_axi_rready
);

  localparam logic [AxiIdWidth-1:0] HarqReadId = AxiIdWidth'(RdClientHarq);
  localparam logic [AxiIdWidth-1:0] HarqWriteId = AxiIdWidth'(WrClientHarq);

  // OUTSTANDING HARQ WRITES
  // B responses of one ID return in AW order, so the table is a queue.
  localparam int unsigned IndexWidth = $clog2(MaxHarqWrites);

  addr_t                  write_start[MaxHarqWrites];
  addr_t                  write_end  [MaxHarqWrites];
  logic  [IndexWidth-1:0] head_q;
  logic  [IndexWidth-1:0] tail_q;
  logic  [  IndexWidth:0] count_q;
  logic                   aw_harq;
  logic                   b_harq;
  logic                   ar_harq;
  logic                   overlap;
  addr_t                  read_start;
  addr_t                  read_end;

  assign aw_harq    = m_axi_awvalid && m_axi_awready && (m_axi_awid == HarqWriteId);
  assign b_harq     = m_axi_bvalid && m_axi_bready && (m_axi_bid == HarqWriteId);
  assign ar_harq    = m_axi_arvalid && m_axi_arready && (m_axi_arid == HarqReadId);
  assign read_start = m_axi_araddr;
  assign read_end   = m_axi_araddr + ((addr_t'(m_axi_arlen) + 1) << BeatBytesLog2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (aw_harq) begin
        write_start[tail_q] <= m_axi_awaddr;
        write_end[tail_q]   <= m_axi_awaddr + ((addr_t'(m_axi_awlen) + 1) << BeatBytesLog2);
        tail_q              <= tail_q + 1'b1;
      end
      if (b_harq) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (IndexWidth + 1)'(aw_harq) - (IndexWidth + 1)'(b_harq);
    end
  end

  always_comb begin
    overlap = 1'b0;
    for (int unsigned slot = 0; slot < MaxHarqWrites; slot++) begin
      logic [IndexWidth-1:0] offset;
      offset = IndexWidth'(slot) - head_q;
      if (((IndexWidth + 1)'(offset) < count_q) && (read_start < write_end[slot])
          && (write_start[slot] < read_end)) begin
        overlap = 1'b1;
      end
    end
  end

  // PROPERTIES
  a_harq_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) ar_harq |-> !overlap)
  else $error("HARQ read overlaps a HARQ write awaiting its B response");

  a_harq_write_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(aw_harq && !b_harq && (count_q == (IndexWidth + 1)'(MaxHarqWrites))))
  else $error("more HARQ writes outstanding than the checker tracks");

  a_no_b_without_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_harq |-> (count_q != 0))
  else $error("HARQ write response without an outstanding write");

  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready && m_axi_bready)
  else $error("RREADY or BREADY low out of reset");

endmodule

bind sfec_top sfec_top_chk u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready (m_axi_rready)
);
