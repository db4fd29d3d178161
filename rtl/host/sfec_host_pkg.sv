// Widths and helpers shared by the host's register file, fetch and completion units.
package sfec_host_pkg;
  import sfec_pkg::*;

  localparam int unsigned RingWidth = $clog2(NumRings);
  localparam int unsigned SizeLog2Width = $clog2(RingSizeLog2Max + 1);
  localparam int unsigned SlotWidth = RingSizeLog2Max;
  localparam int unsigned BurstWidth = $clog2(MaxBurstBeats + 1);

  // Words 12 to 15 are reserved in every ring's descriptor, so they are not stored
  localparam int unsigned DescWords = 12;
  localparam int unsigned DescBits = 32 * DescWords;

  // REGISTER FIELDS
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlWeightLsb = 8;
  localparam int unsigned CmdResetIndexBit = 0;
  localparam int unsigned CmdClearErrorBit = 1;
  localparam int unsigned HarqCtrlClearBit = 0;
  localparam int unsigned PerfCtrlClearBit = 0;

  typedef logic [RingWidth-1:0] ring_t;
  typedef logic [SizeLog2Width-1:0] size_log2_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [RingWeightWidth-1:0] weight_t;

  // Slot mask of a ring with 2^size_log2 entries
  function automatic slot_t slot_mask(size_log2_t size_log2);
    slot_t mask;
    for (int unsigned bit_index = 0; bit_index < SlotWidth; bit_index++) begin
      mask[bit_index] = (bit_index < 32'(size_log2));
    end
    return mask;
  endfunction

  // FETCH PROGRESS
  // Cycles one turn can hold off another ring: each burst of the turn costs its issue
  // cycle and up to three cycles of waiting for its ring. Used by the checkers only.
  typedef logic [7:0] wait_t;

  function automatic wait_t turn_cycles(weight_t weight);
    wait_t quota;
    quota = (weight == '0) ? wait_t'(1) : wait_t'(weight);
    return 4 * quota - 3;
  endfunction

  // First requester after the previous grant, in ring order
  function automatic ring_t round_robin(logic [NumRings-1:0] request, ring_t previous);
    ring_t choice;
    choice = previous;
    for (int unsigned step = NumRings; step >= 1; step--) begin
      ring_t candidate;
      candidate = previous + ring_t'(step);
      if (request[candidate]) begin
        choice = candidate;
      end
    end
    return choice;
  endfunction

endpackage
