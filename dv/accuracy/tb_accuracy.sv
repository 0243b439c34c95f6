// Accuracy testbench: closed-loop code tracking of bz_gnss_top against the
// double-precision receiver on the same samples

module tb_accuracy;
  import bz_pkg::*;

  // Signal generator
  import "DPI-C" function chandle bz_sg_new(
    int unsigned seed,
    real sample_rate_hz,
    real noise_sigma
  );
  import "DPI-C" function int bz_sg_add_sat(
    chandle handle,
    int code_length
  );
  import "DPI-C" function void bz_sg_set_code_chip(
    chandle handle,
    int sat,
    int component,
    int chip,
    int bit_value
  );
  import "DPI-C" function int unsigned bz_sg_code_word(
    chandle handle,
    int sat,
    int component,
    int word
  );
  import "DPI-C" function void bz_sg_set_power(
    chandle handle,
    int sat,
    real cn0_dbhz,
    real pilot_fraction,
    int pilot_quadrature
  );
  import "DPI-C" function void bz_sg_set_subcarrier(
    chandle handle,
    int sat,
    int component,
    int unsigned pattern
  );
  import "DPI-C" function void bz_sg_set_motion(
    chandle handle,
    int sat,
    real carrier_phase,
    real carrier_rate,
    real code_phase,
    real code_rate
  );
  import "DPI-C" function void bz_sg_set_data(
    chandle handle,
    int sat,
    int periods_per_symbol
  );
  import "DPI-C" function void bz_sg_set_path2(
    chandle handle,
    int sat,
    real delay,
    real amplitude,
    real phase
  );
  import "DPI-C" function void bz_sg_next(
    chandle handle,
    output int i,
    output int q
  );

  // Double-precision receiver
  import "DPI-C" function chandle bz_dp_new(
    chandle siggen,
    int sat,
    int num_chans
  );
  import "DPI-C" function void bz_dp_channel(
    chandle handle,
    int channel,
    int code_length,
    int unsigned pilot_subcarrier,
    int pilot_el,
    int pilot_wide,
    int pilot_length
  );
  import "DPI-C" function void bz_dp_data_channel(
    chandle handle,
    int channel,
    int code_length,
    int unsigned data_subcarrier,
    int data_el,
    int data_length
  );
  import "DPI-C" function void bz_dp_carrier_table(
    chandle handle,
    int on
  );
  import "DPI-C" function void bz_dp_fixed_loops(chandle handle);
  import "DPI-C" function void bz_dp_loop_word(
    chandle handle,
    int channel,
    int word,
    int unsigned value
  );
  import "DPI-C" function void bz_dp_start(
    chandle handle,
    int channel,
    longint block,
    int unsigned carrier_phase,
    int carrier_rate,
    int code_chip,
    int unsigned code_fraction,
    longint unsigned code_rate
  );
  import "DPI-C" function void bz_dp_sync(
    chandle handle,
    int channel,
    longint block
  );
  import "DPI-C" function void bz_dp_epochs(
    chandle handle,
    longint first,
    int period
  );
  import "DPI-C" function void bz_dp_sample(
    chandle handle,
    int i,
    int q
  );
  import "DPI-C" function int bz_dp_epoch(
    chandle handle,
    int channel,
    int k,
    output real code_phase,
    output real cn0
  );
  import "DPI-C" function int bz_dp_dumps(
    chandle handle,
    int channel
  );
  import "DPI-C" function real bz_dp_acf(
    int shape,
    real offset
  );

  // Campaign settings. The sample rate is 4.096 times the chip rate, so the
  // samples slide along the chips. At exactly four samples a chip the grid
  // would stay put and bias the code discriminator by a few thousandths of
  // a chip.
  localparam real SampleRate = 512.0e3;
  localparam real ChipRate = 125.0e3;
  localparam int CodeLength = 128;
  localparam real NoiseSigma = 2.0;
  localparam real PilotFraction = 0.5;
  localparam int PilotSymbolPeriods = 4;
  localparam int BitPeriods = 20;
  localparam int ElOffset = 4;
  localparam int WideOffset = 8;
  localparam int EpochFirst = 1024;
  localparam int EpochPeriod = 520;
  localparam int StartBlock = 4;
  localparam int BitSyncPeriods = 20;
  localparam int PilotSettleConstants = 3;
  localparam int DataSettleConstants = 5;
  localparam int SegmentConstants = 5;
  localparam real LowSharePerPeriod = 0.0125;
  localparam real HighSharePerPeriod = 0.05;
  localparam real ShareLimit = 0.5;
  localparam real RmseRatioLimit = 1.10;
  localparam real Cn0ErrorLimit = 1.0;
  localparam real Path2Delay = 0.1;
  localparam real Path2Amplitude = 0.5;
  localparam real Path2Phase = 0.0;
  localparam real E1CarrierHz = 1575.42e6;
  localparam real E1CodeHz = 1.023e6;
  localparam real E5aCarrierHz = 1176.45e6;
  localparam real E5aCodeHz = 10.23e6;

  // One slice of twelve channels, which simulates faster than the full
  // block. Every channel has the datapath and loop processor of the full
  // block, and the campaign needs only two.
  localparam bz_cfg_t Cfg = '{
      num_slices: 1,
      chans_per_slice: 12,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 8,
      sample_fifo_depth: 16,
      code_ram_chips: 8192,
      fft_points: 1024,
      capture_periods: 2
  };
  localparam int NumChannels = Cfg.num_slices * Cfg.chans_per_slice;
  localparam int BlockSamples = 64;
  localparam int Points = 2;
  localparam int DiscEml = 0;
  localparam int DiscHrc = 1;

  // Registers
  localparam logic [31:0] RegStatus = 'h020;
  localparam logic [31:0] RegRoundBlockLo = 'h304;
  localparam logic [31:0] RegSchedStatus = 'h300;
  localparam logic [31:0] RegLoopHeld = 'h404;
  localparam logic [31:0] RegMeasLost = 'h604;
  localparam logic [31:0] RegRingMeas = 'h740;
  localparam logic [31:0] RingBaseLo = 'h00;
  localparam logic [31:0] RingBaseHi = 'h04;
  localparam logic [31:0] RingSize = 'h08;
  localparam logic [31:0] RingCtrl = 'h0C;
  localparam logic [31:0] RingWrPtr = 'h10;
  localparam logic [31:0] RingRdPtr = 'h14;
  localparam logic [31:0] RingDrops = 'h1C;
  localparam logic [31:0] ShadowBase = 'h04000;
  localparam logic [31:0] ShadowStride = 'h80;
  localparam logic [31:0] CodeRamBase = 'h10000;
  localparam logic [31:0] CodeRamStride = 'h400;
  localparam logic [31:0] LoopBase = 'h08000;
  localparam logic [31:0] LoopStride = 'h40;

  localparam logic [31:0] ChanCode = 'h00;
  localparam logic [31:0] ChanRamBase = 'h04;
  localparam logic [31:0] ChanDataSubcarrier = 'h1C;
  localparam logic [31:0] ChanPilotSubcarrier = 'h20;
  localparam logic [31:0] ChanSpacing = 'h24;
  localparam logic [31:0] ChanCarrierRate = 'h28;
  localparam logic [31:0] ChanCodeRateLo = 'h2C;
  localparam logic [31:0] ChanCodeRateHi = 'h30;
  localparam logic [31:0] ChanCarrierPhase = 'h34;
  localparam logic [31:0] ChanCodeChip = 'h38;
  localparam logic [31:0] ChanCodeFraction = 'h3C;
  localparam logic [31:0] ChanIntegration = 'h40;
  localparam logic [31:0] ChanSync = 'h44;
  localparam logic [31:0] ChanTargetBlock = 'h48;
  localparam logic [31:0] ChanCommand = 'h4C;
  localparam logic [31:0] ChanStatus = 'h50;
  localparam int OpStart = 1;
  localparam int OpSync = 5;
  localparam int StatusPending = 1;
  localparam int StatusFifoOpen = 0;
  localparam int PilotBase = 256;

  localparam int LoopWords = 12;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlPilot = 32'h2;
  localparam logic [31:0] CtrlAiding = 32'h80;
  localparam int LockK = 4;
  localparam int Cn0K = 3;

  localparam logic [63:0] RingBase = 64'h0000_0010_0000_0000;
  localparam int RingSlots = 16;
  localparam int RecordBytes = 16 * (2 + 2 * NumChannels);

  // Clocks: 600 MHz core and 75 MHz samples, eight core cycles per sample
  logic core_clk = 1'b0;
  logic sample_clk = 1'b0;
  logic core_rst_n;
  logic sample_rst_n;

  always #833 core_clk = ~core_clk;
  always #6666 sample_clk = ~sample_clk;

  logic        sample_valid;
  logic [ 3:0] sample_i;
  logic [ 3:0] sample_q;
  logic        epoch_in;
  logic        epoch_out;
  bz_apb_req_t apb_req;
  bz_apb_rsp_t apb_rsp;
  bz_axi_req_t axi_req;
  bz_axi_rsp_t axi_rsp;
  logic        irq;
  logic        irq_meas;

  bz_gnss_top #(.Cfg(Cfg)) u_dut (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (epoch_in),
      .epoch_o       (epoch_out),
      .clk_i         (core_clk),
      .rst_ni        (core_rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .irq_meas_o    (irq_meas),
      .irq_o         (irq)
  );

  bz_tb_apb_driver u_apb (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // The memory sees no request on the first edge after power-on, which can
  // still show a flop's random initial value when the synchronized reset
  // starts low and has no falling edge
  bz_axi_req_t mem_req;
  longint      core_cycles = 0;

  assign mem_req = core_cycles == 0 ? '0 : axi_req;

  bz_tb_axi_mem u_mem (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_i (mem_req),
      .rsp_o (axi_rsp)
  );

  // Bookkeeping
  string       test_name;
  int unsigned seed;
  int unsigned errors;
  longint      watchdog_limit = 6_000_000;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  always @(posedge core_clk) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  // Point under test: one satellite tracked by two channels on the same
  // samples, early-minus-late and HRC on the pilot, or 1 ms and 20 ms
  // integrations on the data of a data-only signal
  typedef struct {
    string name;
    bit    boc;
    bit    data_only;
    real   cn0_dbhz;
    bit    two_path;
    bit    long_dumps;
  } point_t;

  typedef struct {
    string suffix;
    int    code_disc;
    int    length;
    int    dll_gain;
    int    dll_shift;
    real   share;
    int    time_constant;
    int    cn0_m;
    int    segment;
  } tracker_t;

  typedef struct {
    real carrier_phase;
    real carrier_rate;
    real code_phase;
    real code_rate;
    real aid_ratio;
  } truth_t;

  point_t   point;
  truth_t   truth;
  tracker_t tracker [Points];
  chandle   siggen;
  chandle   receiver;
  int       sat;
  int       records_wanted;

  // Sample driver. The generator feeds the design and the receiver with
  // the same samples, and epochs mark fixed sample indices.
  bit      sample_run;
  longint  driven;

  always @(posedge sample_clk) begin
    if (sample_run) begin
      int i, q;
      bz_sg_next(siggen, i, q);
      bz_dp_sample(receiver, i, q);
      sample_valid <= 1'b1;
      sample_i     <= 4'(i);
      sample_q     <= 4'(q);
      epoch_in     <= driven >= EpochFirst && (driven - EpochFirst) % EpochPeriod == 0;
      driven       <= driven + 1;
    end else begin
      sample_valid <= 1'b0;
      epoch_in     <= 1'b0;
    end
  end

  // Register access
  task automatic reg_write(logic [31:0] addr, logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    if (slverr) fail($sformatf("write 0x%08h to 0x%05h: PSLVERR", data, addr));
  endtask

  task automatic reg_read(logic [31:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr) fail($sformatf("read of 0x%05h: PSLVERR", addr));
  endtask

  function automatic logic [31:0] shadow(int channel, logic [31:0] offset);
    return ShadowBase + ShadowStride * channel + offset;
  endfunction

  function automatic logic [31:0] loop_reg(int channel, int word);
    return LoopBase + LoopStride * channel + 4 * word;
  endfunction

  function automatic logic [31:0] gain_word(int gain, int shift);
    return {3'd0, 5'(shift), 7'd0, 17'(gain)};
  endfunction

  function automatic real wrap_chips(real value);
    real length = real'(CodeLength);
    value = value - length * $floor(value / length);
    if (value >= length / 2.0) value -= length;
    return value;
  endfunction

  function automatic real true_code(longint index);
    return truth.code_phase + truth.code_rate * real'(index);
  endfunction

  function automatic point_t make_point(string name, bit boc, bit data_only, real cn0_dbhz,
                                        bit two_path, bit long_dumps = 1'b0);
    point_t made;
    made.name = name;
    made.boc = boc;
    made.data_only = data_only;
    made.cn0_dbhz = cn0_dbhz;
    made.two_path = two_path;
    made.long_dumps = long_dumps;
    return made;
  endfunction

  function automatic bit parse_point(string name, output point_t parsed);
    case (name)
      "e1_30_one": parsed = make_point(name, 1'b1, 1'b0, 30.0, 1'b0);
      "e1_40_one": parsed = make_point(name, 1'b1, 1'b0, 40.0, 1'b0);
      "e1_50_one": parsed = make_point(name, 1'b1, 1'b0, 50.0, 1'b0);
      "e1_30_two": parsed = make_point(name, 1'b1, 1'b0, 30.0, 1'b1);
      "e1_40_two": parsed = make_point(name, 1'b1, 1'b0, 40.0, 1'b1);
      "e1_50_two": parsed = make_point(name, 1'b1, 1'b0, 50.0, 1'b1);
      "e5a_30_one": parsed = make_point(name, 1'b0, 1'b0, 30.0, 1'b0);
      "e5a_40_one": parsed = make_point(name, 1'b0, 1'b0, 40.0, 1'b0);
      "e5a_50_one": parsed = make_point(name, 1'b0, 1'b0, 50.0, 1'b0);
      "e5a_30_two": parsed = make_point(name, 1'b0, 1'b0, 30.0, 1'b1);
      "e5a_40_two": parsed = make_point(name, 1'b0, 1'b0, 40.0, 1'b1);
      "e5a_50_two": parsed = make_point(name, 1'b0, 1'b0, 50.0, 1'b1);
      "e1_40_long": parsed = make_point(name, 1'b1, 1'b0, 40.0, 1'b0, 1'b1);
      "e5a_30_long": parsed = make_point(name, 1'b0, 1'b0, 30.0, 1'b0, 1'b1);
      "e5a_50_long": parsed = make_point(name, 1'b0, 1'b0, 50.0, 1'b0, 1'b1);
      "ca_30_one": parsed = make_point(name, 1'b0, 1'b1, 30.0, 1'b0);
      "ca_40_one": parsed = make_point(name, 1'b0, 1'b1, 40.0, 1'b0);
      "ca_50_one": parsed = make_point(name, 1'b0, 1'b1, 50.0, 1'b0);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Code loop rule. The DLL keeps one bandwidth in hertz at each C/N0, so
  // a dump of L periods takes L times the share of one period from the
  // same gain words. Only a share above 0.5 is halved, by a lower shift.
  function automatic tracker_t make_tracker(string suffix, int code_disc, int length,
                                            int dll_gain, int tenth_shift);
    tracker_t made;
    real per_period = point.cn0_dbhz < 35.0 ? LowSharePerPeriod : HighSharePerPeriod;
    made.suffix = suffix;
    made.code_disc = code_disc;
    made.length = length;
    made.dll_gain = dll_gain;
    made.dll_shift = tenth_shift - int'($ln(0.1 / per_period) / $ln(2.0));
    made.share = per_period * real'(length);
    while (made.share > ShareLimit) begin
      made.share /= 2.0;
      made.dll_shift--;
    end
    made.time_constant = int'(real'(length) / made.share);
    made.segment = SegmentConstants * made.time_constant;

    // C/N0 windows of 16 periods, and of two dumps for 20 ms
    case (length)
      1: made.cn0_m = 3;
      2: made.cn0_m = 2;
      4: made.cn0_m = 1;
      default: made.cn0_m = 0;
    endcase
    return made;
  endfunction

  // Records per seed, two whole segments of the slowest channel
  function automatic int plan_records();
    return 2 * (tracker[0].segment > tracker[1].segment ? tracker[0].segment :
        tracker[1].segment);
  endfunction

  function automatic int slowest_constant();
    return tracker[0].time_constant > tracker[1].time_constant ? tracker[0].time_constant :
        tracker[1].time_constant;
  endfunction

  `include "bz_tb_accuracy_steps.svh"

  initial begin
    sample_valid = 1'b0;
    sample_i = '0;
    sample_q = '0;
    epoch_in = 1'b0;
    sample_rst_n = 1'b1;
    core_rst_n = 1'b1;
    #1;
    sample_rst_n = 1'b0;
    core_rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!parse_point(test_name, point)) $fatal(1, "unknown test %s", test_name);
    plan_trackers();
    records_wanted = plan_records();
    void'($value$plusargs("records=%d", records_wanted));
    watchdog_limit = 10 * (longint'(records_wanted) * EpochPeriod +
        longint'(DataSettleConstants * slowest_constant() + 2 * BitPeriods) * 525) + 2_000_000;

    make_signal();
    reset_design();
    configure();
    start_channels();
    sync_channels();
    collect();
    report();

    errors += u_apb.errors + u_mem.errors;
    if (errors != 0) $fatal(1, "%0d errors in accuracy %s seed=%0d", errors, test_name, seed);
    $display("TEST PASSED accuracy %s seed=%0d", test_name, seed);
    $finish;
  end
endmodule
