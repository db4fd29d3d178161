// Limits, widths and types shared by the LDPC engine controller and datapath.
package sfec_ld_pkg;
  import sfec_pkg::*;

  // LAYERS AND CIRCULANTS
  localparam int unsigned MaxDegree = 19;  // BG1 rows 0 to 3
  localparam int unsigned DegreeWidth = 5;
  localparam int unsigned NumSlots = 3;  // layers in flight
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned MaxRows = Bg1Rows;
  localparam int unsigned MaxColumns = Bg1Columns;
  localparam int unsigned ShiftWidth = ZWidth;
  localparam int unsigned InfoColumnWidth = $clog2(Bg1InfoColumns);

  // WRITE BYPASS
  // A write decision reaches the bank five cycles later. Reads in between take the new value
  // from the core's write path instead.
  localparam int unsigned BypassDepth = 4;
  localparam int unsigned BypassWidth = $clog2(BypassDepth);

  // BANKS AND SEGMENTS
  localparam int unsigned NumBanks = 2;
  localparam int unsigned MaxSegments = 4;
  localparam int unsigned SegmentWidth = $clog2(MaxSegments);

  typedef enum logic [1:0] {
    PACK_ONE  = 2'd0,
    PACK_TWO  = 2'd1,
    PACK_FOUR = 2'd2
  } pack_e;

  // CIRCULANT DESCRIPTOR
  // One read of the decode schedule, in issue order.
  typedef struct packed {
    logic [ColumnWidth-1:0] column;
    logic [ShiftWidth-1:0]  shift;           // modulo Z
    logic [DegreeWidth-1:0] index;           // read position in the row
    logic [DegreeWidth-1:0] write_position;
    logic [DegreeWidth-1:0] degree;
    logic [RowWidth-1:0]    row;
    logic [SlotWidth-1:0]   slot;
    logic [IterWidth-1:0]   iteration;
    logic                   first;
    logic                   last;
    logic                   iteration_last;
  } circulant_t;

  // BLOCK GROUPS
  // Blocks sharing a bank sit in segments of Lanes, Lanes/2 or Lanes/4 lanes.
  typedef struct packed {
    job_tag_t                job;
    logic [CbIndexWidth-1:0] index;
    logic [KWidth-1:0]       k_prime;
    crc_sel_e                crc_sel;
    logic [RowWidth-1:0]     rows;
    logic                    early_term;
  } segment_cmd_t;

  typedef struct packed {
    logic                           base_graph;
    logic [ZWidth-1:0]              z;
    logic [ZSetWidth-1:0]           z_set;
    logic [IterWidth-1:0]           max_iter;
    pack_e                          pack;
    logic [MaxSegments-1:0]         present;
    logic [RowWidth-1:0]            rows;        // largest row count of the group
    segment_cmd_t [MaxSegments-1:0] segment;
  } group_cmd_t;

  // Packing needs segments that are whole 32-lane groups.
  function automatic pack_e pack_of(logic [ZWidth-1:0] z, int unsigned lanes);
    if ((lanes % (4 * GroupLanes) == 0) && (32'(z) <= lanes / 4)) begin
      return PACK_FOUR;
    end else if ((lanes % (2 * GroupLanes) == 0) && (32'(z) <= lanes / 2)) begin
      return PACK_TWO;
    end
    return PACK_ONE;
  endfunction

  function automatic logic [2:0] capacity_of(pack_e pack);
    case (pack)
      PACK_ONE:  return 3'd1;
      PACK_TWO:  return 3'd2;
      PACK_FOUR: return 3'd4;
      default:   return 3'd1;
    endcase
  endfunction

  // Owner of a bank: free, the load path, waiting for the engine, or the engine
  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_FULL,
    BANK_DECODING
  } bank_state_e;

  // NUMBERS
  localparam int unsigned MagWidth = MsgWidth - 1;
  localparam int unsigned AppMagWidth = AppWidth - 1;

  typedef logic [AppWidth-1:0] app_t;  // two's complement
  typedef logic [AppMagWidth-1:0] app_mag_t;
  typedef logic [MagWidth-1:0] msg_mag_t;

  // Check-node record of one lane: both output magnitudes, the index of the smallest input
  // and the sign of every outgoing message.
  typedef struct packed {
    msg_mag_t               mag1;
    msg_mag_t               mag2;
    logic [DegreeWidth-1:0] index;
    logic [MaxDegree-1:0]   signs;
  } cn_record_t;

  // Finalized row state of one lane kept for the write-back of a layer.
  typedef struct packed {
    msg_mag_t               mag1;
    msg_mag_t               mag2;
    logic [DegreeWidth-1:0] index;
    logic                   parity;
  } cn_final_t;

  // Q buffer entry of one lane: the variable message and the sign of the APP value it
  // came from, for sign-change tracking.
  typedef struct packed {
    logic old_sign;
    app_t q;
  } q_entry_t;

  // ARITHMETIC
  // Sums of an APP or Q value and a message are formed two bits wider.
  typedef logic signed [AppWidth+1:0] sum_t;

  localparam sum_t SumHigh = sum_t'(AppMax);
  localparam sum_t SumLow = -sum_t'(AppMax);
  localparam app_t AppHigh = app_t'(AppMax);
  localparam app_t AppLow = -AppHigh;
  localparam logic [AppMagWidth+1:0] ScaledHigh = (AppMagWidth + 2)'(MsgMax);

  function automatic logic negative(app_t value);
    return value[AppWidth-1];
  endfunction

  function automatic sum_t widen(app_t value);
    return sum_t'(signed'(value));
  endfunction

  function automatic sum_t message_value(logic minus, msg_mag_t magnitude);
    sum_t value;
    value = sum_t'({1'b0, magnitude});
    return minus ? -value : value;
  endfunction

  function automatic app_t sat_app(sum_t value);
    if (value > SumHigh) begin
      return AppHigh;
    end else if (value < SumLow) begin
      return AppLow;
    end
    return app_t'($unsigned(value));
  endfunction

  function automatic app_mag_t magnitude_of(app_t value);
    return app_mag_t'(negative(value) ? -value : value);
  endfunction

  function automatic msg_mag_t normalize(app_mag_t magnitude);
    logic [AppMagWidth+1:0] scaled;
    scaled = ((AppMagWidth + 2)'(magnitude) + ((AppMagWidth + 2)'(magnitude) << 1)) >> 2;
    if (scaled > ScaledHigh) begin
      return msg_mag_t'(ScaledHigh);
    end
    return msg_mag_t'(scaled);
  endfunction

endpackage
