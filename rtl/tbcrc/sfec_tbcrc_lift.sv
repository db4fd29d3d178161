// Picks the smallest lifting size Z with Kb * Z >= K' by comparing against every size at once.
module sfec_tbcrc_lift
  import sfec_pkg::*;
  import sfec_tables_pkg::*;
  import sfec_tbcrc_pkg::*;
(
    input  logic                          clk,
    input  logic                          compare,       // samples the fit flags
    input  logic                          select,        // samples Z from the flags
    input  info_columns_e                 info_columns,
    input  logic          [   KWidth-1:0] k_prime,
    output logic          [   ZWidth-1:0] z,
    output logic          [ZSetWidth-1:0] z_set
);

  typedef logic [KWidth-1:0] product_list_t[NumLiftingSizes];

  function automatic product_list_t lift_products(int unsigned columns);
    product_list_t products;
    for (int unsigned index = 0; index < NumLiftingSizes; index++) begin
      products[index] = KWidth'(columns * 32'(LiftingSize[index]));
    end
    return products;
  endfunction

  localparam product_list_t Product22 = lift_products(22);
  localparam product_list_t Product10 = lift_products(10);
  localparam product_list_t Product9 = lift_products(9);
  localparam product_list_t Product8 = lift_products(8);
  localparam product_list_t Product6 = lift_products(6);

  // COMPARE
  logic [NumLiftingSizes-1:0] fits;
  logic [NumLiftingSizes-1:0] fits_q;

  always_comb begin
    for (int unsigned index = 0; index < NumLiftingSizes; index++) begin
      case (info_columns)
        INFO_COLUMNS_22: fits[index] = (Product22[index] >= k_prime);
        INFO_COLUMNS_10: fits[index] = (Product10[index] >= k_prime);
        INFO_COLUMNS_9: fits[index] = (Product9[index] >= k_prime);
        INFO_COLUMNS_8: fits[index] = (Product8[index] >= k_prime);
        INFO_COLUMNS_6: fits[index] = (Product6[index] >= k_prime);
        default: fits[index] = (Product6[index] >= k_prime);
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (compare) begin
      fits_q <= fits;
    end
  end

  // SELECT
  // The flags rise once along the sorted list, so the first fit is a single edge
  logic [NumLiftingSizes-1:0] first_fit;
  logic [         ZWidth-1:0] z_pick;
  logic [      ZSetWidth-1:0] z_set_pick;

  assign first_fit = fits_q & ~{fits_q[NumLiftingSizes-2:0], 1'b0};

  always_comb begin
    z_pick = '0;
    z_set_pick = '0;
    for (int unsigned index = 0; index < NumLiftingSizes; index++) begin
      z_pick = z_pick | (first_fit[index] ? LiftingSize[index] : '0);
      z_set_pick = z_set_pick | (first_fit[index] ? LiftingSet[index] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (select) begin
      z <= z_pick;
      z_set <= z_set_pick;
    end
  end

endmodule
