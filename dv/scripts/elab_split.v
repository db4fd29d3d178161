(* techmap_celltype = "$buf" *)
module elab_split_buf (
    A,
    Y
);
  parameter WIDTH = 1;
  localparam Slice = 64;

  input [WIDTH-1:0] A;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= Slice;

  genvar i;
  for (i = 0; i < WIDTH; i = i + Slice) begin : slice
    localparam Width = WIDTH - i < Slice ? WIDTH - i : Slice;
    \$buf #(.WIDTH(Width)) cell (
        .A(A[i+:Width]),
        .Y(Y[i+:Width])
    );
  end
endmodule

(* techmap_celltype = "$mux" *)
module elab_split_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam Slice = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= Slice;

  genvar i;
  for (i = 0; i < WIDTH; i = i + Slice) begin : slice
    localparam Width = WIDTH - i < Slice ? WIDTH - i : Slice;
    \$mux #(.WIDTH(Width)) cell (
        .A(A[i+:Width]),
        .B(B[i+:Width]),
        .S(S),
        .Y(Y[i+:Width])
    );
  end
endmodule

(* techmap_celltype = "$bwmux" *)
module elab_split_bwmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam Slice = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= Slice;

  genvar i;
  for (i = 0; i < WIDTH; i = i + Slice) begin : slice
    localparam Width = WIDTH - i < Slice ? WIDTH - i : Slice;
    \$bwmux #(.WIDTH(Width)) cell (
        .A(A[i+:Width]),
        .B(B[i+:Width]),
        .S(S[i+:Width]),
        .Y(Y[i+:Width])
    );
  end
endmodule
