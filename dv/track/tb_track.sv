// Top-level tracking testbench of bz_gnss_top
module tb_track;
  import bz_pkg::*;

  // Reference model
  import "DPI-C" function chandle bz_tm_new(
    int num_slices,
    int chans_per_slice,
    int code_ram_chips
  );
  import "DPI-C" function void bz_tm_free(chandle handle);
  import "DPI-C" function void bz_tm_reset(chandle handle);
  import "DPI-C" function int bz_tm_write_reg(
    chandle handle,
    int channel,
    int word,
    int unsigned value,
    int strobe
  );
  import "DPI-C" function int bz_tm_write_pattern(
    chandle handle,
    int channel,
    int word,
    int unsigned value,
    int strobe
  );
  import "DPI-C" function int bz_tm_write_code(
    chandle handle,
    int channel,
    int word,
    int unsigned value,
    int strobe
  );
  import "DPI-C" function int unsigned bz_tm_read_reg(
    chandle handle,
    int channel,
    int word,
    output int error
  );
  import "DPI-C" function void bz_tm_sample(
    chandle handle,
    int offset,
    int i,
    int q
  );
  import "DPI-C" function int bz_tm_block(
    chandle handle,
    longint unsigned block,
    int mode,
    int epoch,
    int epoch_offset,
    int time_lost,
    int run_index
  );
  import "DPI-C" function longint unsigned bz_tm_psum(
    chandle handle,
    int channel,
    int field
  );
  import "DPI-C" function int bz_tm_psum_sum(
    chandle handle,
    int channel,
    int set,
    int tap,
    int iq
  );
  import "DPI-C" function int bz_tm_latch_valid(
    chandle handle,
    int channel
  );
  import "DPI-C" function longint unsigned bz_tm_latch(
    chandle handle,
    int channel,
    int field
  );
  import "DPI-C" function int unsigned bz_tm_status(
    chandle handle,
    int channel
  );
  import "DPI-C" function int unsigned bz_tm_events(
    chandle handle,
    int which
  );
  import "DPI-C" function int bz_tm_dump_next(
    chandle handle,
    int channel
  );
  import "DPI-C" function longint unsigned bz_tm_dump(
    chandle handle,
    int field
  );
  import "DPI-C" function int unsigned bz_tm_dump_sum(
    chandle handle,
    int tap,
    int iq
  );

  // Signal generator and host helpers
  import "DPI-C" function chandle bz_sg_new(
    int unsigned seed,
    real sample_rate_hz,
    real noise_sigma
  );
  import "DPI-C" function int bz_sg_add_sat(
    chandle handle,
    int code_length
  );
  import "DPI-C" function void bz_sg_random_code(
    chandle handle,
    int sat,
    int component
  );
  import "DPI-C" function void bz_sg_lfsr_code(
    chandle handle,
    int sat,
    int component,
    int unsigned taps,
    int unsigned init,
    int unsigned stages
  );
  import "DPI-C" function int bz_sg_code_chip(
    chandle handle,
    int sat,
    int component,
    int chip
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
  import "DPI-C" function void bz_sg_set_secondary(
    chandle handle,
    int sat,
    int component,
    int length,
    int first_index
  );
  import "DPI-C" function void bz_sg_set_secondary_chip(
    chandle handle,
    int sat,
    int component,
    int index,
    int bit_value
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
  import "DPI-C" function int bz_sg_lfsr_chip(
    int unsigned taps,
    int unsigned init,
    int unsigned stages,
    int chip
  );
  import "DPI-C" function int unsigned bz_sg_lfsr_state(
    int unsigned taps,
    int unsigned init,
    int unsigned stages,
    int code_chip,
    int code_length
  );

`ifdef TB_PART_SMALL
  // One slice of twelve channels and a 256-point acquisition engine, for
  // the tests that use slice 0 only. It runs them about twice as fast as
  // the full top.
  localparam bz_cfg_t Cfg = '{
      num_slices: 1,
      chans_per_slice: BZ_CFG_DEFAULT.chans_per_slice,
      samples_per_block: BZ_CFG_DEFAULT.samples_per_block,
      slot_cycles: BZ_CFG_DEFAULT.slot_cycles,
      ring_blocks: BZ_CFG_DEFAULT.ring_blocks,
      sample_fifo_depth: BZ_CFG_DEFAULT.sample_fifo_depth,
      code_ram_chips: BZ_CFG_DEFAULT.code_ram_chips,
      fft_points: BZ_CFG_SMALL.fft_points,
      capture_periods: BZ_CFG_SMALL.capture_periods
  };
`else
  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
`endif
  localparam int NumSlices = Cfg.num_slices;
  localparam int SlotsPerRound = Cfg.chans_per_slice;
  localparam int NumChannels = NumSlices * SlotsPerRound;
  localparam int BlockSamples = Cfg.samples_per_block;

  // Register map
  localparam logic [31:0] RegId = 'h000;
  localparam logic [31:0] RegIrqStatus = 'h010;
  localparam logic [31:0] RegStatus = 'h020;
  localparam logic [31:0] RegLostBlocks = 'h204;
  localparam logic [31:0] RegSchedStatus = 'h300;
  localparam logic [31:0] RegRoundBlockLo = 'h304;
  localparam logic [31:0] RegRoundBlockHi = 'h308;
  localparam logic [31:0] RegRounds = 'h30C;
  localparam logic [31:0] RegCoastRounds = 'h310;
  localparam logic [31:0] RegRoundCyclesMax = 'h314;
  localparam logic [31:0] ChannelBase = 'h04000;
  localparam logic [31:0] PatternBase = 'h06000;
  localparam logic [31:0] CodeBase = 'h10000;

  localparam int IrqCmdRejected = 8;
  localparam int IrqLateUpdate = 9;
  localparam int IrqChannelStopped = 10;

  // LAST_RESULT of a START refused after time lost
  localparam int ResultStartLost = 6;

  // Channel register words
  localparam int WordCode = 0;
  localparam int WordRamBase = 1;
  localparam int WordDataTaps = 2;
  localparam int WordDataInit = 3;
  localparam int WordPilotTaps = 4;
  localparam int WordPilotInit = 5;
  localparam int WordStages = 6;
  localparam int WordDataSub = 7;
  localparam int WordPilotSub = 8;
  localparam int WordSpacing = 9;
  localparam int WordCarrierRate = 10;
  localparam int WordCodeRateLo = 11;
  localparam int WordCodeRateHi = 12;
  localparam int WordCarrierPhase = 13;
  localparam int WordCodeChip = 14;
  localparam int WordCodeFraction = 15;
  localparam int WordIntegration = 16;
  localparam int WordSync = 17;
  localparam int WordTarget = 18;
  localparam int WordCommand = 19;
  localparam int WordStatus = 20;
  localparam int WordDataState = 21;
  localparam int WordPilotState = 22;
  localparam int ChannelWords = 23;

  localparam int TmModeTrack = 1;
  localparam int TmModeCoast = 2;

  // Dump fields of the model
  localparam int DumpChannel = 0;
  localparam int DumpGeneration = 1;
  localparam int DumpSettingsGeneration = 2;
  localparam int DumpDataEnd = 3;
  localparam int DumpPilotEnd = 4;
  localparam int DumpDataLength = 5;
  localparam int DumpPilotLength = 6;
  localparam int DumpDataWiped = 7;
  localparam int DumpPilotWiped = 8;
  localparam int DumpCoasted = 9;
  localparam int DumpEndCoasted = 10;
  localparam int DumpEndIndex = 11;
  localparam int DumpPeriod = 12;
  localparam int DumpBlock = 13;
  localparam int DumpDataNi = 14;
  localparam int DumpPilotNi = 17;

  localparam int PsumActive = 0;
  localparam int PsumGeneration = 1;
  localparam int PsumStart = 2;
  localparam int PsumStop = 3;
  localparam int PsumCoasted = 4;
  localparam int PsumSettings = 5;
  localparam int PsumSync = 6;
  localparam int PsumCodeEpoch = 7;
  localparam int PsumCodeEpochOffset = 8;
  localparam int PsumPeriod = 9;
  localparam int PsumBlock = 10;

  localparam int NcoPhase = 0;
  localparam int NcoRate = 1;
  localparam int NcoCycles = 2;
  localparam int NcoChip = 3;
  localparam int NcoFraction = 4;
  localparam int NcoCodeRate = 5;
  localparam int NcoPeriod = 6;

  // Clocks and resets
  int unsigned core_half_ps = 833;
  int unsigned sample_half_ps = 6667;
  logic        core_clk = 1'b0;
  logic        sample_clk = 1'b0;
  logic        core_rst_n = 1'b1;
  logic        sample_rst_n = 1'b1;

  // Resets fall just after time 0 so that the asynchronous reset sees an edge
  initial begin
    #1;
    core_rst_n = 1'b0;
    sample_rst_n = 1'b0;
  end

  // core_hold parks the core clock low, so the sample FIFO overflows into a gap
  bit          core_hold = 1'b0;

  initial
    forever begin
      #(core_half_ps);
      if (core_clk || !core_hold) core_clk = ~core_clk;
    end
  initial forever #(sample_half_ps) sample_clk = ~sample_clk;

  // Device under test
  logic        sample_valid;
  logic [3:0]  sample_i;
  logic [3:0]  sample_q;
  logic        epoch_strobe;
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
      .epoch_i       (epoch_strobe),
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

  bz_tb_track_apb u_apb (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // Bookkeeping
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      watchdog_limit = 30_000_000;
  chandle      model;
  chandle      quiet_model;
  chandle      siggen;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s (cycle %0d)", what, cycle);
    if (errors > 40) $fatal(1, "too many errors");
  endfunction

  function automatic void check_eq(string what, logic [255:0] seen, logic [255:0] expected);
    if (seen !== expected) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // The memory sees no request on the first edge after power-on, which can
  // still show a flop's random initial value (see the PREADY check below)
  bz_axi_req_t mem_req;

  assign mem_req = (cycle == 0) ? '0 : axi_req;

  bz_tb_axi_mem u_mem (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_i (mem_req),
      .rsp_o (axi_rsp)
  );

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", cycle);
  end

  // Test points
  logic            job_valid      [NumSlices];
  bz_slot_job_t    job            [NumSlices];
  logic            psum_valid     [NumSlices];
  bz_psum_t        psum           [NumSlices];
  logic            latch_valid    [NumSlices];
  bz_latch_t       latch          [NumSlices];
  logic            dump_valid;
  bz_dump_t        dump;
  logic            beat_valid;
  bz_beat_t        beat;
  logic            desc_valid;
  bz_blk_desc_t    desc;

  for (genvar s = 0; s < NumSlices; s++) begin : g_probe
    assign job_valid[s]   = u_dut.u_chan_sched.job_valid_o;
    assign job[s]         = u_dut.u_chan_sched.job_o[s];
    assign psum_valid[s]  = u_dut.gen_slice[s].u_corr_slice.psum_valid_o;
    assign psum[s]        = u_dut.gen_slice[s].u_corr_slice.psum_o;
    assign latch_valid[s] = u_dut.gen_slice[s].u_corr_slice.latch_valid_o;
    assign latch[s]       = u_dut.gen_slice[s].u_corr_slice.latch_o;
  end

  assign dump_valid = u_dut.u_integ.dump_valid_o;
  assign dump       = u_dut.u_integ.dump_o;
  assign beat_valid = u_dut.u_sample_in.beat_valid_o;
  assign beat       = u_dut.u_sample_in.beat_o;
  assign desc_valid = u_dut.u_block_buf.desc_valid_o;
  assign desc       = u_dut.u_block_buf.desc_o;

  `include "bz_tb_track_state.svh"
  `include "bz_tb_track_score.svh"
  `include "bz_tb_track_dump_time.svh"
  `include "bz_tb_track_host.svh"
  `include "bz_tb_track_tests.svh"
  `include "bz_tb_track_strobe_tests.svh"
  `include "bz_tb_track_loop.svh"
  `include "bz_tb_track_sync.svh"
  `include "bz_tb_track_sync_cases.svh"

  // Sample driver. Epoch strobes go out every epoch_period sample edges.
  bit          sample_run = 1'b0;
  int unsigned epoch_period = 1500;
  int unsigned epoch_count = 0;

  // epoch_sync_next sends the next epoch as a two-edge sync strobe, and
  // epoch_sync_index is the internal index of the sample it marks
  bit          epoch_sync_next = 1'b0;
  bit          epoch_sync_pair = 1'b0;
  longint unsigned samples_driven = 0;
  longint unsigned epoch_sync_index;

  always @(posedge sample_clk) begin
    if (sample_run) begin
      automatic int i_value;
      automatic int q_value;
      bz_sg_next(siggen, i_value, q_value);
      sample_valid <= 1'b1;
      sample_i     <= 4'(i_value);
      sample_q     <= 4'(q_value);
      epoch_count = (epoch_count + 1 == epoch_period) ? 0 : epoch_count + 1;
      if (epoch_count == 0 && epoch_sync_next) begin
        epoch_sync_pair = 1'b1;
        epoch_sync_index = samples_driven;
      end
      epoch_strobe <= (epoch_count == 0) || (epoch_count == 1 && epoch_sync_pair);
      if (epoch_count == 1 && epoch_sync_pair) begin
        epoch_sync_pair = 1'b0;
        epoch_sync_next = 1'b0;
      end
      samples_driven++;
    end else begin
      sample_valid <= 1'b0;
      sample_i     <= '0;
      sample_q     <= '0;
      epoch_strobe <= 1'b0;
    end
  end

  // PREADY stays low while the core is in reset. The first edge after
  // power-on can still show a flop's random initial value.
  always @(posedge core_clk) begin
    if (!core_rst_n && cycle > 0 && apb_rsp.pready !== 1'b0)
      fail("PREADY high during core reset");
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "one_channel";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sample_valid = 1'b0;
    sample_i = '0;
    sample_q = '0;
    epoch_strobe = 1'b0;

    clear_records();
    quiet_model = null;
    model = bz_tm_new(NumSlices, SlotsPerRound, Cfg.code_ram_chips);
    siggen = bz_sg_new(seed, 75.0e6, 2.0);

    case (test_name)
      "one_channel":        test_one_channel();
      "lfsr_channel":       test_lfsr_channel();
      "mixed48":            test_mixed48();
      "rate_rollover":      test_rate_rollover();
      "secondary_straddle": test_secondary_straddle();
      "start_stop":         test_start_stop();
      "settings_mid":       test_settings_mid();
      "secondary_shorten":  test_secondary_shorten();
      "lost_blocks":        test_lost_blocks();
      "cmd_reject":         test_cmd_reject();
      "reset_tracking":     test_reset_tracking();
      "nco_sum":            test_nco_sum();
      "restart_other":      test_restart_other();
      "long_gap":           test_long_gap();
      "coast48":            test_coast48();
      "time_lost":          test_time_lost();
      "time_lost_run":      test_time_lost_run();
      "round_time":         test_round_time();
      "pattern_stop":       test_pattern_stop();
      "window_strobes":     test_window_strobes();
      "loop_pullin_e1":     test_loop_pullin(KindE1, 1'b0);
      "loop_pullin_e1_full": test_loop_pullin(KindE1, 1'b1);
      "loop_pullin_e5a":    test_loop_pullin(KindE5a, 1'b0);
      "loop_pullin_e5a_full": test_loop_pullin(KindE5a, 1'b1);
      "loop_e128_all48":    test_loop_e128_all48();
      "loop_settings_mid":  test_loop_settings_mid();
      "loop_restart":       test_loop_restart();
      "loop_coast":         test_loop_coast();
      "loop_time_lost":     test_loop_time_lost();
      "loop_rates":         test_loop_rates();
      "stop_pattern":       test_stop_pattern();
      "sync_e1":            test_sync_e1();
      "sync_e5a":           test_sync_e5a(1'b0);
      "sync_e5a_full":      test_sync_e5a(1'b1);
      "sync_noise":         test_sync_noise();
      "sync_loss":          test_sync_loss();
      "sync_bit":           test_sync_bit(1'b0);
      "loop_cn0_gap":       test_loop_cn0_gap();
      "loop_cn0_bit":       test_loop_cn0_bit(1'b0);
      "loop_cn0_bit_full":  test_loop_cn0_bit(1'b1);
      "sync_bit_full":      test_sync_bit(1'b1);
      "sync_all48":         test_sync_all48();
      "sync_restart":       test_sync_restart();
      "sync_ring":          test_sync_ring();
      "sync_regs":          test_sync_regs();
      "sync_strobes":       test_sync_strobes();
      "sync_late":          test_sync_late();
      "sync_host_pending":  test_sync_host_pending();
      "sync_length":        test_sync_length();
      "sync_rings":         test_sync_rings();
      default:              $fatal(1, "unknown test %s", test_name);
    endcase

    finish_test();
  end
endmodule
