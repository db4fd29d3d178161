// Unit testbench top: controller and two engines with flat stream ports.
module sfec_ldcore_tb
  import sfec_pkg::*;
#(
    parameter  int unsigned Lanes    = NumLanes,
    localparam int unsigned PortBits = NumEngines * 16 * 16  // 16 fields of 16 bits an engine
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // LLR STREAM
    input  logic                          llr_valid,
    output logic                          llr_ready,
    input  logic                          llr_sop,
    input  logic                          llr_eop,
    input  logic       [ JobTagWidth-1:0] cmd_job,
    input  logic       [CbIndexWidth-1:0] cmd_index,
    input  logic                          cmd_base_graph,
    input  logic       [      ZWidth-1:0] cmd_z,
    input  logic       [   ZSetWidth-1:0] cmd_z_set,
    input  logic       [      KWidth-1:0] cmd_k_prime,
    input  logic       [    RowWidth-1:0] cmd_rows,
    input  logic       [   IterWidth-1:0] cmd_max_iter,
    input  logic                          cmd_early_term,
    input  logic       [             1:0] cmd_crc_sel,
    input  logic       [ ColumnWidth-1:0] llr_column,
    input  logic       [  GroupWidth-1:0] llr_group,
    input  llr_group_t                    llr_data,
    // HARD DECISIONS
    output logic       [  NumEngines-1:0] hd_valid,
    input  logic       [  NumEngines-1:0] hd_ready,
    output logic       [  NumEngines-1:0] hd_sop,
    output logic       [  NumEngines-1:0] hd_eop,
    output logic       [            63:0] hd0_data,
    output logic       [            63:0] hd1_data,
    output logic       [ JobTagWidth-1:0] hd0_job,
    output logic       [ JobTagWidth-1:0] hd1_job,
    output logic       [CbIndexWidth-1:0] hd0_index,
    output logic       [CbIndexWidth-1:0] hd1_index,
    output logic       [   IterWidth-1:0] hd0_iterations,
    output logic       [   IterWidth-1:0] hd1_iterations,
    output logic       [  NumEngines-1:0] hd_converged,
    // STATUS
    output logic       [  NumEngines-1:0] engine_busy,
    output logic       [  NumEngines-1:0] engine_packed,
    output logic       [  NumEngines-1:0] engine_read,
    output logic       [  NumEngines-1:0] engine_write,
    output logic                          blocks_done,
    output logic       [  NumEngines-1:0] readout_pass_over,
    output logic       [  NumEngines-1:0] load_queue_full,
    // ENGINE PORTS
    output logic       [            15:0] lane_count,
    output logic       [    PortBits-1:0] engine_port
);

  sfec_llr_if llr_stream ();
  sfec_hd_if hd0 ();
  sfec_hd_if hd1 ();
  sfec_status_if status ();
  sfec_eng_if #(.Lanes(Lanes)) eng0 ();
  sfec_eng_if #(.Lanes(Lanes)) eng1 ();

  // STIMULUS
  always_comb begin
    llr_stream.valid          = llr_valid;
    llr_stream.sop            = llr_sop;
    llr_stream.eop            = llr_eop;
    llr_stream.cmd            = '0;
    llr_stream.cmd.job        = cmd_job;
    llr_stream.cmd.index      = cmd_index;
    llr_stream.cmd.base_graph = cmd_base_graph;
    llr_stream.cmd.z          = cmd_z;
    llr_stream.cmd.z_set      = cmd_z_set;
    llr_stream.cmd.k_prime    = cmd_k_prime;
    llr_stream.cmd.k          = cmd_base_graph ? KWidth'(10 * cmd_z) : KWidth'(22 * cmd_z);
    llr_stream.cmd.rows       = cmd_rows;
    llr_stream.cmd.max_iter   = cmd_max_iter;
    llr_stream.cmd.early_term = cmd_early_term;
    llr_stream.cmd.crc_sel    = crc_sel_e'(cmd_crc_sel);
    llr_stream.column         = llr_column;
    llr_stream.group          = llr_group;
    llr_stream.llr            = llr_data;
  end

  assign llr_ready = llr_stream.ready;

  // DESIGN
  sfec_ldctl #(
      .Lanes(Lanes)
  ) u_ldctl (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_in(llr_stream),
      .hd0   (hd0),
      .hd1   (hd1),
      .status(status),
      .eng0  (eng0),
      .eng1  (eng1)
  );

  sfec_ldcore #(
      .Lanes(Lanes)
  ) u_ldcore0 (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng0)
  );

  sfec_ldcore #(
      .Lanes(Lanes)
  ) u_ldcore1 (
      .clk  (clk),
      .rst_n(rst_n),
      .eng  (eng1)
  );

  // OBSERVATION
  assign hd0.ready = hd_ready[0];
  assign hd1.ready = hd_ready[1];
  assign hd_valid = {hd1.valid, hd0.valid};
  assign hd_sop = {hd1.sop, hd0.sop};
  assign hd_eop = {hd1.eop, hd0.eop};
  assign hd0_data = hd0.data;
  assign hd1_data = hd1.data;
  assign hd0_job = hd0.job;
  assign hd1_job = hd1.job;
  assign hd0_index = hd0.index;
  assign hd1_index = hd1.index;
  assign hd0_iterations = hd0.iterations;
  assign hd1_iterations = hd1.iterations;
  assign hd_converged = {hd1.converged, hd0.converged};
  assign engine_busy = status.engine_busy;
  assign engine_read = {eng1.rd_valid && !eng1.rd_readout, eng0.rd_valid && !eng0.rd_readout};
  assign engine_write = {eng1.wr_valid, eng0.wr_valid};
  assign engine_packed = {eng1.pack != sfec_ld_pkg::PACK_ONE, eng0.pack != sfec_ld_pkg::PACK_ONE};
  assign blocks_done = status.blocks_done;

  // A read-out that passes over a lower segment whose lanes still drain
  assign readout_pass_over = {
    u_ldctl.u_engine1.u_sched.selecting && u_ldctl.u_engine1.u_sched.out_free &&
        ((u_ldctl.u_engine1.u_sched.candidates &
          (u_ldctl.u_engine1.u_sched.candidate_first - 1'b1)) != '0),
    u_ldctl.u_engine0.u_sched.selecting && u_ldctl.u_engine0.u_sched.out_free &&
        ((u_ldctl.u_engine0.u_sched.candidates &
          (u_ldctl.u_engine0.u_sched.candidate_first - 1'b1)) != '0)
  };

  // A bank load while four committed blocks wait in the output buffer
  assign load_queue_full = {
    eng1.load_valid &&
        ((u_ldctl.u_engine1.u_out.queue_count + 3'(u_ldctl.u_engine1.u_out.stream_active)) == 3'd4),
    eng0.load_valid &&
        ((u_ldctl.u_engine0.u_out.queue_count + 3'(u_ldctl.u_engine0.u_out.stream_active)) == 3'd4)
  };

  // ENGINE PORT FIELDS
  // Each field is widened to 16 bits at the index the C++ side reads it from.
  localparam int unsigned FieldRead = 0;  // source, bypass, fresh, last, first, readout, valid
  localparam int unsigned FieldReadColumn = 1;
  localparam int unsigned FieldReadShift = 2;
  localparam int unsigned FieldReadRow = 3;
  localparam int unsigned FieldReadSlot = 4;
  localparam int unsigned FieldWrite = 5;  // last, first, valid
  localparam int unsigned FieldWriteColumn = 6;
  localparam int unsigned FieldWriteSlot = 7;
  localparam int unsigned FieldWriteSegments = 8;
  localparam int unsigned FieldSetup = 9;  // pack, decode bank
  localparam int unsigned FieldZ = 10;
  localparam int unsigned FieldLoad = 11;  // bank, valid
  localparam int unsigned FieldLoadColumn = 12;
  localparam int unsigned FieldLoadGroup = 13;

  logic [NumEngines-1:0][15:0][15:0] port_fields;

  assign lane_count  = 16'(Lanes);
  assign engine_port = port_fields;

  always_comb begin
    port_fields = '0;
    port_fields[0][FieldRead] = 16'({
      eng0.rd_source,
      eng0.rd_bypass,
      eng0.rd_fresh,
      eng0.rd_last,
      eng0.rd_first,
      eng0.rd_readout,
      eng0.rd_valid
    });
    port_fields[0][FieldReadColumn] = 16'(eng0.rd_column);
    port_fields[0][FieldReadShift] = 16'(eng0.rd_shift);
    port_fields[0][FieldReadRow] = 16'(eng0.rd_row);
    port_fields[0][FieldReadSlot] = 16'(eng0.rd_slot);
    port_fields[0][FieldWrite] = 16'({eng0.wr_last, eng0.wr_first, eng0.wr_valid});
    port_fields[0][FieldWriteColumn] = 16'(eng0.wr_column);
    port_fields[0][FieldWriteSlot] = 16'(eng0.wr_slot);
    port_fields[0][FieldWriteSegments] = 16'(eng0.wr_segments);
    port_fields[0][FieldSetup] = 16'({eng0.pack, eng0.decode_bank});
    port_fields[0][FieldZ] = 16'(eng0.z);
    port_fields[0][FieldLoad] = 16'({eng0.load_bank, eng0.load_valid});
    port_fields[0][FieldLoadColumn] = 16'(eng0.load_column);
    port_fields[0][FieldLoadGroup] = 16'(eng0.load_group);

    port_fields[1][FieldRead] = 16'({
      eng1.rd_source,
      eng1.rd_bypass,
      eng1.rd_fresh,
      eng1.rd_last,
      eng1.rd_first,
      eng1.rd_readout,
      eng1.rd_valid
    });
    port_fields[1][FieldReadColumn] = 16'(eng1.rd_column);
    port_fields[1][FieldReadShift] = 16'(eng1.rd_shift);
    port_fields[1][FieldReadRow] = 16'(eng1.rd_row);
    port_fields[1][FieldReadSlot] = 16'(eng1.rd_slot);
    port_fields[1][FieldWrite] = 16'({eng1.wr_last, eng1.wr_first, eng1.wr_valid});
    port_fields[1][FieldWriteColumn] = 16'(eng1.wr_column);
    port_fields[1][FieldWriteSlot] = 16'(eng1.wr_slot);
    port_fields[1][FieldWriteSegments] = 16'(eng1.wr_segments);
    port_fields[1][FieldSetup] = 16'({eng1.pack, eng1.decode_bank});
    port_fields[1][FieldZ] = 16'(eng1.z);
    port_fields[1][FieldLoad] = 16'({eng1.load_bank, eng1.load_valid});
    port_fields[1][FieldLoadColumn] = 16'(eng1.load_column);
    port_fields[1][FieldLoadGroup] = 16'(eng1.load_group);
  end

  assign status.poison_sticky = 1'b0;
  assign status.poison_clear  = 1'b0;

endmodule
