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

    logic [GroupBits-1:0] group_read_data;

    sfec_ram_1r1w_group #(
        .Width(GroupBits),
        .Depth(MaxRows)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (write_enable),
        .write_address(write_row),
        .write_data   (GroupBits'(write_data[First+:GroupLanes])),
        .read_enable  (read_enable),
        .read_address (read_row),
        .read_data    (group_read_data)
    );

    assign read_data[First+:GroupLanes] = cn_group_t'(group_read_data);
  end

endmodule
