// Every accepted descriptor of a ring completes once, in the order it arrived.
module sfec_chk_ring_order
  import sfec_pkg::*;
#(
    parameter int unsigned Depth = 8  // descriptors in flight at most
) (
    input logic        clk,
    input logic        rst_n,
    input logic        desc_valid,
    input logic        desc_ready,
    input ring_index_t desc_index,
    input logic        cpl_valid,
    input logic        cpl_ready,
    input ring_index_t cpl_index
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  ring_index_t                    queue_index[Depth];
  logic        [PointerWidth-1:0] queue_head;
  logic        [PointerWidth-1:0] queue_tail;
  logic        [  CountWidth-1:0] queue_count;
  logic                           desc_take;
  logic                           cpl_take;

  assign desc_take = desc_valid && desc_ready;
  assign cpl_take  = cpl_valid && cpl_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (desc_take) begin
        queue_index[queue_tail] <= desc_index;
        queue_tail <= (queue_tail == PointerWidth'(Depth - 1)) ? '0 : queue_tail + 1'b1;
      end
      if (cpl_take) begin
        queue_head <= (queue_head == PointerWidth'(Depth - 1)) ? '0 : queue_head + 1'b1;
      end
      if (desc_take && !cpl_take) begin
        queue_count <= queue_count + 1'b1;
      end else if (cpl_take && !desc_take) begin
        queue_count <= queue_count - 1'b1;
      end
    end
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_take |-> (queue_count < CountWidth'(Depth)))
  else $error("more descriptors in flight than the checker tracks");

  a_completion_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> (queue_count != '0))
  else $error("completion without an outstanding descriptor");

  a_completion_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && (queue_count != '0) |-> (cpl_index == queue_index[queue_head]))
  else $error("completion out of ring order");

endmodule
