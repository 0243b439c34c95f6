// Stimulus, taps, host access and the job runner of the top-level acquisition bench

  // Sample driver. Every driven sample is kept by its generator number, so
  // the internal index can be matched to it again after a reset.
  bit          sample_run = 1'b0;
  longint      samples_driven = 0;
  logic  [7:0] driven_ring[65536];

  always @(posedge sample_clk) begin
    if (sample_run) begin
      automatic int i_value;
      automatic int q_value;
      bz_sg_next(siggen, i_value, q_value);
      sample_valid <= 1'b1;
      sample_i     <= 4'(i_value);
      sample_q     <= 4'(q_value);
      driven_ring[samples_driven[15:0]] = {4'(i_value), 4'(q_value)};
      samples_driven++;
    end else begin
      sample_valid <= 1'b0;
      sample_i     <= '0;
      sample_q     <= '0;
    end
  end

  // Beats and time-lost events go to the model in the order the engine sees them
  longint          last_index = -1;
  longint          beats_total = 0;
  longint          capture_end_cycle = 0;
  longint          capture_end_index = 0;
  int              time_lost_events = 0;
  int              break_beats = 0;
  longint          last_break_index = -1;
  longint          capture_start_index = -1;
  int              index_gaps = 0;
  longint          beat_ring_index[256];
  logic      [7:0] beat_ring_iq[256];

  always @(posedge core_clk) begin
    if (core_rst_n && beat_valid) begin
      automatic int phase_before = bz_am_phase(model);
      automatic int phase_after;
      if (beat.after_break) begin
        bz_am_break(model);
        break_beats++;
        last_break_index = longint'(beat.index);
      end
      phase_after = bz_am_beat(model, beat.index, int'($signed(beat.iq.i)),
                               int'($signed(beat.iq.q)));
      if (phase_before == BZ_AM_PHASE_WAIT && phase_after == BZ_AM_PHASE_CAPTURE)
        capture_start_index = longint'(beat.index);
      if (phase_before == BZ_AM_PHASE_CAPTURE && phase_after != BZ_AM_PHASE_CAPTURE) begin
        capture_end_cycle = cycle;
        capture_end_index = longint'(beat.index);
      end
      if (last_index >= 0 && longint'(beat.index) != last_index + 1) index_gaps++;
      last_index = longint'(beat.index);
      beat_ring_index[beats_total[7:0]] = longint'(beat.index);
      beat_ring_iq[beats_total[7:0]] = {beat.iq.i, beat.iq.q};
      beats_total++;
    end
    if (core_rst_n && time_lost_event) begin
      bz_am_time_lost(model);
      time_lost_events++;
    end
  end

  // Driven sample number of internal index 0, found from the next 200 beats,
  // at `least` or more
  longint sample_offset = 0;

  task automatic find_offset(longint least);
    longint first = beats_total;
    while (beats_total < first + 200) @(posedge core_clk);
    for (longint shift = least; shift < least + 60000; shift++) begin
      automatic bit same = 1'b1;
      for (longint n = beats_total - 150; n < beats_total && same; n++) begin
        longint sample = beat_ring_index[n[7:0]] + shift;
        if (sample >= samples_driven || sample + 60000 < samples_driven ||
            driven_ring[sample[15:0]] !== beat_ring_iq[n[7:0]])
          same = 1'b0;
      end
      if (same) begin
        sample_offset = shift;
        $display("internal index 0 is driven sample %0d", shift);
        return;
      end
    end
    fail($sformatf("the last 150 beats match no shift of the samples driven from %0d", least));
  endtask

  // Dumps of both instances, per channel
  bz_dump_t dut_dumps[NumChannels][$];
  bz_dump_t ref_dumps[NumChannels][$];
  int       dumps_seen[NumChannels];
  int       dumps_compared[NumChannels];
  bit       compare_on[NumChannels];

  bz_dump_t last_dump[NumChannels];

  always @(posedge core_clk) begin
    if (core_rst_n && dump_valid && int'(dump.channel) < NumChannels) begin
      dut_dumps[dump.channel].push_back(dump);
      dumps_seen[dump.channel]++;
      last_dump[dump.channel] = dump;
    end
  end

`ifndef TOP_ACQ_FULL
  always @(posedge core_clk) begin
    if (ref_on && ref_rst_n && u_ref.u_integ.dump_valid_o &&
        int'(u_ref.u_integ.dump_o.channel) < NumChannels)
      ref_dumps[u_ref.u_integ.dump_o.channel].push_back(u_ref.u_integ.dump_o);
    for (int c = 0; c < NumChannels; c++) begin
      while (compare_on[c] && dut_dumps[c].size() > 0 && ref_dumps[c].size() > 0) begin
        automatic bz_dump_t seen = dut_dumps[c].pop_front();
        automatic bz_dump_t expected = ref_dumps[c].pop_front();
        dumps_compared[c]++;
        if (seen !== expected)
          fail($sformatf("ch%0d dump %0d differs from the reference instance: end %0d/%0d, period %0d/%0d, sums %0h / %0h",
                         c, dumps_compared[c], seen.end_index, expected.end_index, seen.period,
                         expected.period, seen.sums, expected.sums));
      end
      if (!compare_on[c]) begin
        dut_dumps[c].delete();
        ref_dumps[c].delete();
      end
    end
  end
`endif

  // Host access. Writes to the engine and to the code RAM go to the model too.
  task automatic host_read(logic [31:0] addr, output logic [31:0] data, output logic slverr);
    u_apb.read(addr, data, slverr);
  endtask

  task automatic host_write(logic [31:0] addr, logic [31:0] data, output logic slverr);
    u_apb.write(addr, data, slverr);
    if (addr >= CodeBase && addr < CodeBase + 32'h0C000 && !slverr)
      bz_am_code_ram(model, (addr - CodeBase) / 'h400, ((addr - CodeBase) % 'h400) / 4, data);
  endtask

  // The same write to both instances
  task automatic write_both(logic [31:0] addr, logic [31:0] data);
    logic slverr;
    host_write(addr, data, slverr);
    if (slverr) fail($sformatf("write 0x%05h = 0x%08h ended with PSLVERR", addr, data));
`ifndef TOP_ACQ_FULL
    if (ref_on) begin
      u_ref_apb.write(addr, data, slverr);
      if (slverr) fail($sformatf("reference write 0x%05h ended with PSLVERR", addr));
    end
`endif
  endtask

  task automatic reg_write(input int unsigned address, input int unsigned data,
                           input logic [3:0] strobe = 4'hF);
    logic slverr;
    logic [31:0] unused;
    int expected;
    u_apb.access(1'b1, 32'(address), data, strobe, unused, slverr);
    expected = bz_am_write_strobe(model, address, data, int'(strobe));
    if (slverr !== expected[0])
      fail($sformatf("write 0x%03h = %08h: PSLVERR %0d, model %0d", address, data, slverr,
                     expected));
  endtask

  task automatic reg_read(input int unsigned address, output int unsigned data);
    logic slverr;
    logic [31:0] seen;
    u_apb.read(32'(address), seen, slverr);
    data = seen;
    if (slverr !== 1'b0) fail($sformatf("read 0x%03h: PSLVERR", address));
  endtask

  task automatic reg_check(input int unsigned address, input string name);
    int unsigned seen;
    int unsigned expected;
    void'(bz_am_read(model, address, expected));
    reg_read(address, seen);
    if (seen !== expected)
      fail($sformatf("%s (0x%03h): expected %08h seen %08h", name, address, expected, seen));
  endtask

  task automatic check_results(input bit with_handoff, input bit with_grid);
    reg_check(BZ_AM_ACQ_STATUS, "ACQ_STATUS");
    reg_check(BZ_AM_CACHE_STATUS, "CACHE_STATUS");
    reg_check(BZ_AM_CACHE_TAGS, "CACHE_TAGS");
    reg_check(BZ_AM_SEARCH_CYCLES, "SEARCH_CYCLES");
    if (!with_grid) return;
    reg_check(BZ_AM_START_INDEX_LO, "START_INDEX_LO");
    reg_check(BZ_AM_START_INDEX_HI, "START_INDEX_HI");
    reg_check(BZ_AM_GRID_MEAN, "GRID_MEAN");
    reg_check(BZ_AM_GRID_SUM_LO, "GRID_SUM_LO");
    reg_check(BZ_AM_GRID_SUM_HI, "GRID_SUM_HI");
    for (int unsigned rank = 0; rank < 4; rank++) begin
      reg_check(BZ_AM_PEAK_VALUE_0 + 8 * rank, $sformatf("PEAK_VALUE[%0d]", rank));
      reg_check(BZ_AM_PEAK_POS_0 + 8 * rank, $sformatf("PEAK_POS[%0d]", rank));
    end
    if (with_handoff) begin
      reg_check(BZ_AM_SENT_TARGET, "SENT_TARGET");
      reg_check(BZ_AM_SENT_CARRIER, "SENT_CARRIER");
      reg_check(BZ_AM_SENT_CODE_RATE_LO, "SENT_CODE_RATE_LO");
      reg_check(BZ_AM_SENT_CODE_RATE_HI, "SENT_CODE_RATE_HI");
      reg_check(BZ_AM_SENT_CODE_CHIP, "SENT_CODE_CHIP");
      reg_check(BZ_AM_SENT_CODE_FRACTION, "SENT_CODE_FRACTION");
    end
  endtask

  // Reset both domains and start the sample stream
  task automatic boot(bit with_reference = 1'b0);
    logic [31:0] data;
    logic slverr;
    ref_on = with_reference;
    core_rst_n = 1'b0;
    sample_rst_n = 1'b0;
    ref_rst_n = 1'b0;
    repeat (20) @(posedge core_clk);
    core_rst_n = 1'b1;
    sample_rst_n = 1'b1;
    ref_rst_n = 1'b1;
    repeat (10) @(posedge core_clk);
    do host_read(RegStatus, data, slverr); while (!data[0]);
    sample_run = 1'b1;
    find_offset(0);
    read_time_base();
  endtask

  task automatic read_time_base();
    logic [31:0] words[6];
    logic slverr;
    for (int w = 0; w < 6; w++) host_read(RegIndexOffsetLo + 32'(4 * w), words[w], slverr);
    bz_am_set_time_base(model, {words[1], words[0]}, {words[5], words[4]}, {words[3], words[2]});
  endtask

  task automatic wait_beat(longint index);
    do @(posedge core_clk); while (last_index < index);
  endtask

  // Doppler within `bin_span` bins of zero, in cycles per sample
  function automatic real random_doppler(real bin_span);
    real fraction = real'(int'($urandom % 2001) - 1000) / 1000.0;
    return fraction * bin_span / real'(PeriodSamples);
  endfunction

  function automatic int random_base();
    return int'($urandom % 8192);
  endfunction

  task automatic require(bit condition, string what);
    if (!condition) fail(what);
  endtask

  // Satellites
  typedef struct {
    int          sat;
    kind_e       kind;
    real         doppler;
    real         code_phase;
    logic [31:0] taps;
    logic [31:0] init;
  } sat_t;

  function automatic logic [15:0] random_taps();
    return 16'($urandom) | 16'h2001;
  endfunction

  // Doppler in cycles per sample; the code follows at AidChips per cycle
  function automatic sat_t make_sat(kind_e kind, real cn0_dbhz, real doppler);
    sat_t value;
    value.kind = kind;
    value.doppler = doppler;
    value.code_phase = real'($urandom % (CodeLength * 1000)) / 1000.0;
    value.sat = bz_sg_add_sat(siggen, CodeLength);
    value.taps = {random_taps(), random_taps()};
    value.init = {16'($urandom) | 16'h1, 16'($urandom) | 16'h1};
    if (kind == KindE5a) bz_sg_lfsr_code(siggen, value.sat, 0, value.taps, value.init, LfsrStages);
    else bz_sg_random_code(siggen, value.sat, 0);
    bz_sg_random_code(siggen, value.sat, 1);
    bz_sg_set_subcarrier(siggen, value.sat, 0, kind == KindE1 ? SubBoc : SubBpsk);
    bz_sg_set_subcarrier(siggen, value.sat, 1, kind == KindE1 ? SubBoc : SubBpsk);
    bz_sg_set_power(siggen, value.sat, cn0_dbhz, 0.0, 0);
    bz_sg_set_motion(siggen, value.sat, real'($urandom % 1000) / 1000.0, CarrierIf + doppler,
                     value.code_phase, sat_code_rate(value));
    bz_sg_set_data(siggen, value.sat, 0);
    return value;
  endfunction

  function automatic real sat_code_rate(sat_t value);
    return ChipsPerSample + value.doppler * AidChips;
  endfunction

  // Code phase in chips at internal index `index`, within a period
  function automatic real code_phase_at(sat_t value, longint index, longint offset = -1);
    real phase = value.code_phase + sat_code_rate(value) *
        real'(index + (offset < 0 ? sample_offset : offset));
    return phase - real'(CodeLength) * $floor(phase / real'(CodeLength));
  endfunction

  // Where the code period starts in the capture, in acquisition samples,
  // and the bin of the Doppler
  function automatic real true_tau(sat_t value, longint first_index, real delay_chips = 0.0,
                                   longint offset = -1);
    real phase = code_phase_at(value, first_index, offset) - delay_chips;
    real to_start;
    real tau;
    phase = phase - real'(CodeLength) * $floor(phase / real'(CodeLength));
    to_start = (phase == 0.0) ? 0.0 : (real'(CodeLength) - phase) / sat_code_rate(value);
    // The replica holds the chip at the start of each acquisition sample, and
    // the capture averages the beats of one, so the peak sits (R - 1) / 2
    // beats before the period start
    tau = (to_start - 0.5 * real'(Ratio - 1)) / real'(Ratio);
    return tau - real'(Points) * $floor(tau / real'(Points));
  endfunction

  function automatic real true_bin(sat_t value, int unsigned bin_center, int unsigned bin_step,
                                   int bin_count);
    real rate = value.doppler * real'(Ratio) * 4294967296.0;
    return (rate - real'($signed(bin_center))) / real'($signed(bin_step)) + real'(bin_count / 2);
  endfunction

  function automatic real circular(real difference, real period);
    difference = difference - period * $floor(difference / period);
    return difference > period / 2.0 ? difference - period : difference;
  endfunction

  // Load a satellite's code into a channel's code RAM at chip `base`
  task automatic load_code(sat_t value, int channel, int base, bit both = 1'b1);
    int chips = Cfg.code_ram_chips;
    logic [31:0] image[Cfg.code_ram_chips/32];
    logic slverr;
    foreach (image[w]) image[w] = '0;
    for (int word = 0; word * 32 < CodeLength; word++) begin
      logic [31:0] bits = bz_sg_code_word(siggen, value.sat, 0, word);
      for (int j = 0; j < 32 && word * 32 + j < CodeLength; j++) begin
        int address = (base + word * 32 + j) % chips;
        image[address/32][address%32] = bits[j];
      end
    end
    for (int word = 0; word < chips / 32; word++) begin
      int first = word * 32;
      bit used = 1'b0;
      for (int j = 0; j < 32; j++)
        if (((first + j - base) % chips + chips) % chips < CodeLength) used = 1'b1;
      if (!used) continue;
      if (both) write_both(CodeBase + 32'('h400 * channel + 4 * word), image[word]);
      else begin
        host_write(CodeBase + 32'('h400 * channel + 4 * word), image[word], slverr);
        if (slverr) fail("code RAM write ended with PSLVERR");
      end
    end
  endtask

  function automatic logic [31:0] channel_addr(int channel, int word);
    return ChannelBase + 32'('h80 * channel + 4 * word);
  endfunction

  function automatic logic [31:0] loop_addr(int channel, int word);
    return LoopChannelBase + 32'('h40 * channel + 4 * word);
  endfunction

  task automatic read_round_block(output longint block);
    logic [31:0] low;
    logic [31:0] high;
    logic slverr;
    host_read(RegRoundBlockLo, low, slverr);
    host_read(RegRoundBlockHi, high, slverr);
    block = {high, low};
  endtask

  // Shadows of a RAM-code channel: both components from `base`, one period
  // per dump, no secondary code
  function automatic void channel_words(kind_e kind, int base, output logic [31:0] words[ChannelWords]);
    foreach (words[w]) words[w] = '0;
    words[WordCode] = 32'(CodeLength);
    words[WordRamBase] = {3'd0, 13'(base), 3'd0, 13'(base)};
    words[WordDataSub] = kind == KindE1 ? SubBoc : SubBpsk;
    words[WordPilotSub] = kind == KindE1 ? SubBoc : SubBpsk;
    words[WordSpacing] = kind == KindE1 ? {9'd0, 7'd16, 1'b0, 7'd8, 1'b0, 7'd8} :
                                          {9'd0, 7'd32, 1'b0, 7'd16, 1'b0, 7'd16};
    words[WordIntegration] = {8'd0, 8'd0, 3'd0, 5'd1, 3'd0, 5'd1};
    words[WordCarrierRate] = 32'(longint'(CarrierIf * 4294967296.0));
    words[WordCodeRateLo] = 32'(longint'(ChipsPerSample * 1099511627776.0));
    words[WordCodeRateHi] = 32'(longint'(ChipsPerSample * 1099511627776.0) >> 32);
  endfunction

  // Gain word: gain [16:0], shift [28:24]
  function automatic logic [31:0] gain_word(int gain, int shift);
    return {3'd0, 5'(shift), 7'd0, 17'(gain)};
  endfunction

  // Loop settings: FLL-assisted second-order PLL on the data component and a
  // first-order DLL with carrier aiding, as in the tracking pull-in tests
  function automatic void loop_words(kind_e kind, output logic [31:0] words[LoopSettingWords]);
    foreach (words[w]) words[w] = '0;
    words[LoopWordCtrl] = 32'h1 | 32'h20 | 32'h80 | (32'd2 << 8) | (32'd1 << 12);
    words[LoopWordPllK1] = gain_word(131071, 15);
    words[LoopWordPllK2] = gain_word(40000, 15);
    words[LoopWordFllK1] = gain_word(131071, 15);
    words[LoopWordDllK1] = kind == KindE1 ? gain_word(87381, 15) : gain_word(131071, 15);
    words[LoopWordAidRatio] = 32'(AidRatio);
    words[LoopWordLockThresh] = {16'd3000, 16'd4000};
    words[LoopWordCn0Thresh] = 32'd2560;
  endfunction

  // Shadows and loop settings of a channel, in both instances
  task automatic setup_channel(int channel, kind_e kind, int base, bit with_loop);
    logic [31:0] words[ChannelWords];
    logic [31:0] loop[LoopSettingWords];
    channel_words(kind, base, words);
    for (int w = 0; w <= WordSync; w++) write_both(channel_addr(channel, w), words[w]);
    if (with_loop) begin
      loop_words(kind, loop);
      for (int w = 0; w < LoopSettingWords; w++) write_both(loop_addr(channel, w), loop[w]);
    end
  endtask

  // A tracking channel on a satellite, aimed at its true code phase and
  // carrier, starting eight blocks after the current round
  task automatic start_tracking(int channel, sat_t value, int base);
    real phase;
    longint code_rate = longint'(sat_code_rate(value) * 1099511627776.0);
    longint target;
    setup_channel(channel, value.kind, base, 1'b1);
    read_round_block(target);
    target += 8;
    phase = code_phase_at(value, target * 64);
    write_both(channel_addr(channel, WordCarrierRate),
               32'(longint'((CarrierIf + value.doppler) * 4294967296.0)));
    write_both(channel_addr(channel, WordCodeRateLo), code_rate[31:0]);
    write_both(channel_addr(channel, WordCodeRateHi), {24'd0, code_rate[39:32]});
    write_both(channel_addr(channel, WordCodeChip), 32'(int'($floor(phase))));
    write_both(channel_addr(channel, WordCodeFraction),
               32'(longint'((phase - $floor(phase)) * 4294967296.0)));
    write_both(channel_addr(channel, WordTarget), target[31:0]);
    write_both(channel_addr(channel, WordCommand), {29'd0, CMD_START});
  endtask

  // Settings of one job, in register values
  typedef struct {
    int unsigned     capture_ctrl;
    longint unsigned capture_index;
    int unsigned     mix_rate;
    int unsigned     dec_rate;
    int unsigned     bin_center;
    int unsigned     bin_step;
    int unsigned     search_ctrl;
    int unsigned     exclusion;
    int unsigned     threshold;
    int unsigned     code_ctrl;
    int unsigned     code_ram_base;
    int unsigned     lfsr_taps;
    int unsigned     lfsr_init;
    int unsigned     lfsr_stages;
    int unsigned     subcarrier;
    longint unsigned code_rate;
    int unsigned     code_tag;
    int unsigned     ho_ctrl;
    int unsigned     ho_carrier_if;
    longint unsigned ho_code_rate;
    int unsigned     ho_aid_ratio;
  } job_t;

  // A search of `bin_span` quarter bins around zero Doppler for a satellite's
  // code, from the LFSR registers or from `channel`'s code RAM at `base`
  function automatic job_t make_job(sat_t value, bit from_ram, int channel, int base, int bin_span);
    job_t job = '{default: 0};
    job.capture_ctrl = 1 | ((Ratio == 1 ? 1 : 2) << 4);
    job.mix_rate = 32'(longint'(CarrierIf * 4294967296.0));
    job.dec_rate = Ratio == 1 ? 0 : 32'(64'h1_0000_0000 / Ratio);
    job.bin_center = 0;
    job.bin_step = BinStep;
    job.search_ctrl = bin_span | ((Full ? 4 : 8) << 8);
    // Half a chip, so the main lobe yields one peak
    job.exclusion = (Points / CodeLength / 2) | (4 << 16);
    job.threshold = 384 | (1024 << 16);
    job.code_ctrl = CodeLength | (int'(from_ram) << 16) | (channel << 24);
    job.code_ram_base = base;
    if (value.kind == KindE5a && !from_ram) begin
      job.lfsr_taps = value.taps;
      job.lfsr_init = value.init;
      job.lfsr_stages = LfsrStages;
    end
    job.subcarrier = value.kind == KindE1 ? SubBoc : SubBpsk;
    job.code_rate = (longint'(CodeLength) << 40) / Points;
    job.code_tag = 16'h100 + 16'(value.sat) + (from_ram ? 16'h1000 : 16'h0);
    job.ho_ctrl = 4 << 16;
    job.ho_carrier_if = job.mix_rate;
    job.ho_code_rate = longint'(ChipsPerSample * 1099511627776.0);
    job.ho_aid_ratio = AidRatio;
    return job;
  endfunction

  task automatic write_job(job_t job);
    reg_write(BZ_AM_CAPTURE_CTRL, job.capture_ctrl);
    reg_write(BZ_AM_CAPTURE_INDEX_LO, job.capture_index[31:0]);
    reg_write(BZ_AM_CAPTURE_INDEX_HI, job.capture_index[63:32]);
    reg_write(BZ_AM_MIX_RATE, job.mix_rate);
    reg_write(BZ_AM_DEC_RATE, job.dec_rate);
    reg_write(BZ_AM_BIN_CENTER, job.bin_center);
    reg_write(BZ_AM_BIN_STEP, job.bin_step);
    reg_write(BZ_AM_SEARCH_CTRL, job.search_ctrl);
    reg_write(BZ_AM_EXCLUSION, job.exclusion);
    reg_write(BZ_AM_THRESHOLD, job.threshold);
    reg_write(BZ_AM_HO_CTRL, job.ho_ctrl);
    reg_write(BZ_AM_HO_CARRIER_IF, job.ho_carrier_if);
    reg_write(BZ_AM_HO_CODE_RATE_LO, job.ho_code_rate[31:0]);
    reg_write(BZ_AM_HO_CODE_RATE_HI, job.ho_code_rate[39:32]);
    reg_write(BZ_AM_HO_AID_RATIO, job.ho_aid_ratio);
  endtask

  // The tag first, so the code writes clear only this tag's entry
  task automatic write_code(job_t job);
    reg_write(BZ_AM_CODE_TAG, job.code_tag);
    reg_write(BZ_AM_CODE_CTRL, job.code_ctrl);
    reg_write(BZ_AM_CODE_RAM_BASE, job.code_ram_base);
    reg_write(BZ_AM_CODE_LFSR_TAPS, job.lfsr_taps);
    reg_write(BZ_AM_CODE_LFSR_INIT, job.lfsr_init);
    reg_write(BZ_AM_CODE_LFSR_STAGES, job.lfsr_stages);
    reg_write(BZ_AM_CODE_SUBCARRIER, job.subcarrier);
    reg_write(BZ_AM_CODE_RATE_LO, job.code_rate[31:0]);
    reg_write(BZ_AM_CODE_RATE_HI, job.code_rate[39:32]);
  endtask

  // Outcome of a job
  typedef struct {
    int          result;
    longint      first_index;
    longint      capture_end_cycle;
    longint      done_cycle;
    int unsigned search_cycles;
    int unsigned status;
    int unsigned peak_value[4];
    int unsigned peak_tau[4];
    int unsigned peak_bin[4];
    bit          peak_valid[4];
    longint      handoff_block;
    longint      offset;
  } outcome_t;

  // Hooks the tests set for one job
  bit     hook_search_regs = 1'b0;
  bit     hook_core_reset = 1'b0;
  bit     hook_sample_reset = 1'b0;
  bit     hook_overflow = 1'b0;
  int     hook_code_writes = -1;
  int     handoff_answer = BZ_AM_ANSWER_APPLIED;
  int     handoff_channel = 0;
  int     search_regs_checked = 0;
  int     code_writes_done = 0;
  bit     code_writes_overlap = 1'b0;
  bit     keep_irq = 1'b0;
  int     hook_late_channel = -1;
  longint capture_index_fixed = -1;

  // The model's handoff on the block that SENT_TARGET shows, which must lie
  // between the capture's end and now
  longint handoff_block;
  int     handoff_sent;

  function automatic int handoff_from_target(job_t job, int unsigned target);
    longint lead_blocks = longint'((job.ho_ctrl >> 16) & 32'hFF);
    int sent;
    if (lead_blocks < 4) lead_blocks = 4;
    handoff_block = longint'(target) - lead_blocks;
    sent = bz_am_handoff(model, handoff_block);
    if (sent != 0 && (handoff_block < capture_end_index / 64 || handoff_block > last_index / 64))
      fail($sformatf("handoff target %0d is not %0d blocks after a block of the search (%0d to %0d)",
                     target, lead_blocks, capture_end_index / 64, last_index / 64));
    return sent;
  endfunction

  // Run one job from its settings to its end and check every result register
  // against the model. The capture starts at an index a little ahead, so the
  // model and the engine take the same first beat.
  task automatic run_job(inout job_t job, output outcome_t outcome);
    int unsigned status;
    int unsigned last_phase;
    int unsigned reported;
    longint started;
    longint lead;
    bit handoff_due;
    bit model_ended;

    outcome = '{default: 0};
    handoff_sent = -1;
    read_time_base();
    lead = Full ? 3000 : 1500;
    job.capture_index = capture_index_fixed >= 0 ? capture_index_fixed : last_index + lead;
    write_job(job);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    started = cycle;
    outcome.first_index = job.capture_index;

    // Capture, with the hooks that cut it
    while (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE) begin
      reg_read(BZ_AM_ACQ_STATUS, status);
      if (bz_am_phase(model) == BZ_AM_PHASE_CAPTURE) begin
        if (status[0] !== 1'b1 || status[3:1] == 0 || status[3:1] > 2)
          fail($sformatf("ACQ_STATUS %08h during the capture", status));
        if (hook_overflow && last_index > longint'(job.capture_index) + 2000) begin
          hook_overflow = 1'b0;
          core_hold = 1'b1;
          repeat (400) @(posedge sample_clk);
          core_hold = 1'b0;
        end
      end
      if (cycle - started > 4_000_000) begin
        fail("capture never ended");
        break;
      end
    end
    outcome.capture_end_cycle = capture_end_cycle;
    outcome.offset = sample_offset;
    model_ended = !bz_am_busy(model);

    // Code spectrum and search in the model
    handoff_due = 1'b0;
    if (!model_ended) begin
      void'(bz_am_code(model));
      if (hook_code_writes >= 0) begin
        // Another channel's code RAM while the engine reads its words
        code_writes_done = 0;
        do reg_read(BZ_AM_ACQ_STATUS, status); while (status[3:1] == BZ_AM_PHASE_CAPTURE);
        code_writes_overlap = status[3:1] == BZ_AM_PHASE_CODE;
        for (int k = 0; k < hook_code_writes; k++) begin
          logic slverr;
          host_write(CodeBase + 32'('h400 * (handoff_channel + 1) + 4 * (k % 256)), $urandom, slverr);
          if (slverr) fail("code RAM write during the job ended with PSLVERR");
          code_writes_done++;
        end
        reg_read(BZ_AM_ACQ_STATUS, status);
        $display("%0d code RAM writes to ch%0d, the first in phase %0d, the job in phase %0d after them",
                 code_writes_done, handoff_channel + 1, code_writes_overlap ? 3 : 4, status[3:1]);
      end
      if (hook_search_regs) begin
        do reg_read(BZ_AM_ACQ_STATUS, status);
        while (status[3:1] == BZ_AM_PHASE_CAPTURE || status[3:1] == BZ_AM_PHASE_CODE);
        check_search_regs(job);
      end
      if (hook_core_reset) begin
        repeat (2000) @(posedge core_clk);
        core_rst_n = 1'b0;
        repeat (10) @(posedge core_clk);
        core_rst_n = 1'b1;
        bz_am_reset(model);
        repeat (10) @(posedge core_clk);
        find_offset(sample_offset);
        outcome.result = -1;
        return;
      end
      if (hook_sample_reset) begin
        repeat (2000) @(posedge core_clk);
        sample_rst_n = 1'b0;
        repeat (4) @(posedge sample_clk);
        sample_rst_n = 1'b1;
        find_offset(sample_offset);
      end
      handoff_due = bz_am_search(model) == BZ_AM_PHASE_HANDOFF;
    end

    // PHASE only moves forward and BUSY holds until the end
    last_phase = 0;
    forever begin
      // The START is offered and taken, so the model sends it before the time loss
      if (hook_late_channel >= 0 && u_dut.chan_status[hook_late_channel].pending) begin
        logic [31:0] target;
        logic slverr;
        host_read(channel_addr(hook_late_channel, WordTarget), target, slverr);
        $display("START pending for block %0d, sample-domain reset in that block", target);
        handoff_sent = handoff_from_target(job, target);
        wait_beat(longint'(target) * 64 + 8);
        sample_rst_n = 1'b0;
        repeat (4) @(posedge sample_clk);
        sample_rst_n = 1'b1;
        hook_late_channel = -1;
      end
      reg_read(BZ_AM_ACQ_STATUS, status);
      if (!status[0]) break;
      if (status[3:1] < last_phase) fail($sformatf("PHASE %0d after %0d", status[3:1], last_phase));
      if (status[3:1] == BZ_AM_PHASE_HANDOFF && !handoff_due) fail("handoff phase without a handoff");
      last_phase = status[3:1];
      if (cycle - started > 20_000_000) begin
        fail("job never ended");
        break;
      end
    end
    outcome.done_cycle = cycle;

    // The handoff in the model, on the block the engine used
    if (handoff_due) begin
      int unsigned target;
      if (handoff_sent < 0) begin
        reg_read(BZ_AM_SENT_TARGET, target);
        handoff_sent = handoff_from_target(job, target);
      end
      outcome.handoff_block = handoff_block;
      if (handoff_sent != 0) bz_am_handoff_result(model, handoff_answer);
    end

    reg_read(BZ_AM_SEARCH_CYCLES, reported);
    outcome.search_cycles = reported;
    bz_am_set_cycles(model, reported);
    outcome.result = bz_am_result(model);
    if (!model_ended && !handoff_due &&
        (longint'(reported) > outcome.done_cycle - outcome.capture_end_cycle ||
         longint'(reported) + 2000 < outcome.done_cycle - outcome.capture_end_cycle))
      fail($sformatf("SEARCH_CYCLES %0d, the bench counts %0d from the capture's last beat to the end",
                     reported, outcome.done_cycle - outcome.capture_end_cycle));
    check_results(handoff_due, outcome.result != BZ_AM_RESULT_GAP &&
                  outcome.result != BZ_AM_RESULT_ABORTED && outcome.result != BZ_AM_RESULT_BAD_CONFIG);
    reg_read(BZ_AM_ACQ_STATUS, outcome.status);
    for (int rank = 0; rank < 4; rank++) begin
      int unsigned position;
      reg_read(BZ_AM_PEAK_VALUE_0 + 8 * rank, outcome.peak_value[rank]);
      reg_read(BZ_AM_PEAK_POS_0 + 8 * rank, position);
      outcome.peak_tau[rank] = position[13:0];
      outcome.peak_bin[rank] = position[21:16];
      outcome.peak_valid[rank] = position[31];
    end

    // ACQ_DONE, then cleared
    if (!keep_irq) begin
      logic [31:0] data;
      logic slverr;
      host_read(RegIrqStatus, data, slverr);
      if (!data[IrqAcqDone]) fail("IRQ_STATUS.ACQ_DONE clear after a job");
      host_write(RegIrqStatus, 32'h1 << IrqAcqDone, slverr);
    end
    for (int rank = 0; rank < 2; rank++) begin
      int unsigned value;
      int unsigned tau;
      int unsigned bin;
      if (bz_am_peak(model, rank, value, tau, bin) != 0)
        $display("model peak %0d: %0d at tau %0d bin %0d, grid mean %0d", rank, value, tau, bin,
                 bz_am_grid_mean(model));
    end
    $display("job: result %0d, status %08h, first index %0d, SEARCH_CYCLES %0d, peaks %0d@%0d/%0d %0d@%0d/%0d %0d@%0d/%0d",
             outcome.result, outcome.status, outcome.first_index, reported,
             outcome.peak_value[0], outcome.peak_tau[0], outcome.peak_bin[0],
             outcome.peak_value[1], outcome.peak_tau[1], outcome.peak_bin[1],
             outcome.peak_value[2], outcome.peak_tau[2], outcome.peak_bin[2]);
  endtask

  // Every engine register while the search runs: configuration as written,
  // results still those of the last job, status busy in the search phase
  // Reads of a write-only register return 0 without PSLVERR (interface
  // specification, Registers)
  function automatic bit write_only(int unsigned address);
    return address == BZ_AM_ACQ_COMMAND || address == BZ_AM_CACHE_CTRL;
  endfunction

  task automatic check_search_regs(job_t job);
    logic [31:0] irq_status;
    logic irq_error;
    host_read(RegIrqStatus, irq_status, irq_error);
    if (irq_status[IrqAcqDone]) fail("ACQ_DONE set while the search runs");
    for (int unsigned address = 'h500; address < 'h600; address += 4) begin
      logic [31:0] seen;
      logic slverr;
      int unsigned expected;
      int model_error;
      u_apb.read(address, seen, slverr);
      model_error = bz_am_read(model, address, expected);
      search_regs_checked++;
      if (write_only(address)) begin
        if (slverr || seen !== 0) fail($sformatf("read of write-only 0x%03h: %08h PSLVERR %0d", address, seen, slverr));
        continue;
      end
      if (slverr !== 1'(model_error)) begin
        fail($sformatf("read 0x%03h in the search: PSLVERR %0d, model %0d", address, slverr,
                       model_error));
        continue;
      end
      if (slverr) continue;
      if (address == BZ_AM_SEARCH_CYCLES) continue;
      if (address == BZ_AM_ACQ_STATUS) begin
        if (seen[0] !== 1'b1 || seen[3:1] != BZ_AM_PHASE_SEARCH || seen[31:4] !== expected[31:4])
          fail($sformatf("ACQ_STATUS %08h in the search, model %08h", seen, expected));
        continue;
      end
      if (seen !== expected)
        fail($sformatf("register 0x%03h in the search: %08h, model %08h", address, seen, expected));
    end
  endtask

  // Peak 0 where the generator put the signal
  task automatic expect_truth(outcome_t outcome, sat_t value, job_t job, string what);
    real tau = true_tau(value, outcome.first_index, 0.0, outcome.offset);
    real bin = true_bin(value, job.bin_center, job.bin_step, int'(job.search_ctrl & 32'h3F));
    real tau_error = circular(real'(outcome.peak_tau[0]) - tau, real'(Points));
    real bin_error = real'(outcome.peak_bin[0]) - bin;
    $display("%s: peak 0 at tau %0d bin %0d, truth tau %0.2f bin %0.2f", what, outcome.peak_tau[0],
             outcome.peak_bin[0], tau, bin);
    if (!outcome.peak_valid[0]) fail($sformatf("%s: no peak", what));
    if (tau_error > 1.0 || tau_error < -1.0)
      fail($sformatf("%s: peak 0 at tau %0d, signal at %0.2f", what, outcome.peak_tau[0], tau));
    if (bin_error > 1.0 || bin_error < -1.0)
      fail($sformatf("%s: peak 0 in bin %0d, signal in %0.2f", what, outcome.peak_bin[0], bin));
  endtask

  task automatic expect_result(outcome_t outcome, int result, string what);
    if (outcome.status[7:4] != result)
      fail($sformatf("%s: RESULT %0d, expected %0d", what, outcome.status[7:4], result));
  endtask
