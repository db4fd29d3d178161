// Job and segment records of the polar front end.
package sfec_pfront_pkg;
  import sfec_pkg::*;
  import sfec_polar_pkg::*;

  localparam int unsigned StoreBeats = 513;  // E_r of 32,767 bytes from any byte offset
  localparam int unsigned StoreAddrWidth = $clog2(StoreBeats);
  localparam int unsigned StoreLanes = StrbWidth;
  localparam int unsigned BanksLog2 = 5;
  localparam int unsigned Banks = 1 << BanksLog2;
  localparam int unsigned BankRows = (1 << PolarMaxLog2N) / Banks;
  localparam int unsigned BankRowWidth = $clog2(BankRows);
  localparam int unsigned TriangleWidth = 9;  // T up to 256 for E_r = 32,767
  localparam int unsigned ColumnTableDepth = 256;
  localparam int unsigned PayloadWidth = 11;
  localparam int unsigned ResultBeats = 5;  // 1,706 bits from any byte offset

  typedef logic [StoreAddrWidth-1:0] store_addr_t;
  typedef logic [StoreLanes-1:0][LlrWidth-1:0] store_word_t;
  typedef logic [TriangleWidth-1:0] triangle_t;

  // One job, in ring order, from the planner to the writer
  typedef struct packed {
    logic [15:0]              cookie;
    ring_index_t              index;
    logic                     fetch_error;
    logic                     invalid;
    logic                     two_segments;
    logic                     leading_zero;  // odd A split in two: drop segment 0's first bit
    logic [PayloadWidth-1:0]  payload_bits;  // A
    logic [PayloadWidth-1:0]  segment_bits;  // A'/C
    logic [PolarPosWidth-1:0] k;             // K_r
    addr_t                    out_addr;
  } pfront_job_t;

  // One segment, in stream order, from rate recovery to the writer
  typedef struct packed {
    logic                       read_error;
    logic [PolarLog2NWidth-1:0] log2_n;
  } pfront_segment_t;

  localparam logic [LlrWidth-1:0] LlrPositiveBits = LlrWidth'(LlrMax);
  localparam logic [LlrWidth-1:0] LlrNegativeBits = LlrWidth'(-LlrMax);

  function automatic logic [LlrWidth-1:0] clamp_channel(logic [ChannelLlrWidth-1:0] value);
    if ($signed(value) > $signed(ChannelLlrWidth'(LlrMax))) begin
      return LlrPositiveBits;
    end else if ($signed(value) < $signed(-ChannelLlrWidth'(LlrMax))) begin
      return LlrNegativeBits;
    end
    return value[LlrWidth-1:0];
  endfunction

endpackage
