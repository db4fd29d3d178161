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

  // BANKS AND SEGMENTS
  localparam int unsigned NumBanks = 2;
  localparam int unsigned MaxSegments = 4;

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

  // NUMBERS
  localparam int unsigned MagWidth = MsgWidth - 1;
  localparam int unsigned AppMagWidth = AppWidth - 1;

  typedef logic signed [AppWidth-1:0] app_t;
  typedef logic [AppMagWidth-1:0] app_mag_t;
  typedef logic [MagWidth-1:0] msg_mag_t;

  // Check-node record of one lane: both output magnitudes, the index of the smallest input
  // and the sign of every outgoing message.
  typedef struct packed {
    msg_mag_t                 mag1;
    msg_mag_t                 mag2;
    logic [DegreeWidth-1:0]   index;
    logic [MaxDegree-1:0]     signs;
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

  // SATURATION AND NORMALIZATION
  function automatic app_t sat_app(logic signed [AppWidth+1:0] value);
    if (value > (AppWidth + 2)'(AppMax)) begin
      return app_t'(AppMax);
    end else if (value < -(AppWidth + 2)'(AppMax)) begin
      return app_t'(-AppMax);
    end
    return app_t'(value);
  endfunction

  function automatic msg_mag_t normalize(app_mag_t magnitude);
    logic [AppMagWidth+1:0] scaled;
    scaled = ((AppMagWidth + 2)'(magnitude) + ((AppMagWidth + 2)'(magnitude) << 1)) >> 2;
    if (scaled > (AppMagWidth + 2)'(MsgMax)) begin
      return msg_mag_t'(MsgMax);
    end
    return msg_mag_t'(scaled);
  endfunction

endpackage
