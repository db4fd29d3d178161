// Self-checking testbench of the common blocks.
module tb_common;
  import sfec_pkg::*;
  import sfec_crc_pkg::*;

  import "DPI-C" function void ref_divide(
    input  longint unsigned numerator,
    input  longint unsigned denominator,
    output longint unsigned quotient,
    output longint unsigned remainder
  );
  import "DPI-C" function int unsigned ref_crc(
    input int unsigned state,
    input longint unsigned data,
    input int bits,
    input int unsigned poly,
    input int width
  );

  logic clk = 1'b0;
  logic rst_n;
  int   errors = 0;

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("FAIL: %s", message);
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // RAM UNDER TEST
  // Each RAM is driven with random writes and reads against a shadow array.
  localparam int unsigned MacroWidth = 100;
  localparam int unsigned MacroDepth = 300;
  localparam int unsigned FlopWidth = 32;
  localparam int unsigned FlopDepth = 64;
  localparam int unsigned OneMacroWidth = 40;
  localparam int unsigned OneMacroDepth = 600;

  logic                             rm_we;
  logic                             rm_re;
  logic [   $clog2(MacroDepth)-1:0] rm_waddr;
  logic [   $clog2(MacroDepth)-1:0] rm_raddr;
  logic [           MacroWidth-1:0] rm_wdata;
  logic [           MacroWidth-1:0] rm_rdata;

  logic                             rf_we;
  logic                             rf_re;
  logic [    $clog2(FlopDepth)-1:0] rf_waddr;
  logic [    $clog2(FlopDepth)-1:0] rf_raddr;
  logic [            FlopWidth-1:0] rf_wdata;
  logic [            FlopWidth-1:0] rf_rdata;

  logic                             pm_en;
  logic                             pm_we;
  logic [$clog2(OneMacroDepth)-1:0] pm_addr;
  logic [        OneMacroWidth-1:0] pm_wdata;
  logic [        OneMacroWidth-1:0] pm_rdata;

  logic                             pf_en;
  logic                             pf_we;
  logic [    $clog2(FlopDepth)-1:0] pf_addr;
  logic [            FlopWidth-1:0] pf_wdata;
  logic [            FlopWidth-1:0] pf_rdata;

  sfec_ram_1r1w #(
      .Width(MacroWidth),
      .Depth(MacroDepth)
  ) u_ram_macro (
      .clk  (clk),
      .we   (rm_we),
      .waddr(rm_waddr),
      .wdata(rm_wdata),
      .re   (rm_re),
      .raddr(rm_raddr),
      .rdata(rm_rdata)
  );

  sfec_ram_1r1w #(
      .Width(FlopWidth),
      .Depth(FlopDepth)
  ) u_ram_flop (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  sfec_ram_1p #(
      .Width(OneMacroWidth),
      .Depth(OneMacroDepth)
  ) u_ram_1p_macro (
      .clk  (clk),
      .en   (pm_en),
      .we   (pm_we),
      .addr (pm_addr),
      .wdata(pm_wdata),
      .rdata(pm_rdata)
  );

  sfec_ram_1p #(
      .Width(FlopWidth),
      .Depth(FlopDepth)
  ) u_ram_1p_flop (
      .clk  (clk),
      .en   (pf_en),
      .we   (pf_we),
      .addr (pf_addr),
      .wdata(pf_wdata),
      .rdata(pf_rdata)
  );

  function automatic logic [127:0] random_wide();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Words written to a RAM under test, and the word that a read must return. Read data
  // holds until the next read.
  /* verilator lint_off DECLFILENAME */
  class ram_shadow #(
      int unsigned Width = 32,
      int unsigned Depth = 64
  );
    typedef logic [$clog2(Depth)-1:0] address_t;

    logic [Width-1:0] word   [Depth];
    bit               written[Depth];
    logic [Width-1:0] expected;
    bit               check = 0;

    function void read(address_t address);
      check    = written[address];
      expected = word[address];
    endfunction

    function void write(address_t address, logic [Width-1:0] data);
      word[address]    = data;
      written[address] = 1;
    endfunction

    function bit differs(logic [Width-1:0] data);
      return check && data !== expected;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  task automatic test_ram_1r1w();
    ram_shadow #(MacroWidth, MacroDepth) macro_ram = new();
    ram_shadow #(FlopWidth, FlopDepth)   flop_ram = new();
    int                                  checks = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      rm_we = ($urandom_range(0, 1) == 1);
      rm_re = ($urandom_range(0, 2) != 0);
      rm_waddr = $clog2(MacroDepth)'($urandom_range(0, MacroDepth - 1));
      rm_raddr = ($urandom_range(0, 3) == 0) ? rm_waddr :
          $clog2(MacroDepth)'($urandom_range(0, MacroDepth - 1));
      rm_wdata = MacroWidth'(random_wide());
      rf_we = ($urandom_range(0, 1) == 1);
      rf_re = ($urandom_range(0, 2) != 0);
      rf_waddr = $clog2(FlopDepth)'($urandom_range(0, FlopDepth - 1));
      rf_raddr = ($urandom_range(0, 3) == 0) ? rf_waddr :
          $clog2(FlopDepth)'($urandom_range(0, FlopDepth - 1));
      rf_wdata = $urandom();
      if (rm_re) macro_ram.read(rm_raddr);
      if (rf_re) flop_ram.read(rf_raddr);
      tick();
      if (macro_ram.differs(rm_rdata)) fail($sformatf("1r1w macro read %h", rm_rdata));
      if (flop_ram.differs(rf_rdata)) fail($sformatf("1r1w flop read %h", rf_rdata));
      checks += int'(macro_ram.check) + int'(flop_ram.check);
      if (rm_we) macro_ram.write(rm_waddr, rm_wdata);
      if (rf_we) flop_ram.write(rf_waddr, rf_wdata);
    end
    rm_we = 0;
    rm_re = 0;
    rf_we = 0;
    rf_re = 0;
    if (checks < 10000) fail("1r1w: too few reads checked");
  endtask

  task automatic test_ram_1p();
    ram_shadow #(OneMacroWidth, OneMacroDepth) macro_ram = new();
    ram_shadow #(FlopWidth, FlopDepth)         flop_ram = new();
    int                                        checks = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      pm_en = ($urandom_range(0, 3) != 0);
      pm_we = ($urandom_range(0, 1) == 1);
      pm_addr = $clog2(OneMacroDepth)'($urandom_range(0, OneMacroDepth - 1));
      pm_wdata = OneMacroWidth'(random_wide());
      pf_en = ($urandom_range(0, 3) != 0);
      pf_we = ($urandom_range(0, 1) == 1);
      pf_addr = $clog2(FlopDepth)'($urandom_range(0, FlopDepth - 1));
      pf_wdata = $urandom();
      if (pm_en && !pm_we) macro_ram.read(pm_addr);
      if (pf_en && !pf_we) flop_ram.read(pf_addr);
      tick();
      if (macro_ram.differs(pm_rdata)) fail($sformatf("1p macro read %h", pm_rdata));
      if (flop_ram.differs(pf_rdata)) fail($sformatf("1p flop read %h", pf_rdata));
      checks += int'(macro_ram.check) + int'(flop_ram.check);
      if (pm_en && pm_we) macro_ram.write(pm_addr, pm_wdata);
      if (pf_en && pf_we) flop_ram.write(pf_addr, pf_wdata);
    end
    pm_en = 0;
    pf_en = 0;
    if (checks < 10000) fail("1p: too few reads checked");
  endtask

  // FIFO AND SKID UNDER TEST
  localparam int unsigned FifoWidth = 16;
  localparam int unsigned FifoDepth = 5;

  logic                           fifo_in_valid;
  logic                           fifo_in_ready;
  logic [          FifoWidth-1:0] fifo_in_data;
  logic                           fifo_out_valid;
  logic                           fifo_out_ready;
  logic [          FifoWidth-1:0] fifo_out_data;
  logic [$clog2(FifoDepth+1)-1:0] fifo_count;

  logic                           skid_in_valid;
  logic                           skid_in_ready;
  logic [          FifoWidth-1:0] skid_in_data;
  logic                           skid_out_valid;
  logic                           skid_out_ready;
  logic [          FifoWidth-1:0] skid_out_data;

  sfec_fifo #(
      .Width(FifoWidth),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  sfec_skid #(
      .Width(FifoWidth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  localparam int unsigned RamFifoWidth = 128;
  localparam int unsigned RamFifoDepth = 48;

  logic                              rfifo_in_valid;
  logic                              rfifo_in_ready;
  logic [          RamFifoWidth-1:0] rfifo_in_data;
  logic                              rfifo_out_valid;
  logic                              rfifo_out_ready;
  logic [          RamFifoWidth-1:0] rfifo_out_data;
  logic [$clog2(RamFifoDepth+4)-1:0] rfifo_count;

  sfec_ram_fifo #(
      .Width(RamFifoWidth),
      .Depth(RamFifoDepth)
  ) u_ram_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rfifo_in_valid),
      .in_ready (rfifo_in_ready),
      .in_data  (rfifo_in_data),
      .out_valid(rfifo_out_valid),
      .out_ready(rfifo_out_ready),
      .out_data (rfifo_out_data),
      .count    (rfifo_count)
  );

  task automatic test_queues();
    logic [FifoWidth-1:0] fifo_model[$];
    logic [FifoWidth-1:0] skid_model[$];
    logic [FifoWidth-1:0] next_fifo = 0;
    logic [FifoWidth-1:0] next_skid = 0;
    int fifo_pops = 0;
    int skid_pops = 0;
    int skid_streak = 0;
    int skid_best_streak = 0;
    bit fifo_was_full = 0;
    logic [RamFifoWidth-1:0] rfifo_model[$];
    int rfifo_pops = 0;
    int rfifo_streak = 0;
    int rfifo_best_streak = 0;
    bit rfifo_was_full = 0;
    for (int cycle = 0; cycle < 20000; cycle++) begin
      // Phases of light and heavy back-pressure
      int busy_level = (cycle / 2000) % 3;
      fifo_in_valid = ($urandom_range(0, 3) != 0);
      fifo_in_data = next_fifo;
      fifo_out_ready = ($urandom_range(0, 2) >= busy_level);
      skid_in_valid = (busy_level == 0) || ($urandom_range(0, 3) != 0);
      skid_in_data = next_skid;
      skid_out_ready = (busy_level == 0) || ($urandom_range(0, 2) >= busy_level);
      rfifo_in_valid = (busy_level == 0) || ($urandom_range(0, 2) != 0);
      rfifo_in_data = RamFifoWidth'(random_wide());
      rfifo_out_ready = (busy_level == 0) || ($urandom_range(0, 3) >= busy_level + 1);
      #1;
      if (rfifo_count != $bits(rfifo_count)'(rfifo_model.size())) fail("ram fifo count");
      if (rfifo_model.size() >= RamFifoDepth + 3) rfifo_was_full = 1;
      if (rfifo_out_valid && rfifo_out_ready) begin
        if (rfifo_model.size() == 0 || rfifo_out_data !== rfifo_model[0]) begin
          fail($sformatf("ram fifo data %h", rfifo_out_data));
        end else begin
          void'(rfifo_model.pop_front());
        end
        rfifo_pops++;
        rfifo_streak++;
        if (rfifo_streak > rfifo_best_streak) rfifo_best_streak = rfifo_streak;
      end else begin
        rfifo_streak = 0;
      end
      if (rfifo_in_valid && rfifo_in_ready) rfifo_model.push_back(rfifo_in_data);
      if (fifo_count != $bits(fifo_count)'(fifo_model.size())) fail("fifo count");
      if (fifo_out_valid != (fifo_model.size() != 0)) fail("fifo out_valid");
      if (fifo_in_ready != (fifo_model.size() < FifoDepth)) fail("fifo in_ready");
      if (fifo_model.size() == FifoDepth) fifo_was_full = 1;
      if (fifo_out_valid && fifo_out_ready) begin
        if (fifo_out_data !== fifo_model[0]) fail($sformatf("fifo data %h", fifo_out_data));
        void'(fifo_model.pop_front());
        fifo_pops++;
      end
      if (fifo_in_valid && fifo_in_ready) begin
        fifo_model.push_back(fifo_in_data);
        next_fifo++;
      end
      if (skid_out_valid && skid_out_ready) begin
        if (skid_model.size() == 0 || skid_out_data !== skid_model[0]) begin
          fail($sformatf("skid data %h", skid_out_data));
        end else begin
          void'(skid_model.pop_front());
        end
        skid_pops++;
        skid_streak++;
        if (skid_streak > skid_best_streak) skid_best_streak = skid_streak;
      end else begin
        skid_streak = 0;
      end
      if (skid_in_valid && skid_in_ready) begin
        skid_model.push_back(skid_in_data);
        next_skid++;
      end
      if (skid_model.size() > 2) fail("skid holds more than two entries");
      tick();
    end
    fifo_in_valid = 0;
    skid_in_valid = 0;
    if (fifo_pops < 5000 || !fifo_was_full) fail("fifo traffic too low");
    if (skid_pops < 5000) fail("skid traffic too low");
    if (skid_best_streak < 1000) fail("skid does not stream one beat a cycle");
    rfifo_in_valid = 0;
    if (rfifo_pops < 5000 || !rfifo_was_full) fail("ram fifo traffic too low");
    if (rfifo_best_streak < 1000) fail("ram fifo does not stream one beat a cycle");
  endtask

  // DIVIDERS UNDER TEST
  localparam int unsigned NumWidth = 32;
  localparam int unsigned DenWidth = 20;
  localparam int unsigned DividerCount = 3;
  localparam int unsigned DividerStepBits[DividerCount] = '{1, 4, 3};

  logic                div_start;
  logic                div_ready       [DividerCount];
  logic [NumWidth-1:0] div_numerator;
  logic [DenWidth-1:0] div_denominator;
  logic                div_done        [DividerCount];
  logic [NumWidth-1:0] div_quotient    [DividerCount];
  logic [DenWidth-1:0] div_remainder   [DividerCount];

  for (genvar unit = 0; unit < DividerCount; unit++) begin : g_divider
    sfec_divider #(
        .NumWidth(NumWidth),
        .DenWidth(DenWidth),
        .StepBits(DividerStepBits[unit])
    ) u_divider (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (div_start),
        .ready      (div_ready[unit]),
        .numerator  (div_numerator),
        .denominator(div_denominator),
        .done       (div_done[unit]),
        .quotient   (div_quotient[unit]),
        .remainder  (div_remainder[unit])
    );
  end

  task automatic test_divider();
    longint unsigned quotient;
    longint unsigned remainder;
    int unsigned expected_cycles[DividerCount];
    for (int unit = 0; unit < DividerCount; unit++) begin
      expected_cycles[unit] = (NumWidth + DividerStepBits[unit] - 1) / DividerStepBits[unit];
    end
    for (int trial = 0; trial < 3000; trial++) begin
      int cycles = 0;
      int unsigned pending = DividerCount;
      bit finished[DividerCount];
      case (trial % 6)
        0: div_numerator = $urandom();
        1: div_numerator = NumWidth'($urandom_range(0, 1000));
        2: div_numerator = '1;
        default: div_numerator = $urandom() >> $urandom_range(0, 31);
      endcase
      case (trial % 5)
        0: div_denominator = 1;
        1: div_denominator = '1;
        default:
        div_denominator = DenWidth'($urandom_range(1, (1 << $urandom_range(1, DenWidth)) - 1));
      endcase
      if (div_denominator == 0) div_denominator = 1;
      for (int unit = 0; unit < DividerCount; unit++) begin
        if (!div_ready[unit]) fail($sformatf("divider %0d not ready", unit));
        finished[unit] = 0;
      end
      div_start = 1;
      tick();
      div_start = 0;
      ref_divide(longint'(div_numerator), longint'(div_denominator), quotient, remainder);
      while (pending != 0) begin
        tick();
        cycles++;
        if (cycles > NumWidth + 2) begin
          fail("divider timeout");
          break;
        end
        for (int unit = 0; unit < DividerCount; unit++) begin
          if (div_done[unit] && !finished[unit]) begin
            finished[unit] = 1;
            pending--;
            if (cycles != expected_cycles[unit]) begin
              fail($sformatf("divider %0d took %0d cycles", unit, cycles));
            end
            if (div_quotient[unit] != NumWidth'(quotient) ||
                div_remainder[unit] != DenWidth'(remainder)) begin
              fail($sformatf(
                   "divider %0d: %0d / %0d gave %0d rem %0d",
                   unit,
                   div_numerator,
                   div_denominator,
                   div_quotient[unit],
                   div_remainder[unit]
                   ));
            end
          end
        end
      end
    end
  endtask

  // BURST SPLIT UNDER TEST
  logic              split_in_valid;
  logic              split_in_ready;
  beat_addr_t        split_in_addr;
  logic       [19:0] split_in_beats;
  logic              split_out_valid;
  logic              split_out_ready;
  beat_addr_t        split_out_addr;
  logic       [ 3:0] split_out_len;
  logic              split_out_last;

  sfec_burst_split u_burst_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_in_valid),
      .in_ready (split_in_ready),
      .in_addr  (split_in_addr),
      .in_beats (split_in_beats),
      .out_valid(split_out_valid),
      .out_ready(split_out_ready),
      .out_addr (split_out_addr),
      .out_len  (split_out_len),
      .out_last (split_out_last)
  );

  task automatic test_burst_split();
    beat_addr_t run_addr         [$];
    int         run_beats        [$];
    beat_addr_t expect_addr;
    int         expect_left;
    bit         in_run = 0;
    int         runs_done = 0;
    int         bursts = 0;
    int         runs_total = 400;
    int         posted = 0;
    split_in_valid = 0;
    for (int cycle = 0; cycle < 200000 && runs_done < runs_total; cycle++) begin
      if (!split_in_valid && posted < runs_total) begin
        split_in_valid = ($urandom_range(0, 3) != 0);
        split_in_addr  = {$urandom(), $urandom()};
        if (posted % 4 == 0) split_in_addr[5:0] = 6'($urandom_range(56, 63));
        case (posted % 5)
          0: split_in_beats = 20'($urandom_range(1, 16));
          1: split_in_beats = 20'($urandom_range(1, 200));
          2: split_in_beats = 20'($urandom_range(1, 3000));
          3: split_in_beats = 1;
          default: split_in_beats = 20'($urandom_range(60, 70));
        endcase
        if (posted == 7) split_in_beats = 20'hFFFFF;
      end
      split_out_ready = (cycle % 1000 < 500) || ($urandom_range(0, 1) == 1);
      #1;
      if (split_out_valid && split_out_ready) begin
        int len = int'(split_out_len) + 1;
        int room = 64 - int'(split_out_addr[5:0]);
        int want;
        if (!in_run) begin
          if (run_addr.size() == 0) begin
            fail("burst without a run");
            break;
          end
          expect_addr = run_addr.pop_front();
          expect_left = run_beats.pop_front();
          in_run = 1;
        end
        want = (expect_left < 16) ? expect_left : 16;
        if (room < want) want = room;
        if (split_out_addr != expect_addr) fail("burst address not contiguous");
        if (len != want) fail($sformatf("burst of %0d beats, expected %0d", len, want));
        if (int'(split_out_addr[5:0]) + len > 64) fail("burst crosses 4 KB");
        expect_addr = expect_addr + BeatAddrWidth'(len);
        expect_left -= len;
        if (split_out_last != (expect_left == 0)) fail("out_last wrong");
        if (split_out_last) begin
          in_run = 0;
          runs_done++;
        end
        bursts++;
      end
      if (split_in_valid && split_in_ready) begin
        run_addr.push_back(split_in_addr);
        run_beats.push_back(int'(split_in_beats));
        posted++;
        tick();
        split_in_valid = 0;
      end else begin
        tick();
      end
    end
    if (runs_done != runs_total) fail($sformatf("burst split finished %0d runs", runs_done));
  endtask

  // CRC FUNCTIONS
  function automatic int unsigned crc_pkg_step(int code, int unsigned state, logic [63:0] data,
                                               int unsigned bits);
    case (code)
      0: return int'(crc24a_next(24'(state), data, bits));
      1: return int'(crc24b_next(24'(state), data, bits));
      2: return int'(crc24c_next(24'(state), data, bits));
      3: return int'(crc16_next(16'(state), data, bits));
      4: return int'(crc11_next(11'(state), data, bits));
      default: return int'(crc6_next(6'(state), data, bits));
    endcase
  endfunction

  task automatic test_crc(string path);
    int unsigned polys[6] = '{Crc24aPoly, Crc24bPoly, Crc24cPoly, Crc16Poly, Crc11Poly, Crc6Poly};
    int widths[6] = '{24, 24, 24, 16, 11, 6};
    int file;
    int vectors = 0;

    // Against py3gpp nrCRCEncode
    file = $fopen(path, "r");
    if (file == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while (!$feof(
        file
    )) begin
      int code;
      int length;
      int unsigned expected;
      int unsigned state = 0;
      int unsigned serial = 0;
      if ($fscanf(file, "%d %d %h", code, length, expected) != 3) break;
      for (int start = 0; start < length; start += 64) begin
        logic [63:0] word;
        int bits = (length - start < 64) ? length - start : 64;
        void'($fscanf(file, "%h", word));
        state  = crc_pkg_step(code, state, word, bits);
        serial = ref_crc(serial, word, bits, polys[code], widths[code]);
      end
      if (state != expected)
        fail($sformatf("crc poly %0d length %0d: %h, py3gpp %h", code, length, state, expected));
      if (serial != expected) fail("bit-serial reference disagrees with py3gpp");
      vectors++;
    end
    $fclose(file);
    if (vectors < 100) fail($sformatf("only %0d CRC vectors read", vectors));

    // Against the bit-serial reference, any start state and step size
    for (int trial = 0; trial < 20000; trial++) begin
      int code = trial % 6;
      int unsigned state = $urandom() & ((1 << widths[code]) - 1);
      logic [63:0] data = {$urandom(), $urandom()};
      int unsigned bits = (trial % 3 == 0) ? 64 : $urandom_range(1, 64);
      if (crc_pkg_step(
              code, state, data, bits
          ) != ref_crc(
              state, data, int'(bits), polys[code], widths[code]
          )) begin
        fail($sformatf("crc step poly %0d bits %0d", code, bits));
      end
    end
  endtask

  // SEQUENCE
  initial begin
    string vectors;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "crc_vectors.txt";
    rst_n = 0;
    rm_we = 0;
    rm_re = 0;
    rf_we = 0;
    rf_re = 0;
    pm_en = 0;
    pf_en = 0;
    fifo_in_valid = 0;
    fifo_out_ready = 0;
    skid_in_valid = 0;
    skid_out_ready = 0;
    rfifo_in_valid = 0;
    rfifo_out_ready = 0;
    div_start = 0;
    split_in_valid = 0;
    split_out_ready = 0;
    repeat (4) tick();
    rst_n = 1;
    test_ram_1r1w();
    test_ram_1p();
    test_queues();
    test_divider();
    test_burst_split();
    test_crc(vectors);
    if (errors != 0) $fatal(1, "test-common: %0d errors", errors);
    $display("test-common: 1 passed, 0 failed");
    $finish;
  end

endmodule
