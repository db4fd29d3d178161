// Types shared by the stages of LDPC rate recovery.
package sfec_ldrr_pkg;

  import sfec_pkg::*;

  // SIZES
  localparam int unsigned MaxQm = 8;
  localparam int unsigned RowIndexWidth = 3;
  localparam int unsigned LaneCountWidth = 6;  // 0 to 32 lanes
  localparam int unsigned LaneIndexWidth = 5;
  localparam int unsigned PosWidth = NcbWidth;
  localparam int unsigned WordLanes = GroupLanes;
  localparam int unsigned HalfWords = NcbMax / WordLanes;  // 792 words of 32 positions
  localparam int unsigned BankWords = HalfWords / 2;  // even and odd words
  localparam int unsigned WordWidth = $clog2(HalfWords);
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned BeatBytes = 1 << BeatBytesLog2;
  localparam int unsigned BeatCountWidth = 20;
  localparam int unsigned ChunkCountWidth = CodedBitsWidth - BeatBytesLog2 + 1;
  localparam int unsigned GroupBytes = WordLanes * MaxQm;

  typedef logic [GroupLanes-1:0][LlrWidth-1:0] lanes_t;
  typedef logic [BeatBytes-1:0][LlrWidth-1:0] chunk_t;

  // Block command as it leaves the burst issue stage
  typedef struct packed {
    cb_cmd_t                   cmd;
    logic                      nodata;  // skipped, or the job already failed a read
    logic [BeatCountWidth-1:0] beats;
  } ldrr_job_t;

  // One burst of a block, issued or skipped, in request order
  typedef struct packed {
    logic                     skipped;
    logic [BurstLenWidth-1:0] len;
  } ldrr_record_t;

  // A returned beat saturated to 6 bits
  typedef struct packed {
    logic   error;
    chunk_t data;
  } ldrr_beat_t;

  // Per-block set-up for the stream side
  typedef struct packed {
    cb_cmd_t                        cmd;
    logic                           nodata;
    logic [CodedBitsWidth-1:0]      row_length;    // E / Qm symbols
    logic [MaxQm-1:0][PosWidth-1:0] start;         // position of e-index i * E / Qm
    logic [PosWidth-1:0]            filler_start;
    logic [PosWidth-1:0]            filler_end;
    logic                           has_fillers;
    logic [PosWidth-1:0]            wrap_target;
    logic [BeatCountWidth-1:0]      beats;
    logic [ChunkCountWidth-1:0]     chunks;
    logic [BeatBytesLog2-1:0]       offset;
  } ldrr_ctx_t;

  // 32 consecutive e-indices of one interleaver row
  typedef struct packed {
    logic [RowIndexWidth-1:0]  row;
    logic [LaneCountWidth-1:0] lanes;
    logic                      last;
    lanes_t                    data;
  } ldrr_run_t;

  // Contiguous slice of a run that lands on consecutive positions
  typedef struct packed {
    logic                      end_of_block;
    logic [PosWidth-1:0]       pos;
    logic [LaneIndexWidth-1:0] first;
    logic [LaneCountWidth-1:0] lanes;
    lanes_t                    data;
  } ldrr_piece_t;

  typedef logic [LlrWidth-1:0] llr_bits_t;

  localparam llr_bits_t LlrPositive = llr_bits_t'(LlrMax);
  localparam llr_bits_t LlrNegative = llr_bits_t'(-LlrMax);

  // Saturating sum of two 6-bit LLRs
  function automatic llr_bits_t sat_add(llr_bits_t a, llr_bits_t b);
    logic signed [LlrWidth:0] sum;
    sum = $signed({a[LlrWidth-1], a}) + $signed({b[LlrWidth-1], b});
    if (sum > $signed((LlrWidth + 1)'(LlrMax))) begin
      return LlrPositive;
    end else if (sum < $signed(-(LlrWidth + 1)'(LlrMax))) begin
      return LlrNegative;
    end
    return $unsigned(sum[LlrWidth-1:0]);
  endfunction

  // Channel byte clamped to 6 bits
  function automatic llr_bits_t clamp_llr(logic [ChannelLlrWidth-1:0] value);
    if ($signed(value) > $signed(ChannelLlrWidth'(LlrMax))) begin
      return LlrPositive;
    end else if ($signed(value) < $signed(-ChannelLlrWidth'(LlrMax))) begin
      return LlrNegative;
    end
    return value[LlrWidth-1:0];
  endfunction

endpackage
