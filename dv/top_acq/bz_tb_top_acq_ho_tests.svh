// Handoffs into RAM-code and LFSR channels and ABORT of a handoff, at the top level

  localparam int LfsrChannel = 14;

  // Handoff into channel 14 while 12, 13 and 15 of the same slice track; the
  // loop then pulls in on its own
  localparam int HandoffChannel = 14;
  // Phase lock comes about 20 dumps after the target, and the last 20 of
  // the 44 dumps are taken as settled
  localparam int HandoffDumps = 44;
  localparam int SettledDumps = 20;
  // Centring bound on the mean late over the mean early power of the settled
  // dumps, and the C/N0 bound (doc/test_plan.rst, Handoff centring)
  localparam real CentreLow = 0.8;
  localparam real CentreHigh = 1.25;
  localparam real HandoffCn0 = 45.0;
  localparam real NeighbourCn0 = 30.0;
  localparam real Cn0Tolerance = 1.0;

  function automatic real power(logic signed [31:0] i, logic signed [31:0] q);
    return real'(i) * real'(i) + real'(q) * real'(q);
  endfunction

  // Pull-in shares of doc/loops.rst (a = 0.125, b = 0.019, FLL 0.125, DLL
  // 0.0625 chip per dump) at 2,048 samples per dump
  function automatic void handoff_loop_words(output logic [31:0] words[LoopSettingWords]);
    loop_words(KindE5a, words);
    words[LoopWordPllK1] = gain_word(131071, 17);
    words[LoopWordPllK2] = gain_word(40000, 16);
    words[LoopWordFllK1] = gain_word(131071, 17);
    words[LoopWordDllK1] = gain_word(131071, 17);
  endfunction

  int   start_pending_cycle = -1;
  int   start_round_distance = -1;
  logic start_pending_seen = 1'b0;
  longint last_job_cycle = 0;

  always @(posedge core_clk) begin
    if (core_rst_n && u_dut.u_chan_sched.job_valid_o) last_job_cycle = cycle;
    if (core_rst_n && u_dut.chan_status[HandoffChannel].pending && !start_pending_seen) begin
      start_pending_seen = 1'b1;
      start_pending_cycle = int'(cycle);
      start_round_distance = int'(cycle - last_job_cycle);
    end
  end

  task automatic test_handoff_lock();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] words[ChannelWords];
    logic [31:0] loop[LoopSettingWords];
    logic [31:0] data;
    logic [31:0] rate;
    logic slverr;
    int base = random_base();
    int first_dump;
    longint target;
    real error;
    real early_sum = 0.0;
    real late_sum = 0.0;
    real cn0_sum = 0.0;
    real centre;
    real cn0;

    value = make_sat(KindE5a, HandoffCn0, random_doppler(1.5));
    track_sats[0] = make_sat(KindE1, NeighbourCn0, random_doppler(2.0));
    track_sats[1] = make_sat(KindE5a, NeighbourCn0, random_doppler(2.0));
    track_sats[2] = make_sat(KindE5a, NeighbourCn0, random_doppler(2.0));
    boot(1'b1);
    start_neighbours();
    load_code(value, HandoffChannel, base);
    setup_channel(HandoffChannel, KindE5a, base, 1'b1);
    handoff_loop_words(loop);
    for (int w = 0; w < LoopSettingWords; w++) write_both(loop_addr(HandoffChannel, w), loop[w]);
    channel_words(KindE5a, base, words);

    job = make_job(value, 1'b1, HandoffChannel, base, 17);
    job.ho_ctrl = 1 | (HandoffChannel << 8) | (4 << 16);
    write_code(job);
    handoff_answer = BZ_AM_ANSWER_APPLIED;
    model_store = 1'b1;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_HO_APPLIED, "handoff");
    expect_truth(outcome, value, job, "handoff search");
    target = outcome.handoff_block + 4;
    $display("START pending at cycle %0d, %0d cycles after the last slot job; target block %0d",
             start_pending_cycle, start_round_distance, target);
    require(start_pending_seen, "channel 14 never showed a pending START");

    // Shadows as the handoff wrote them, the rest as the host did
    words[WordCarrierRate] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CARRIER));
    words[WordCodeRateLo] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE));
    words[WordCodeRateHi] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE) >> 32);
    words[WordCodeChip] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP));
    words[WordCodeFraction] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION));
    words[WordTarget] = 32'(target);
    for (int w = 0; w <= WordTarget; w++) begin
      host_read(channel_addr(HandoffChannel, w), data, slverr);
      if (slverr || data !== words[w])
        fail($sformatf("ch%0d shadow word %0d after the handoff: %08h, expected %08h",
                       HandoffChannel, w, data, words[w]));
    end
    host_read(channel_addr(HandoffChannel, WordStatus), data, slverr);
    require(data[0] && !data[1] && data[6:4] == 1,
            $sformatf("ch%0d STATUS %08h after the handoff", HandoffChannel, data));
    begin
      real phase = code_phase_at(value, target * 64);
      real sent = real'(words[WordCodeChip]) + real'(words[WordCodeFraction]) / 4294967296.0;
      $display("handoff code phase %0.4f chips from the signal's", circular(sent - phase,
                                                                       real'(CodeLength)));
    end

    // Pull-in, every dump and loop update of the channel against the models
    model_code(value, HandoffChannel, base);
    model_start(HandoffChannel, words, loop, target);
    first_dump = dumps_seen[HandoffChannel];
    for (int k = 1; k <= HandoffDumps; k++) begin
      bz_dump_t seen;
      real early;
      real prompt;
      real late;
      do @(posedge core_clk); while (dumps_seen[HandoffChannel] < first_dump + k);
      seen = last_dump[HandoffChannel];
      early = power(seen.sums[TAP_DATA_EARLY].i, seen.sums[TAP_DATA_EARLY].q);
      prompt = power(seen.sums[TAP_DATA_PROMPT].i, seen.sums[TAP_DATA_PROMPT].q);
      late = power(seen.sums[TAP_DATA_LATE].i, seen.sums[TAP_DATA_LATE].q);

      // The loop has taken the dump long before its update applies
      wait_beat(last_index + 4 * BlockSamples);
      host_read(loop_addr(HandoffChannel, LoopWordStatus), data, slverr);
      cn0 = real'($signed(data[31:16])) / 256.0 + 10.0 * $log10(SampleRate / real'(PeriodSamples));
      if (k > HandoffDumps - SettledDumps) begin
        early_sum += early;
        late_sum += late;
        cn0_sum += cn0;
      end
      if (k % 4 == 0)
        $display("dump %0d: LOOP_STATUS %08h, C/N0 %0.2f dB-Hz, powers early %0.0f prompt %0.0f late %0.0f",
                 k, data, cn0, early, prompt, late);
    end
    host_read(loop_addr(HandoffChannel, LoopWordRate), rate, slverr);
    error = (real'($signed(rate)) / 4294967296.0 - CarrierIf - value.doppler) * real'(PeriodSamples);
    require(data[0] && data[2], $sformatf("ch%0d not phase and code locked: LOOP_STATUS %08h",
                                          HandoffChannel, data));
    require(error < 0.05 && error > -0.05, "carrier more than 0.05 bin off after the pull-in");

    // Centring and C/N0 over the settled dumps
    centre = late_sum / early_sum;
    cn0 = cn0_sum / real'(SettledDumps);
    $display("ch%0d over the last %0d dumps: late over early power %0.3f, mean C/N0 %0.2f dB-Hz for a %0.1f dB-Hz signal",
             HandoffChannel, SettledDumps, centre, cn0, HandoffCn0);
    require(centre >= CentreLow && centre <= CentreHigh,
            $sformatf("code loop off centre: late over early power %0.3f", centre));
    require(cn0 >= HandoffCn0 - Cn0Tolerance && cn0 <= HandoffCn0 + Cn0Tolerance,
            $sformatf("C/N0 %0.2f dB-Hz, more than %0.1f dB from the signal's", cn0,
                      Cn0Tolerance));

    model_finish();
    for (int w = LoopWordStatus; w < LoopWordStatus + 4; w++) begin
      int unsigned expected;
      void'(bz_lm_read(loop_model, loop_addr(HandoffChannel, w), expected));
      host_read(loop_addr(HandoffChannel, w), data, slverr);
      if (slverr || data !== expected)
        fail($sformatf("ch%0d loop word %0d: %08h, model %08h", HandoffChannel, w, data,
                       expected));
    end
    require(model_dumps_matched >= HandoffDumps, "too few dumps compared with the model");
    require(model_coast_jobs == 0, "the channel coasted");
    report_neighbours(HandoffDumps - 4);
  endtask

  // E5a-like satellite of the long LFSR codes, Doppler on a whole bin of the
  // search so that the handoff's carrier is exact, half the power in a
  // quadrature pilot
  typedef struct {
    int          sat;
    int          bin;
    real         doppler;
    real         code_phase;
    real         code_rate;
    logic [31:0] data_init;
    logic [31:0] pilot_init;
  } long_sat_t;

  function automatic logic [31:0] random_init14();
    return {2'b00, 14'($urandom) | 14'h1, 2'b00, 14'($urandom) | 14'h1};
  endfunction

  function automatic long_sat_t make_long_sat(real cn0_dbhz);
    long_sat_t value;
    value.data_init = random_init14();
    value.pilot_init = random_init14();
    value.bin = int'($urandom % 3) - 1;
    value.doppler = real'(value.bin) / real'(Points);
    value.code_rate = LongChipsPerSample + value.doppler * AidChips;
    // Chip 0 about 4,000 samples after the first one driven, so the capture
    // need not wait long for it after the boot
    value.code_phase = real'(LongCodeLength) - value.code_rate * (4000.0 + real'($urandom % 400));
    value.sat = bz_sg_add_sat(siggen, LongCodeLength);
    bz_sg_lfsr_code(siggen, value.sat, 0, LongDataTaps, value.data_init, 32'(LongStages[7:0]));
    bz_sg_lfsr_code(siggen, value.sat, 1, LongPilotTaps, value.pilot_init,
                    32'(LongStages[15:8]));
    bz_sg_set_subcarrier(siggen, value.sat, 0, SubBpsk);
    bz_sg_set_subcarrier(siggen, value.sat, 1, SubBpsk);
    bz_sg_set_power(siggen, value.sat, cn0_dbhz, 0.5, 1);
    bz_sg_set_motion(siggen, value.sat, real'($urandom % 1000) / 1000.0, CarrierIf + value.doppler,
                     value.code_phase, value.code_rate);
    bz_sg_set_data(siggen, value.sat, 0);
    return value;
  endfunction

  // Shadows of an LFSR channel on the long codes, one period per dump
  function automatic void long_channel_words(long_sat_t value,
                                             output logic [31:0] words[ChannelWords]);
    longint code_rate = longint'(LongChipsPerSample * 1099511627776.0);
    foreach (words[w]) words[w] = '0;
    words[WordCode] = 32'(LongCodeLength) | 32'h0003_0000;
    words[WordDataTaps] = LongDataTaps;
    words[WordDataInit] = value.data_init;
    words[WordPilotTaps] = LongPilotTaps;
    words[WordPilotInit] = value.pilot_init;
    words[WordStages] = LongStages;
    words[WordDataSub] = SubBpsk;
    words[WordPilotSub] = SubBpsk;
    words[WordSpacing] = {9'd0, 7'd32, 1'b0, 7'd16, 1'b0, 7'd16};
    words[WordIntegration] = {8'd0, 8'd0, 3'd0, 5'd1, 3'd0, 5'd1};
    words[WordCarrierRate] = 32'(longint'(CarrierIf * 4294967296.0));
    words[WordCodeRateLo] = code_rate[31:0];
    words[WordCodeRateHi] = {24'd0, code_rate[39:32]};
  endfunction

  // A search of three whole bins for the data code, taken one sample per
  // beat, with the handoff into `channel`
  function automatic job_t make_long_job(long_sat_t value, int channel);
    job_t job = '{default: 0};
    job.capture_ctrl = 1;
    job.mix_rate = 32'(longint'(CarrierIf * 4294967296.0));
    job.dec_rate = 0;
    job.bin_center = 0;
    job.bin_step = 1 << (32 - PointBits);
    job.search_ctrl = 3 | (8 << 8);
    job.exclusion = 1 | (4 << 16);
    job.threshold = 384 | (1024 << 16);
    job.code_ctrl = LongCodeLength;
    job.lfsr_taps = LongDataTaps;
    job.lfsr_init = value.data_init;
    job.lfsr_stages = 32'(LongStages[7:0]);
    job.subcarrier = SubBpsk;
    job.code_rate = longint'(LongChipsPerSample * 1099511627776.0);
    job.code_tag = 16'h200 + 16'(value.sat);
    job.ho_ctrl = 1 | (channel << 8) | (4 << 16);
    job.ho_carrier_if = job.mix_rate;
    job.ho_code_rate = job.code_rate;
    job.ho_aid_ratio = AidRatio;
    return job;
  endfunction

  // The capture starts `ahead` samples ahead of the data code's chip 0, at
  // least 1,500 beats from now, since 1,024 samples hold only about 512 of
  // the code's chips
  function automatic longint long_capture_index(long_sat_t value, int ahead);
    longint from = last_index + 1500;
    real phase = value.code_phase + value.code_rate * real'(from + sample_offset);
    real to_chip0 = (real'(LongCodeLength) * $ceil(phase / real'(LongCodeLength)) - phase) /
        value.code_rate;
    if (to_chip0 < real'(ahead + 8)) to_chip0 += real'(LongCodeLength) / value.code_rate;
    return from + longint'($floor(to_chip0)) - longint'(ahead);
  endfunction

  // Search, handoff into an LFSR channel and pull-in, every dump and loop
  // update of the channel against the models
  task automatic test_handoff_lfsr();
    long_sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] words[ChannelWords];
    logic [31:0] loop[LoopSettingWords];
    logic [31:0] data;
    logic slverr;
    int unsigned chip;
    longint target;
    longint limit;
    int channel = LfsrChannel;

    value = make_long_sat(48.0);
    boot();
    long_channel_words(value, words);
    for (int w = 0; w <= WordSync; w++) write_both(channel_addr(channel, w), words[w]);

    // The lock detectors follow the last dump alone, since a dump is 320
    // blocks long
    loop_words(KindE5a, loop);
    loop[LoopWordCtrl][11:8] = 4'd0;
    for (int w = 0; w < LoopSettingWords; w++) write_both(loop_addr(channel, w), loop[w]);

    job = make_long_job(value, channel);
    write_code(job);
    model_store = 1'b1;
    capture_index_fixed = long_capture_index(value, 40);
    handoff_answer = BZ_AM_ANSWER_APPLIED;
    run_job(job, outcome);
    capture_index_fixed = -1;
    expect_result(outcome, BZ_AM_RESULT_HO_APPLIED, "LFSR handoff");
    $display("peak 0 at tau %0d bin %0d, signal 40 samples in, bin %0d", outcome.peak_tau[0],
             outcome.peak_bin[0], value.bin + 1);
    require(outcome.peak_tau[0] >= 39 && outcome.peak_tau[0] <= 41,
            "peak 0 not at the start of the code");
    require(int'(outcome.peak_bin[0]) == value.bin + 1, "peak 0 not in the signal's bin");
    target = outcome.handoff_block + 4;

    // Shadows as the handoff wrote them, the LFSR states from the model
    chip = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP));
    words[WordCarrierRate] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CARRIER));
    words[WordCodeRateLo] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE));
    words[WordCodeRateHi] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE) >> 32);
    words[WordCodeChip] = chip;
    words[WordCodeFraction] = 32'(bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION));
    words[WordTarget] = 32'(target);
    words[WordDataState] = bz_tm_lfsr_state(LongDataTaps, value.data_init,
                                            32'(LongStages[7:0]), int'(chip), LongCodeLength);
    words[WordPilotState] = bz_tm_lfsr_state(LongPilotTaps, value.pilot_init,
                                             32'(LongStages[15:8]), int'(chip), LongCodeLength);
    $display("handoff at chip %0d for block %0d: states %08h %08h", chip, target,
             words[WordDataState], words[WordPilotState]);
    for (int w = 0; w < ChannelWords; w++) begin
      if (w == WordCommand || w == WordStatus) continue;
      host_read(channel_addr(channel, w), data, slverr);
      if (slverr || data !== words[w])
        fail($sformatf("ch%0d shadow word %0d after the handoff: %08h, expected %08h", channel, w,
                       data, words[w]));
    end
    host_read(channel_addr(channel, WordStatus), data, slverr);
    require(data[0] && !data[1] && data[6:4] == 1,
            $sformatf("ch%0d STATUS %08h after the handoff", channel, data));

    // Pull-in until the model locks, at most 16 dumps
    model_start(channel, words, loop, target);
    limit = target + 16 * LongPeriodSamples / BlockSamples;
    while (!(bz_lm_status(loop_model, channel, LmStPhaseLock) != 0 &&
             bz_lm_status(loop_model, channel, LmStCodeLock) != 0) && model_block < limit)
      wait_beat(last_index + BlockSamples);
    $display("model locked %0d blocks after the target, %0d dumps", model_block - target,
             model_dumps_matched);
    model_finish();

    // Loop registers against the model, then lock
    for (int w = LoopWordStatus; w < LoopWordStatus + 4; w++) begin
      int unsigned expected;
      void'(bz_lm_read(loop_model, loop_addr(channel, w), expected));
      host_read(loop_addr(channel, w), data, slverr);
      if (slverr || data !== expected)
        fail($sformatf("ch%0d loop word %0d: %08h, model %08h", channel, w, data, expected));
    end
    host_read(loop_addr(channel, LoopWordStatus), data, slverr);
    $display("ch%0d LOOP_STATUS %08h, C/N0 %0.2f dB per period", channel, data,
             real'($signed(data[31:16])) / 256.0);
    require(data[0] && data[2], $sformatf("ch%0d not phase and code locked: LOOP_STATUS %08h",
                                          channel, data));
    require(model_dumps_matched >= 3, "too few dumps compared with the model");
    require(model_updates_matched >= 3, "too few loop updates compared with the model");
    require(model_coast_jobs == 0, "the channel coasted");
  endtask

  // ABORT of one job at a chosen point. `at_phase` is the phase the engine
  // shows when the ABORT is written. In the handoff phase, `when_pending`
  // waits until the START is pending in the scheduler, and `stop_stream`
  // then stops the samples so that its target block never comes. Returns
  // the block the START was sent for, or -1.
  localparam int AbortBoundCycles = 48;
  // One transform of the 1,024-point engine: 5 (1024 / 8 + 12) + 4 + 2 + 1
  localparam int TransformCycles = 707;

  task automatic abort_job(inout job_t job, input int at_phase, input bit when_pending,
                           input bit stop_stream, input int expected, output longint sent_target);
    int unsigned status;
    int unsigned reported;
    int channel = int'((job.ho_ctrl >> 8) & 32'h3F);
    longint abort_end;
    longint read_start;
    longint bound;
    bit handoff_due = 1'b0;
    bit offered = 1'b0;
    string what = "";
    logic [31:0] data;
    logic slverr;

    sent_target = -1;
    read_time_base();
    job.capture_index = last_index + (at_phase == BZ_AM_PHASE_WAIT ? 100000 : 1500);
    write_job(job);
    reg_write(BZ_AM_ACQ_COMMAND, 1);

    // The engine and the model in the same phase
    if (at_phase == BZ_AM_PHASE_WAIT || at_phase == BZ_AM_PHASE_CAPTURE) begin
      if (at_phase == BZ_AM_PHASE_WAIT) repeat (200) @(posedge core_clk);
      else
        while (!(bz_am_phase(model) == BZ_AM_PHASE_CAPTURE &&
                 last_index > longint'(job.capture_index) + 600))
          @(posedge core_clk);
      reg_read(BZ_AM_ACQ_STATUS, status);
      require(status[0] && status[3:1] == at_phase && bz_am_phase(model) == at_phase,
              $sformatf("ACQ_STATUS %08h, not in phase %0d for the ABORT", status, at_phase));
    end else begin
      while (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE)
        @(posedge core_clk);
      if (at_phase >= BZ_AM_PHASE_SEARCH) void'(bz_am_code(model));
      if (at_phase == BZ_AM_PHASE_HANDOFF)
        handoff_due = bz_am_search(model) == BZ_AM_PHASE_HANDOFF;
      do reg_read(BZ_AM_ACQ_STATUS, status); while (status[0] && status[3:1] < at_phase);
      require(status[0] && status[3:1] == at_phase,
              $sformatf("ACQ_STATUS %08h, not in phase %0d for the ABORT", status, at_phase));
      if (at_phase == BZ_AM_PHASE_HANDOFF) require(handoff_due, "the model has no handoff due");
    end

    // The START with the scheduler, and the stream stopped before its target
    if (when_pending) begin
      int unsigned target;
      longint waited = cycle;
      while (!u_dut.chan_status[channel].pending && cycle - waited < 2000) @(posedge core_clk);
      require(u_dut.chan_status[channel].pending, "the handoff START never became pending");
      if (stop_stream) begin
        sample_run = 1'b0;
        repeat (3000) @(posedge core_clk);
        reg_read(BZ_AM_ACQ_STATUS, status);
        require(status[0] && u_dut.chan_status[channel].pending,
                $sformatf("ACQ_STATUS %08h with the stream stopped and the START pending", status));
      end
      reg_read(BZ_AM_SENT_TARGET, target);
      offered = handoff_from_target(job, target) != 0;
      require(offered, "the model sent no START");
      bz_am_handoff_taken(model);
      sent_target = longint'(target);
    end

    // ABORT, then BUSY clear within the bound: in the handoff phase 48
    // cycles, elsewhere the running transform on top
    bound = at_phase == BZ_AM_PHASE_HANDOFF ? AbortBoundCycles : AbortBoundCycles + TransformCycles;
    reg_write(BZ_AM_ACQ_COMMAND, 2);
    abort_end = cycle;
    do begin
      read_start = cycle;
      reg_read(BZ_AM_ACQ_STATUS, status);
      if (status[0] && read_start - abort_end > bound) begin
        fail($sformatf("BUSY still set %0d cycles after the ABORT in phase %0d", read_start - abort_end,
                       at_phase));
        break;
      end
    end while (status[0]);
    if (stop_stream) what = " with the stream stopped";
    else if (when_pending) what = " with the START pending";
    $display("ABORT in phase %0d%s: BUSY clear within %0d cycles, ACQ_STATUS %08h", at_phase, what,
             cycle - abort_end, status);
    if (offered) bz_am_handoff_result(model, BZ_AM_ANSWER_PENDING);
    require(!bz_am_busy(model), "the model is still busy after the ABORT");

    reg_read(BZ_AM_SEARCH_CYCLES, reported);
    bz_am_set_cycles(model, reported);
    check_results(1'b1, 1'b1);
    if (status[7:4] != expected)
      fail($sformatf("ABORT in phase %0d: RESULT %0d, expected %0d", at_phase, status[7:4], expected));
    host_read(RegIrqStatus, data, slverr);
    require(data[IrqAcqDone], "ACQ_DONE clear after an aborted job");
    host_write(RegIrqStatus, 32'h1 << IrqAcqDone, slverr);
    if (stop_stream) sample_run = 1'b1;
  endtask

  // ABORT in every phase of a job, each bounded, with the handoff START
  // either never sent or left to apply
  task automatic test_handoff_abort();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] words[ChannelWords];
    logic [31:0] data;
    logic slverr;
    longint target;
    int channels[3] = '{21, 22, 23};
    int bases[3];

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    foreach (channels[k]) begin
      bases[k] = random_base();
      load_code(value, channels[k], bases[k]);
      setup_channel(channels[k], KindE5a, bases[k], 1'b0);
    end
    job = make_job(value, 1'b1, channels[0], bases[0], 9);
    job.ho_ctrl = 1 | (channels[0] << 8) | (4 << 16);

    // Before the handoff: nothing is sent. A fresh tag each time, so the
    // code spectrum step runs.
    for (int phase = BZ_AM_PHASE_WAIT; phase <= BZ_AM_PHASE_SEARCH; phase++) begin
      job.code_tag = 16'h300 + 16'(phase);
      write_code(job);
      abort_job(job, phase, 1'b0, 1'b0, BZ_AM_RESULT_ABORTED, target);
    end

    // In the handoff arithmetic, before the START is offered
    job.code_tag = 16'h310;
    write_code(job);
    abort_job(job, BZ_AM_PHASE_HANDOFF, 1'b0, 1'b0, BZ_AM_RESULT_ABORTED, target);
    wait_beat(last_index + 12 * BlockSamples);
    channel_words(KindE5a, bases[0], words);
    for (int w = 0; w <= WordTarget; w++) begin
      host_read(channel_addr(channels[0], w), data, slverr);
      if (slverr || data !== words[w])
        fail($sformatf("ch%0d shadow word %0d after the ABORT: %08h, host wrote %08h", channels[0],
                       w, data, words[w]));
    end
    host_read(channel_addr(channels[0], WordStatus), data, slverr);
    require(data[6:0] == 0, $sformatf("ch%0d STATUS %08h, a START was sent", channels[0], data));

    // With the START pending in the scheduler: RESULT 10, and it applies
    job.ho_ctrl = 1 | (channels[1] << 8) | (40 << 16);
    abort_job(job, BZ_AM_PHASE_HANDOFF, 1'b1, 1'b0, BZ_AM_RESULT_HO_ABORTED, target);
    host_read(channel_addr(channels[1], WordStatus), data, slverr);
    require(data[1] && !data[0], $sformatf("ch%0d STATUS %08h, START not pending after the ABORT",
                                           channels[1], data));
    wait_beat((target + 2) * BlockSamples);
    host_read(channel_addr(channels[1], WordStatus), data, slverr);
    require(data[0] && !data[1] && data[6:4] == 1,
            $sformatf("ch%0d STATUS %08h, the pending START did not apply", channels[1], data));

    // The stream stops before the target block: the job ends on the ABORT,
    // the START applies once the samples come back, and the next job runs
    job.ho_ctrl = 1 | (channels[2] << 8) | (4 << 16);
    abort_job(job, BZ_AM_PHASE_HANDOFF, 1'b1, 1'b1, BZ_AM_RESULT_HO_ABORTED, target);
    wait_beat((target + 2) * BlockSamples);
    host_read(channel_addr(channels[2], WordStatus), data, slverr);
    require(data[0] && !data[1] && data[6:4] == 1,
            $sformatf("ch%0d STATUS %08h, the START did not apply after the stream resumed",
                      channels[2], data));
    job.ho_ctrl = 0;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "job after the aborted handoffs");
    expect_truth(outcome, value, job, "after the aborted handoffs");
  endtask
