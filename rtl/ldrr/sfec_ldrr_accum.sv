// Saturating read-add-write of each piece into the accumulation store, one piece a cycle.
module sfec_ldrr_accum
  import sfec_pkg::*;
  import sfec_ldrr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        piece_valid,
    input ldrr_piece_t piece,
    input logic        piece_half,

    output logic                            store_read_half,
    output logic   [1:0]                    store_re,
    output logic   [1:0][BankAddrWidth-1:0] store_raddr,
    input  logic   [1:0]                    store_written,
    input  lanes_t [1:0]                    store_rdata,
    output logic                            store_write_half,
    output logic   [1:0]                    store_we,
    output logic   [1:0][BankAddrWidth-1:0] store_waddr,
    output lanes_t [1:0]                    store_wdata,

    output logic filled,
    output logic filled_half
);

  typedef logic [WordLanes-1:0] lane_mask_t;

  // S0 WORD SELECT
  logic                        s0_valid_q;
  logic                        s0_end_q;
  logic                        s0_half_q;
  logic   [      PosWidth-1:0] s0_pos_q;
  logic   [LaneIndexWidth-1:0] s0_first_q;
  logic   [LaneCountWidth-1:0] s0_lanes_q;
  lanes_t                      s0_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_end_q   <= 1'b0;
      s0_half_q  <= 1'b0;
      s0_pos_q   <= '0;
      s0_first_q <= '0;
      s0_lanes_q <= '0;
    end else begin
      s0_valid_q <= piece_valid;
      if (piece_valid) begin
        s0_end_q   <= piece.end_of_block;
        s0_half_q  <= piece_half;
        s0_pos_q   <= piece.pos;
        s0_first_q <= piece.first;
        s0_lanes_q <= piece.lanes;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (piece_valid) begin
      s0_data_q <= piece.data;
    end
  end

  logic [LaneIndexWidth-1:0] s0_offset;
  logic [LaneIndexWidth-1:0] s0_rotate;
  logic [WordWidth-1:0] s0_word;
  lanes_t s0_aligned;
  lane_mask_t s0_low_mask;  // lanes of the piece's first word
  lane_mask_t s0_high_mask;  // lanes of the word after it
  lane_mask_t [1:0] s0_mask;
  logic [1:0][BankAddrWidth-1:0] s0_addr;

  assign s0_offset = s0_pos_q[LaneIndexWidth-1:0];
  assign s0_rotate = s0_offset - s0_first_q;
  assign s0_word   = s0_pos_q[PosWidth-1:LaneIndexWidth];

  // Run lane j lands on position pos + j - first, which is word lane (j + rotate) mod 32
  always_comb begin
    for (int unsigned lane = 0; lane < WordLanes; lane++) begin
      logic [LaneIndexWidth-1:0] source;
      logic [LaneIndexWidth-1:0] delta;
      source = LaneIndexWidth'(lane) - s0_rotate;
      delta = LaneIndexWidth'(lane) - s0_offset;
      s0_aligned[lane] = s0_data_q[source];
      s0_low_mask[lane] = (LaneCountWidth'(delta) < s0_lanes_q) &&
                          (LaneIndexWidth'(lane) >= s0_offset);
      s0_high_mask[lane] = (LaneCountWidth'(delta) < s0_lanes_q) &&
                           (LaneIndexWidth'(lane) < s0_offset);
    end
  end

  always_comb begin
    if (!s0_word[0]) begin
      s0_mask[0] = s0_low_mask;
      s0_mask[1] = s0_high_mask;
      s0_addr[0] = s0_word[WordWidth-1:1];
      s0_addr[1] = s0_word[WordWidth-1:1];
    end else begin
      s0_mask[0] = s0_high_mask;
      s0_mask[1] = s0_low_mask;
      s0_addr[0] = s0_word[WordWidth-1:1] + 1'b1;
      s0_addr[1] = s0_word[WordWidth-1:1];
    end
  end

  assign store_read_half = s0_half_q;
  assign store_re[0] = s0_valid_q && (|s0_mask[0]);
  assign store_re[1] = s0_valid_q && (|s0_mask[1]);
  assign store_raddr = s0_addr;

  // S1 ADD
  logic                                s1_valid_q;
  logic                                s1_end_q;
  logic                                s1_half_q;
  logic       [1:0]                    s1_touch_q;
  logic       [1:0]                    s1_written_q;
  logic       [1:0][BankAddrWidth-1:0] s1_addr_q;
  lane_mask_t [1:0]                    s1_mask_q;
  lanes_t                              s1_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_end_q <= 1'b0;
      s1_half_q <= 1'b0;
      s1_touch_q <= '0;
      s1_written_q <= '0;
      s1_addr_q <= '0;
      s1_mask_q <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s1_end_q   <= s0_valid_q && s0_end_q;
      s1_touch_q <= store_re;
      if (s0_valid_q) begin
        s1_half_q <= s0_half_q;
        s1_written_q <= store_written;
        s1_addr_q <= s0_addr;
        s1_mask_q <= s0_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid_q) begin
      s1_data_q <= s0_aligned;
    end
  end

  // S2 WRITE
  logic                            s2_end_q;
  logic                            s2_half_q;
  logic   [1:0]                    s2_we_q;
  logic   [1:0][BankAddrWidth-1:0] s2_addr_q;
  lanes_t [1:0]                    s2_data_q;

  // S3 LAST WRITE
  // A read issued in the same edge as a write to its word returns the old word.
  logic                            s3_half_q;
  logic   [1:0]                    s3_we_q;
  logic   [1:0][BankAddrWidth-1:0] s3_addr_q;
  lanes_t [1:0]                    s3_data_q;

  lanes_t [1:0]                    s1_old;
  lanes_t [1:0]                    s1_sum;

  // FORWARDING AND SUM
  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (s2_we_q[bank] && s2_half_q == s1_half_q && s2_addr_q[bank] == s1_addr_q[bank]) begin
        s1_old[bank] = s2_data_q[bank];
      end else if (s3_we_q[bank] && s3_half_q == s1_half_q &&
                   s3_addr_q[bank] == s1_addr_q[bank]) begin
        s1_old[bank] = s3_data_q[bank];
      end else if (s1_written_q[bank]) begin
        s1_old[bank] = store_rdata[bank];
      end else begin
        s1_old[bank] = '0;
      end
      for (int unsigned lane = 0; lane < WordLanes; lane++) begin
        s1_sum[bank][lane] = s1_mask_q[bank][lane] ? sat_add(s1_old[bank][lane], s1_data_q[lane]) :
            s1_old[bank][lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_end_q  <= 1'b0;
      s2_half_q <= 1'b0;
      s2_we_q   <= '0;
      s2_addr_q <= '0;
      s3_half_q <= 1'b0;
      s3_we_q   <= '0;
      s3_addr_q <= '0;
    end else begin
      s2_end_q <= s1_end_q;
      s2_we_q  <= s1_touch_q;
      if (s1_valid_q) begin
        s2_half_q <= s1_half_q;
        s2_addr_q <= s1_addr_q;
      end
      s3_half_q <= s2_half_q;
      s3_we_q   <= s2_we_q;
      s3_addr_q <= s2_addr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_data_q <= s1_sum;
    end
    s3_data_q <= s2_data_q;
  end

  assign store_write_half = s2_half_q;
  assign store_we = s2_we_q;
  assign store_waddr = s2_addr_q;
  assign store_wdata = s2_data_q;

  assign filled = s2_end_q;
  assign filled_half = s2_half_q;

endmodule
