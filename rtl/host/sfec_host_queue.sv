// Descriptor queues of the four rings in one shared RAM, each ring with a one-entry output register.
module sfec_host_queue
  import sfec_pkg::*;
  import sfec_host_pkg::*;
#(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [NumRings-1:0]                 in_valid,
    output logic [NumRings-1:0]                 in_ready,
    input  logic [   Width-1:0]                 in_data,
    output logic [NumRings-1:0]                 out_valid,
    input  logic [NumRings-1:0]                 out_ready,
    output logic [NumRings-1:0][     Width-1:0] out_data,
    output logic [NumRings-1:0][CountWidth-1:0] count
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [PointerWidth-1:0] pointer_t;

  // Each ring owns an aligned region of the RAM
  if ((Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("sfec_host_queue: Depth must be a power of two");
  end

  pointer_t [NumRings-1:0]                 write_pointer_q;
  pointer_t [NumRings-1:0]                 read_pointer_q;
  logic     [NumRings-1:0][CountWidth-1:0] stored_q;  // entries in the RAM not yet read out
  logic     [NumRings-1:0]                 pending_q;  // read issued, data in the RAM output
  logic     [NumRings-1:0]                 out_valid_q;
  logic     [NumRings-1:0][     Width-1:0] out_data_q;
  logic     [NumRings-1:0]                 push;
  logic     [NumRings-1:0]                 request;
  logic     [NumRings-1:0]                 grant;
  ring_t                                   write_ring;
  ring_t                                   read_ring;
  logic     [   Width-1:0]                 ram_rdata;

  // WRITE
  // The fetch steers each returning beat to exactly one ring
  always_comb begin
    write_ring = '0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      in_ready[ring] = (stored_q[ring] != FullCount);
      push[ring] = in_valid[ring] && in_ready[ring];
      if (in_valid[ring]) begin
        write_ring = ring_t'(ring);
      end
    end
  end

  // READ
  // A ring asks for its next entry only once its output register is empty and no read is
  // under way, so a descriptor leaves at most every third cycle on each ring.
  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      request[ring] = (stored_q[ring] != '0) && !pending_q[ring] && !out_valid_q[ring];
    end
    grant = request & (~request + 1'b1);
    read_ring = '0;
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      if (grant[ring]) begin
        read_ring = ring_t'(ring);
      end
    end
  end

  // STORAGE
  sfec_ram_1r1w #(
      .Width(Width),
      .Depth(NumRings * Depth)
  ) u_ram (
      .clk  (clk),
      .we   (push != '0),
      .waddr({write_ring, write_pointer_q[write_ring]}),
      .wdata(in_data),
      .re   (grant != '0),
      .raddr({read_ring, read_pointer_q[read_ring]}),
      .rdata(ram_rdata)
  );

  // POINTERS AND OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      pending_q       <= '0;
      out_valid_q     <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NumRings; ring++) begin
        if (push[ring]) begin
          write_pointer_q[ring] <= write_pointer_q[ring] + 1'b1;
        end
        if (grant[ring]) begin
          read_pointer_q[ring] <= read_pointer_q[ring] + 1'b1;
        end
        stored_q[ring] <= stored_q[ring] + CountWidth'(push[ring]) - CountWidth'(grant[ring]);
        if (pending_q[ring]) begin
          out_valid_q[ring] <= 1'b1;
        end else if (out_ready[ring]) begin
          out_valid_q[ring] <= 1'b0;
        end
      end
      pending_q <= grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      if (pending_q[ring]) begin
        out_data_q[ring] <= ram_rdata;
      end
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      count[ring] = stored_q[ring] + CountWidth'(pending_q[ring]) + CountWidth'(out_valid_q[ring]);
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
