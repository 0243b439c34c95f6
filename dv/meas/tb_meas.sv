// Testbench of bz_meas: rounds of jobs, captures and loop updates against a record model

module tb_meas;
  import bz_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumSlices = BZ_CFG_DEFAULT.num_slices;
  localparam int unsigned SlotsPerRound = BZ_CFG_DEFAULT.chans_per_slice;
  localparam int unsigned NumChans = NumSlices * SlotsPerRound;
  localparam int unsigned SlotCycles = BZ_CFG_DEFAULT.slot_cycles;
  localparam int unsigned BlockSamples = BZ_CFG_DEFAULT.samples_per_block;
  localparam int unsigned RoundCycles = 512;
  localparam int unsigned MeasBeats = 98;

  // Record reaches the DMA port well inside the end-to-end budget of 4,096 cycles
  localparam longint unsigned RecordLimit = 4096;

  typedef logic [127:0] beat_t;

  typedef struct {
    longint unsigned end_index;
    bz_loop_status_t status;
  } update_t;

  typedef struct {
    beat_t           beats[MeasBeats];
    longint unsigned desc_cycle;
    int unsigned     block;
  } record_t;

  typedef struct {
    bit        valid;
    bz_latch_t latch;
  } capture_t;

  // Test selection
  string           test_name;
  int unsigned     seed;
  int unsigned     error_count;
  longint unsigned cycle;

  // DUT connections
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  logic            desc_valid;
  bz_blk_desc_t    desc;
  logic            job_valid;
  bz_slot_job_t    job            [NumSlices];
  logic            latch_valid    [NumSlices];
  bz_latch_t       latch          [NumSlices];
  logic            round_end;
  logic            drain;
  bz_loop_status_t loop_status    [NumChans];
  bz_time_base_t   time_base;
  logic            time_lost;
  logic            meas_valid;
  logic    [127:0] meas_beat;
  logic            meas_first;
  logic            meas_last;
  logic            meas_ready;
  bz_apb_req_t     apb_req;
  bz_apb_rsp_t     apb_rsp;

  bz_meas #(
      .Cfg      (BZ_CFG_DEFAULT),
      .apb_req_t(bz_apb_req_t),
      .apb_rsp_t(bz_apb_rsp_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .latch_valid_i(latch_valid),
      .latch_i      (latch),
      .round_end_i  (round_end),
      .drain_i      (drain),
      .loop_status_i(loop_status),
      .time_base_i  (time_base),
      .time_lost_i  (time_lost),
      .meas_valid_o (meas_valid),
      .meas_beat_o  (meas_beat),
      .meas_first_o (meas_first),
      .meas_last_o  (meas_last),
      .meas_ready_i (meas_ready),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp)
  );

  bz_tb_apb_master #(
      .apb_req_t(bz_apb_req_t),
      .apb_rsp_t(bz_apb_rsp_t)
  ) u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  function automatic void fail(string what);
    error_count++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  // Clock and watchdog
  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles)
      $fatal(1, "ERROR: watchdog expired after %0d cycles in %s", cycle, test_name);
  end

  // Test random numbers
  int unsigned rng = 1;

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic longint unsigned rand64();
    return {rand32(), rand32()};
  endfunction

  // Channel state and the loop status history
  bit              chan_active    [NumChans];
  logic    [3:0]   chan_generation[NumChans];
  update_t         history        [NumChans] [$];

  // Settings of the run
  int unsigned     ready_percent = 100;
  int unsigned     epoch_percent = 30;
  int unsigned     coast_percent = 10;
  int unsigned     sync_percent = 10;
  int unsigned     dump_percent = 40;
  bit              dr5_layout;
  bit              check_latency = 1'b1;

  // Results
  record_t         expected       [$];
  int unsigned     formed;
  int unsigned     records_seen;
  int unsigned     beats_seen;
  longint unsigned latency_max;
  int unsigned     valid_channels;
  int unsigned     late_updates_in;
  int unsigned     lost_count;
  bit              buffer_busy;

  function automatic bz_loop_status_t status_at(int unsigned channel, longint unsigned index);
    bz_loop_status_t status = '0;
    foreach (history[channel][k])
      if (history[channel][k].end_index <= index) status = history[channel][k].status;
    return status;
  endfunction

  function automatic void set_status(int unsigned channel, longint unsigned end_index);
    update_t update;
    update.end_index = end_index;
    update.status.phase_lock = rand32();
    update.status.freq_lock = rand32();
    update.status.code_lock = rand32();
    update.status.cn0 = rand32();
    update.status.end_index = end_index;
    history[channel].push_back(update);
    loop_status[channel] = update.status;
  endfunction

  function automatic longint unsigned reported(longint unsigned index, bz_time_base_t base);
    return index >= base.switch_index ? index + base.offset : index + base.prev_offset;
  endfunction

  // Expected record, built at the drain of the epoch block's round
  function automatic record_t build_record(longint unsigned epoch_index, int unsigned record_number,
                                           bit sync, bit coasted, capture_t captures[NumChans]);
    record_t record;
    foreach (record.beats[k]) record.beats[k] = '0;
    record.beats[0][63:0]   = reported(epoch_index, time_base);
    record.beats[0][127:64] = epoch_index;
    record.beats[1][31:0]   = record_number;
    record.beats[1][39:32]  = NumChans;
    record.beats[1][40]     = sync;
    record.beats[1][41]     = coasted;
    record.beats[1][42]     = time_lost;
    for (int unsigned c = 0; c < NumChans; c++) begin
      if (captures[c].valid && captures[c].latch.active) begin
        bz_latch_t l = captures[c].latch;
        bz_loop_status_t status = status_at(c, epoch_index);
        valid_channels++;
        record.beats[2+2*c][31:0]    = l.nco.period;
        record.beats[2+2*c][45:32]   = l.nco.chip;
        record.beats[2+2*c][87:48]   = l.nco.fraction;
        record.beats[2+2*c][119:88]  = l.nco.cycles;
        record.beats[2+2*c][120]     = 1'b1;
        record.beats[2+2*c][121]     = status.phase_lock;
        record.beats[2+2*c][122]     = status.freq_lock;
        record.beats[2+2*c][123]     = status.code_lock;
        record.beats[2+2*c][127:124] = l.generation;
        record.beats[3+2*c][31:0]    = l.nco.phase;
        record.beats[3+2*c][63:32]   = l.nco.rate;
        record.beats[3+2*c][103:64]  = l.nco.code_rate;
        record.beats[3+2*c][127:112] = status.cn0;
      end
    end
    return record;
  endfunction

  // Record output: valid/ready with random ready, held while not taken
  beat_t           got_beats[MeasBeats];
  logic    [130:0] held;
  bit              was_stalled;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_seen = 0;
      was_stalled = 1'b0;
    end else begin
      if (was_stalled && (!meas_valid || {meas_beat, meas_first, meas_last, 1'b1} != held))
        fail("record beat changed or withdrawn before it was taken");
      if (meas_valid && meas_ready) begin
        if (meas_first != (beats_seen == 0))
          fail($sformatf("meas_first %b on beat %0d", meas_first, beats_seen));
        if (meas_last != (beats_seen == MeasBeats - 1))
          fail($sformatf("meas_last %b on beat %0d", meas_last, beats_seen));
        if (beats_seen < MeasBeats) got_beats[beats_seen] = meas_beat;
        beats_seen++;
        if (meas_last || beats_seen == MeasBeats) begin
          buffer_busy = 1'b0;
          check_record();
          beats_seen = 0;
        end
      end
      was_stalled = meas_valid && !meas_ready;
      held = {meas_beat, meas_first, meas_last, 1'b1};
    end
    meas_ready <= chance(ready_percent);
  end

  function automatic void check_record();
    record_t want;
    if (expected.size() == 0) begin
      fail("record with no epoch pending");
      return;
    end
    want = expected.pop_front();
    records_seen++;
    if (cycle - want.desc_cycle > latency_max) latency_max = cycle - want.desc_cycle;
    if (check_latency && ready_percent == 100 && cycle - want.desc_cycle > RecordLimit)
      fail($sformatf("record of block %0d left %0d cycles after its descriptor", want.block,
                     cycle - want.desc_cycle));
    for (int unsigned k = 0; k < MeasBeats; k++) begin
      if (got_beats[k] !== want.beats[k]) begin
        string where = k < 2 ? "header" : $sformatf("channel %0d", (k - 2) / 2);
        fail($sformatf("record of block %0d beat %0d (%s): expected %032h seen %032h", want.block,
                       k, where, want.beats[k], got_beats[k]));
      end
    end
  endfunction

  `include "bz_tb_meas_tests.svh"

  initial begin
    desc_valid = 1'b0;
    desc = '0;
    job_valid = 1'b0;
    round_end = 1'b0;
    time_lost = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      job[s] = '0;
      latch_valid[s] = 1'b0;
      latch[s] = '0;
    end

    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    if (rng == 0) rng = 1;
    time_base = '{offset: rand64(), prev_offset: rand64(), switch_index: 64'h0};
    for (int unsigned c = 0; c < NumChans; c++) begin
      history[c].delete();
      set_status(c, 0);
    end

    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    run_test();

    error_count += u_apb.errors;
    $display("records formed %0d, checked %0d, valid channels %0d, updates inside a round %0d",
             formed, records_seen, valid_channels, late_updates_in);
    $display("descriptor to last beat max %0d cycles, APB waits max %0d", latency_max,
             u_apb.waited_max);
    if (error_count == 0) $display("TEST PASSED meas %s seed=%0d", test_name, seed);
    else $display("ERROR: %0d errors in meas %s seed=%0d", error_count, test_name, seed);
    $finish;
  end
endmodule
