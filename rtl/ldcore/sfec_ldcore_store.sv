// Check-node store of an engine, one row record per lane for every base-graph row.
module sfec_ldcore_store
  import sfec_pkg::*;
  import sfec_ld_pkg::*;
#(
    parameter  int unsigned Lanes        = NumLanes,
    localparam int unsigned RowAddrWidth = $clog2(MaxRows)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          write_enable,
    input  logic       [RowAddrWidth-1:0] write_row,
    input  cn_record_t [       Lanes-1:0] write_data,
    input  logic                          read_enable,
    input  logic       [RowAddrWidth-1:0] read_row,
    output cn_record_t [       Lanes-1:0] read_data
);

  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned GroupBits = GroupLanes * unsigned'($bits(cn_record_t));

  typedef cn_record_t [GroupLanes-1:0] cn_group_t;

  for (genvar group = 0; group < Groups; group++) begin : g_group
    localparam int unsigned First = unsigned'(group) * GroupLanes;

    logic                    write_enable_q;
    logic [RowAddrWidth-1:0] write_row_q;
    logic [   GroupBits-1:0] write_data_q;
    logic                    read_enable_q;
    logic [RowAddrWidth-1:0] read_row_q;
    logic [   GroupBits-1:0] group_read_data;

    // MACRO INPUT REGISTERS
    // Every macro input is registered on the falling edge beside the group's macros. The
    // half cycle covers the late macro clock at the hold check, and the write still lands
    // at the rising edge it had without these registers. The enable and address flops are
    // kept, because synthesis would merge those of all groups into one driving every tile.
    (* keep *)
    always_ff @(negedge clk) begin
      if (!rst_n) begin
        write_enable_q <= 1'b0;
        read_enable_q  <= 1'b0;
      end else begin
        write_enable_q <= write_enable;
        read_enable_q  <= read_enable;
      end
    end

    (* keep *)
    always_ff @(negedge clk) begin
      write_row_q <= write_row;
      read_row_q  <= read_row;
    end

    always_ff @(negedge clk) begin
      write_data_q <= GroupBits'(write_data[First+:GroupLanes]);
    end

    // MACROS
    sfec_ram_1r1w #(
        .Width(GroupBits),
        .Depth(MaxRows)
    ) u_ram (
        .clk  (clk),
        .we   (write_enable_q),
        .waddr(write_row_q),
        .wdata(write_data_q),
        .re   (read_enable_q),
        .raddr(read_row_q),
        .rdata(group_read_data)
    );

    assign read_data[First+:GroupLanes] = cn_group_t'(group_read_data);
  end

endmodule
