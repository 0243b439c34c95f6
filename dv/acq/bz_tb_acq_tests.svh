// Unit tests

  // Peak 0 where the signal was put, which the model alone cannot show
  task automatic expect_peak(input int unsigned tau, input int unsigned bin);
    int unsigned value;
    int unsigned seen_tau;
    int unsigned seen_bin;
    if (!bz_am_peak(model, 0, value, seen_tau, seen_bin)) fail("no peak in the model");
    else if (seen_tau != tau || seen_bin != bin)
      fail($sformatf("model peak at tau %0d bin %0d, signal at tau %0d bin %0d", seen_tau,
                     seen_bin, tau, bin));
  endtask

  task automatic expect_result(input int unsigned result);
    int unsigned status;
    reg_read(BZ_AM_ACQ_STATUS, status);
    if (status[7:4] != result)
      fail($sformatf("RESULT %0d, the test expects %0d", status[7:4], result));
  endtask

  // Register map: reset values, read-back, strobes and refused accesses
  task automatic test_regs();
    int unsigned addresses[$];
    int unsigned unmapped[$];
    int unsigned read_only[$];
    logic [31:0] data;
    logic slverr;

    for (int unsigned address = 'h504; address <= 'h5CC; address += 4) begin
      if (address == BZ_AM_CACHE_CTRL || (address > 'h570 && address < 'h580)) continue;
      reg_check(address, $sformatf("reset value of 0x%03h", address));
    end

    addresses = '{BZ_AM_CAPTURE_CTRL, BZ_AM_CAPTURE_INDEX_LO, BZ_AM_CAPTURE_INDEX_HI,
                  BZ_AM_MIX_RATE, BZ_AM_DEC_RATE, BZ_AM_BIN_CENTER, BZ_AM_BIN_STEP,
                  BZ_AM_SEARCH_CTRL, BZ_AM_EXCLUSION, BZ_AM_THRESHOLD, BZ_AM_CODE_CTRL,
                  BZ_AM_CODE_RAM_BASE, BZ_AM_CODE_LFSR_TAPS, BZ_AM_CODE_LFSR_INIT,
                  BZ_AM_CODE_LFSR_STAGES, BZ_AM_CODE_SUBCARRIER, BZ_AM_CODE_RATE_LO,
                  BZ_AM_CODE_RATE_HI, BZ_AM_CODE_TAG, BZ_AM_HO_CTRL, BZ_AM_HO_CARRIER_IF,
                  BZ_AM_HO_CODE_RATE_LO, BZ_AM_HO_CODE_RATE_HI, BZ_AM_HO_AID_RATIO};
    for (int round = 0; round < 3; round++) begin
      foreach (addresses[k]) begin
        int unsigned value = rand32();
        int unsigned mask;
        int unsigned kept;
        // Only the fields, whose spare bits the specification leaves open
        void'(bz_am_read(model, addresses[k], kept));
        void'(bz_am_write(model, addresses[k], 32'hFFFF_FFFF));
        void'(bz_am_read(model, addresses[k], mask));
        void'(bz_am_write(model, addresses[k], kept));
        reg_write(addresses[k], value & mask, round == 2 ? 4'(rand32()) : 4'hF);
      end
      foreach (addresses[k]) reg_check(addresses[k], $sformatf("read-back of 0x%03h", addresses[k]));
    end

    // Unmapped addresses and read-only registers
    unmapped = '{32'h574, 32'h578, 32'h57C, 32'h5D0, 32'h5FC};
    foreach (unmapped[k]) begin
      apb(1'b0, unmapped[k], 0, 4'h0, data, slverr);
      if (slverr !== 1'b1) fail($sformatf("read of unmapped 0x%03h without PSLVERR", unmapped[k]));
      if (data !== 0) fail($sformatf("failed read of 0x%03h returned %08h", unmapped[k], data));
      reg_write(unmapped[k], rand32());
    end
    read_only = '{BZ_AM_ACQ_STATUS, BZ_AM_CACHE_STATUS, BZ_AM_GRID_MEAN, BZ_AM_PEAK_POS_0,
                  BZ_AM_SENT_TARGET};
    foreach (read_only[k]) reg_write(read_only[k], rand32());
    reg_check(BZ_AM_ACQ_STATUS, "ACQ_STATUS after the refused writes");
  endtask

  // One job of the given signal, checked bit by bit and at the signal's place
  task automatic signal_job(input job_t job, input int unsigned tau, input int unsigned bin);
    run_job(job, tau);
    expect_peak(tau, bin);
  endtask

  task automatic test_bpsk();
    job_t job;
    for (int round = 0; round < 3; round++) begin
      int unsigned ratio = round == 0 ? 1 : (round == 1 ? 4 : 3);
      int unsigned bin_total = round == 2 ? 9 : 5;
      int unsigned bin = urange(0, bin_total - 1);
      int unsigned tau = urange(0, points() - 1);
      job = lfsr_job(ratio, bin_total, bin, 1'b0);
      if (round == 0) write_code(job);
      beat_percent = round == 1 ? 60 : 100;
      signal_job(job, tau, bin);
      expect_result(BZ_AM_RESULT_PASS);
    end
  endtask

  // SinBOC(1,1): the side peaks half a chip either side are reported with a
  // narrow window and are kept out by a wide one
  task automatic test_boc();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(2, 3, 1, 1'b1);
    job.exclusion = 0;
    job.threshold = 0;
    write_code(job);
    signal.noise = 1.0;
    signal_job(job, tau, 1);
  endtask

  task automatic test_side_peak();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(2, 3, 1, 1'b1);
    write_code(job);
    signal.noise = 1.0;

    // Narrow window, side peaks in the list: a high peak ratio fails the job
    job.exclusion = 1;
    job.threshold = 16'd1280;
    signal_job(job, tau, 1);
    expect_result(BZ_AM_RESULT_FAIL);

    // Window past half a chip, same ratio: the job passes
    job.exclusion = 3 | (1 << 16);
    signal_job(job, tau, 1);
    expect_result(BZ_AM_RESULT_PASS);
  endtask

  task automatic test_two_path();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    int unsigned value;
    int unsigned second_tau;
    int unsigned second_bin;
    job = lfsr_job(2, 5, 2, 1'b0);
    job.threshold = 0;
    write_code(job);
    signal.second_amplitude = 1.2;
    signal.second_delay = 40;
    signal.noise = 1.0;
    signal_job(job, tau, 2);
    void'(bz_am_peak(model, 1, value, second_tau, second_bin));
    if (second_tau != ((tau + 40) & (points() - 1)))
      fail($sformatf("model peak 1 at tau %0d, second path at %0d", second_tau,
                     (tau + 40) & (points() - 1)));
  endtask

  // Cache: hits run no code transform and read no code word
  task automatic test_cache();
    job_t job;
    job_t ram_job;
    longint unsigned miss_cycles;
    longint unsigned hit_cycles;
    int unsigned stages = $clog2(points()) / 2;
    int unsigned transform = stages * (points() / 8 + 12);
    int unsigned tau = urange(0, points() - 1);

    job = lfsr_job(1, 3, 1, 1'b0);
    write_code(job);
    signal_job(job, tau, 1);
    miss_cycles = job_search_cycles;
    if (bz_am_cache_hit(model)) fail("first job hit");

    signal_job(job, tau, 1);
    hit_cycles = job_search_cycles;
    if (!bz_am_cache_hit(model)) fail("second job of the same tag missed in the model");
    if (job_requests != 0) fail($sformatf("cache hit read %0d code words", job_requests));
    if (miss_cycles < hit_cycles + points() + transform)
      fail($sformatf("miss took %0d cycles, hit %0d: less than a replica and a transform apart",
                     miss_cycles, hit_cycles));
    $display("code miss %0d cycles, hit %0d cycles", miss_cycles, hit_cycles);

    // The same code from the RAM of channel 5, across the end of the RAM
    ram_job = job;
    ram_job.code_tag = 16'hA5A5;
    ram_job.code_ctrl = 63 | (1 << 16) | (5 << 24);
    ram_job.code_ram_base = 8192 - 20;
    for (int unsigned chip = 0; chip < 63; chip++) begin
      int unsigned address = (ram_job.code_ram_base + chip) % code_ram_chips();
      code_ram[5][address/32][address%32] = chips[chip];
      bz_am_code_ram(model, 5, address / 32, code_ram[5][address/32]);
    end
    write_code(ram_job);
    signal_job(ram_job, tau, 1);
    if (job_requests == 0) fail("RAM code read no word");
    if (code_bad_channel != 0) fail($sformatf("%0d code reads of another channel", code_bad_channel));
    signal_job(ram_job, tau, 1);
    if (job_requests != 0) fail($sformatf("cache hit read %0d code words", job_requests));

    // Back to the LFSR code by its tag alone
    reg_write(BZ_AM_CODE_TAG, job.code_tag);
    signal_job(job, tau, 1);
    if (!bz_am_cache_hit(model)) fail("tag alone did not hit in the model");

    // A code write clears the entry of the current tag, CACHE_CTRL any entry
    reg_write(BZ_AM_CODE_RATE_HI, job.code_rate[39:32]);
    reg_check(BZ_AM_CACHE_STATUS, "CACHE_STATUS after a code write");
    reg_write(BZ_AM_CACHE_CTRL, 2);
    reg_check(BZ_AM_CACHE_STATUS, "CACHE_STATUS after CACHE_CTRL");
    write_code(job);
    signal_job(job, tau, 1);
    if (bz_am_cache_hit(model)) fail("cleared entry hit in the model");

    // A third code takes the entry the last job did not use
    write_code(ram_job);
    signal_job(ram_job, tau, 1);
    job.code_tag = 16'h0077;
    write_code(job);
    signal_job(job, tau, 1);
  endtask

  // RAM codes of channel 1 at a base beyond the unit's code RAM and across
  // its last chip, which must wrap to the RAM's first word
  task automatic test_code_wrap();
    job_t job;
    int unsigned chips_in_ram = code_ram_chips();
    int unsigned length = urange(16, 127);
    int unsigned bases[2];

    job = lfsr_job(1, 3, 1, 1'b0);
    make_chips(7, 32'h60, length);
    job.code_ctrl = length | (1 << 16) | (1 << 24);
    job.code_rate = (longint'(length) << 40) / points();
    // Half a chip of exclusion, and little noise, so that the peak stands
    // at tau even for the shortest code
    job.exclusion = (points() / length / 2) | (1 << 16);
    signal.noise = 0.5;
    bases[0] = urange(chips_in_ram, 8191);
    bases[1] = urange(chips_in_ram - length + 1, chips_in_ram - 1);
    foreach (bases[k]) begin
      int unsigned tau = urange(0, points() - 1);
      bit word_due[256];
      bit word_read[256];
      job.code_tag = 16'h0C00 + 16'(k);
      job.code_ram_base = bases[k];
      for (int unsigned chip = 0; chip < length; chip++) begin
        int unsigned address = (bases[k] + chip) % chips_in_ram;
        code_ram[1][address/32][address%32] = chips[chip];
        bz_am_code_ram(model, 1, address / 32, code_ram[1][address/32]);
        word_due[address/32] = 1'b1;
      end
      write_code(job);
      code_words_read.delete();
      signal_job(job, tau, 1);
      if (code_bad_channel != 0)
        fail($sformatf("%0d code reads of another channel", code_bad_channel));
      foreach (code_words_read[r]) begin
        word_read[code_words_read[r]%256] = 1'b1;
        if (!word_due[code_words_read[r]%256])
          fail($sformatf("base %0d read word %0d, which holds none of the code", bases[k],
                         code_words_read[r]));
      end
      foreach (word_due[word]) begin
        if (word_due[word] && !word_read[word])
          fail($sformatf("base %0d never read word %0d", bases[k], word));
      end
      $display("base %0d, %0d chips: %0d code words read", bases[k], length,
               code_words_read.size());
    end
  endtask

  // Code phase at the target block by the handoff formula, for a code of
  // `length` chips searched at `rate`
  function automatic logic [53:0] handoff_phase(longint unsigned target, longint unsigned rate,
                                                int unsigned tau, int unsigned length,
                                                longint unsigned search_rate);
    logic [127:0] modulus = 128'(length) << 40;
    logic [127:0] delta = 128'(64 * target - capture_first_index);
    logic [127:0] advance = (((2 * delta + 1) * 128'(rate)) >> 1) % modulus;
    logic [127:0] behind = (((2 * 128'(tau) + 1) * 128'(search_rate)) >> 1) % modulus;
    return 54'((advance + modulus - behind) % modulus);
  endfunction

  // A job with handoff on the 63-chip code, with a code rate whose low bits
  // make tau * CODE_RATE differ from code to code
  function automatic job_t handoff_job(int unsigned channel);
    job_t job = lfsr_job(4, 5, 3, 1'b0);
    job.ho_ctrl = 1 | (channel << 8) | (4 << 16);
    job.ho_carrier_if = 32'h0FF0_0000;
    job.ho_code_rate = 40'h00_4000_0000 + rand32();
    job.ho_aid_ratio = urange(0, 18'h3FFFF);
    job.code_rate = job.code_rate + 40'h00_0000_0357;
    return job;
  endfunction

  // Back to a cached code by its tag alone while the registers hold another
  // code's length and rate: the handoff takes those of the entry
  task automatic test_cache_handoff();
    job_t first;
    job_t second;
    int unsigned tau = urange(0, points() - 1);
    int unsigned channel = urange(0, channels() - 1);
    longint unsigned target;
    logic [53:0] expected;
    logic [53:0] other;

    handoff_answer = BZ_AM_ANSWER_APPLIED;
    first = handoff_job(channel);
    write_code(first);
    signal_job(first, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);

    // A 31-chip code in the other entry, no handoff
    second = lfsr_job(2, 3, 1, 1'b0);
    second.code_tag = 16'h0031;
    second.code_ctrl = 31;
    second.lfsr_taps = 32'h14;
    second.lfsr_init = 32'h1F;
    second.lfsr_stages = 32'h04;
    second.code_rate = (longint'(31) << 40) / points() + 40'h00_0000_0111;
    make_chips(5, 32'h14, 31);
    write_code(second);
    signal_job(second, urange(0, points() - 1), 1);
    if (bz_am_cache_entry(model) != 1) fail("second code not in entry 1");

    // The first code again by its tag alone, CODE_CTRL and ACQ_CODE_RATE still the second's
    first = handoff_job(channel);
    first.code_ctrl = second.code_ctrl;
    first.code_rate = second.code_rate;
    reg_write(BZ_AM_CODE_TAG, first.code_tag);
    handoffs_seen = 0;
    signal_job(first, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);
    if (!bz_am_cache_hit(model) || bz_am_cache_entry(model) != 0)
      fail("tag alone did not hit entry 0 in the model");
    if (job_requests != 0) fail($sformatf("cache hit read %0d code words", job_requests));
    if (handoffs_seen != 1) begin
      fail($sformatf("%0d handoffs seen, one expected", handoffs_seen));
      return;
    end

    // Against the formula with the first code's length and rate, which the
    // second code's would not give
    target = block + 4;
    expected = handoff_phase(target, handoff_last.code_rate, tau, 63,
                             (longint'(63) << 40) / points() + 40'h00_0000_0357);
    other = handoff_phase(target, handoff_last.code_rate, tau, 31, second.code_rate);
    if (handoff_last.target_block != 32'(target))
      fail($sformatf("handoff target %0d, expected %0d", handoff_last.target_block, target));
    if (handoff_last.code_chip != expected[53:40] || handoff_last.code_fraction != expected[39:8])
      fail($sformatf("handoff code phase %0d + %08h, the first code gives %0d + %08h",
                     handoff_last.code_chip, handoff_last.code_fraction, expected[53:40],
                     expected[39:8]));
    if (other == expected) fail("the two codes give one code phase, the test shows nothing");
    $display("code phase %0d + %08h, with the registers' code it would be %0d + %08h",
             expected[53:40], expected[39:8], other[53:40], other[39:8]);
  endtask

  // Capture at a named index, with the reported index across a time-base switch
  task automatic test_start_index();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(2, 3, 0, 1'b0);
    write_code(job);
    for (int round = 0; round < 2; round++) begin
      job.capture_ctrl = (2 << 4) | 1;
      job.capture_index = next_index + urange(10, 300);
      time_base.offset = {rand32(), rand32()};
      time_base.prev_offset = {rand32(), rand32()};
      time_base.switch_index = round == 0 ? job.capture_index + 1 : job.capture_index;
      bz_am_set_time_base(model, time_base.offset, time_base.prev_offset, time_base.switch_index);
      signal_job(job, tau, 0);
    end

    // An index already passed starts the capture at once
    job.capture_index = next_index - urange(1, 1000);
    signal_job(job, tau, 0);
  endtask

  // Gaps, lost samples and a beat after a break end the capture with
  // RESULT 3. A capture that starts on the beat after a break runs.
  task automatic test_gap();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    int unsigned breaks_before;
    job = lfsr_job(2, 3, 1, 1'b0);
    write_code(job);
    for (int round = 0; round < 4; round++) begin
      gap_after = urange(20, 400);
      gap_kind = round == 1 ? 2 : (round >= 2 ? 3 : 1);
      breaks_before = breaks_sent;
      run_job(job, tau);
      expect_result(BZ_AM_RESULT_GAP);
      if (bz_am_result(model) != BZ_AM_RESULT_GAP) fail("model did not see the gap");
      if (gap_kind != 0) fail("the gap was never placed");
      if (round >= 2 && breaks_sent != breaks_before + 1) fail("no break beat in the capture");
    end

    // The flagged beat is the first of the capture
    job.capture_ctrl = job.capture_ctrl | 1;
    job.capture_index = next_index + urange(10, 300);
    break_index = job.capture_index;
    breaks_before = breaks_sent;
    signal_job(job, tau, 1);
    expect_result(BZ_AM_RESULT_PASS);
    if (capture_first_index != break_index || breaks_sent != breaks_before + 1)
      fail($sformatf("capture began at %0d, the break was at %0d", capture_first_index,
                     break_index));
    break_index = '1;
    job.capture_ctrl = job.capture_ctrl & ~32'd1;

    // A good job afterwards
    signal_job(job, tau, 1);
    expect_result(BZ_AM_RESULT_PASS);
  endtask

  // Time lost outside the capture. While the capture waits the job ends with
  // RESULT 3. Afterwards it only stops a handoff not yet offered, and the
  // search results stay.
  task automatic test_time_lost();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    int unsigned done_before;

    // Waiting for a start index ahead, and for the first beat
    job = lfsr_job(2, 3, 1, 1'b0);
    write_code(job);
    for (int round = 0; round < 2; round++) begin
      job.capture_ctrl = (2 << 4) | (round == 0 ? 1 : 0);
      job.capture_index = next_index + 100000;
      write_job(job);
      beats_on = 1'b0;
      repeat (3) @(posedge clk);
      done_before = done_count;
      reg_write(BZ_AM_ACQ_COMMAND, 1);
      beats_on = round == 0;
      repeat (urange(5, 50)) @(posedge clk);
      if (bz_am_phase(model) != BZ_AM_PHASE_WAIT) fail("capture not waiting");
      lose_next = 1'b1;
      repeat (10) @(posedge clk);
      beats_on = 1'b0;
      if (done_count != done_before + 1) fail("time lost while waiting did not end the job");
      expect_result(BZ_AM_RESULT_GAP);
      check_results(1'b0, 1'b0);
    end

    // After the capture, with and without handoff, and while the handoff
    // arithmetic runs
    handoff_answer = BZ_AM_ANSWER_APPLIED;
    for (int round = 0; round < 3; round++) begin
      job = handoff_job(urange(0, channels() - 1));
      if (round == 1) job.ho_ctrl = 0;
      write_code(job);
      lose_after_capture = round < 2;
      lose_in_handoff = round == 2;
      lost_while_offered = 1'b0;
      handoffs_seen = 0;
      signal_job(job, tau, 3);
      lose_after_capture = 1'b0;
      lose_in_handoff = 1'b0;
      if (lost_while_offered) fail("time lost after the START was offered, outside the window");
      expect_result(round == 1 ? BZ_AM_RESULT_PASS : BZ_AM_RESULT_GAP);
      if (handoffs_seen != 0) fail("handoff sent after time was lost");
      // The search completed, so its results are reported, and SENT_* hold the last START
      check_results(1'b1, 1'b1);
    end

    // A job that loses no time hands off again
    job = handoff_job(urange(0, channels() - 1));
    write_code(job);
    signal_job(job, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);
  endtask

  // Handoff: applied, rejected as busy, late from the scheduler, late by delta
  task automatic test_handoff();
    job_t job;
    int unsigned answers[$];
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(4, 5, 3, 1'b0);
    job.ho_ctrl = 1 | (urange(0, channels() - 1) << 8) | (urange(0, 12) << 16);
    job.ho_carrier_if = 32'h0FF0_0000;
    job.ho_code_rate = 40'h00_4000_0000 + rand32();
    job.ho_aid_ratio = urange(0, 18'h3FFFF);
    job.code_rate = (job.code_rate + 1) & 40'hFF_FFFF_FFFF;
    write_code(job);
    answers = '{BZ_AM_ANSWER_APPLIED, BZ_AM_ANSWER_BUSY, BZ_AM_ANSWER_LATE, BZ_AM_ANSWER_LOST};
    foreach (answers[k]) begin
      handoff_answer = answers[k];
      handoff_delay = urange(0, 40);
      signal_job(job, tau, 3);
      if (handoff_answer == BZ_AM_ANSWER_APPLIED) expect_result(BZ_AM_RESULT_HO_APPLIED);
      if (handoff_answer == BZ_AM_ANSWER_BUSY) expect_result(BZ_AM_RESULT_HO_BUSY);
      if (handoff_answer == BZ_AM_ANSWER_LATE) expect_result(BZ_AM_RESULT_HO_LATE);
      if (handoff_answer == BZ_AM_ANSWER_LOST) expect_result(BZ_AM_RESULT_HO_LOST);
    end

    // A block number before the capture start makes delta negative: late, nothing sent
    block_held = 1'b1;
    block = 0;
    handoffs_seen = 0;
    signal_job(job, tau, 3);
    expect_result(BZ_AM_RESULT_HO_LATE);
    if (handoffs_seen != 0) fail("late handoff was sent");
    block_held = 1'b0;

    // Peak in the outermost of 41 bins, the longest arithmetic
    job = lfsr_job(4, 41, 0, 1'b0);
    job.ho_ctrl = 1 | (urange(0, channels() - 1) << 8) | (4 << 16);
    job.ho_code_rate = 40'h00_4000_0000;
    handoff_answer = BZ_AM_ANSWER_APPLIED;
    handoff_cycles_max = 0;
    signal_job(job, tau, 0);
    expect_result(BZ_AM_RESULT_HO_APPLIED);
    if (handoff_cycles_max != HandoffCycleLimit)
      fail($sformatf("longest handoff arithmetic %0d cycles, the limit is %0d", handoff_cycles_max,
                     HandoffCycleLimit));
  endtask

  // ABORT in the handoff phase, at one of four points: during the arithmetic
  // (some cycles after the peak result), while the START is offered and not
  // taken, or some cycles after the take
  typedef enum int {
    ABORT_ARITHMETIC,
    ABORT_OFFERED,
    ABORT_TAKEN
  } abort_point_e;

  localparam int unsigned AbortCycleLimit = 48;

  bit              abort_armed;
  abort_point_e    abort_point;
  int unsigned     abort_lag;
  int unsigned     abort_seen;
  longint unsigned abort_cycle;

  initial begin
    forever begin
      wait (abort_armed);
      case (abort_point)
        ABORT_ARITHMETIC: begin
          wait (unit_result_ready[unit]);
          repeat (abort_lag) @(posedge clk);
        end
        ABORT_OFFERED: wait (unit_handoff_valid[unit]);
        default: begin
          wait (handoffs_seen != abort_seen);
          repeat (abort_lag) @(posedge clk);
        end
      endcase
      #1;
      abort_cycle = cycle;
      abort_written = 1'b1;
      // A START not taken is withdrawn and never reaches the port's check
      if (abort_point != ABORT_TAKEN) handoff_expected = 1'b0;
      reg_write(BZ_AM_ACQ_COMMAND, 2);
      abort_armed = 1'b0;
    end
  end

  // One job with handoff aborted at `point`. The window stand-in answers a
  // cancel with `answer` after `delay` cycles, and the scheduler's answer is
  // due `scheduler` cycles after the take.
  task automatic abort_handoff_job(input job_t job, input int unsigned tau, input abort_point_e point,
                                   input int unsigned lag, input int unsigned answer,
                                   input int unsigned delay, input int unsigned scheduler,
                                   input int unsigned expected);
    int unsigned status;
    handoff_answer = BZ_AM_ANSWER_APPLIED;
    handoff_delay = scheduler;
    cancel_answer = answer;
    cancel_delay = delay;
    handoff_ready_percent = point == ABORT_OFFERED ? 0 : 50;
    handoff_withdrawn = 1'b0;
    abort_point = point;
    abort_lag = lag;
    abort_seen = handoffs_seen;
    abort_written = 1'b0;
    abort_armed = 1'b1;
    signal_job(job, tau, 3);
    if (abort_armed) begin
      fail($sformatf("no handoff to abort at point %s", point.name()));
      abort_armed = 1'b0;
      return;
    end
    expect_result(expected);
    if (done_cycle > abort_cycle + AbortCycleLimit)
      fail($sformatf("ABORT at %s ended the job after %0d cycles, limit %0d", point.name(),
                     done_cycle - abort_cycle, AbortCycleLimit));
    if ((point == ABORT_OFFERED) != handoff_withdrawn)
      fail($sformatf("ABORT at %s: START withdrawn %0d", point.name(), handoff_withdrawn));
    reg_read(BZ_AM_ACQ_STATUS, status);
    if (status[0] !== 1'b0 || unit_handoff_valid[unit] || unit_handoff_cancel[unit])
      fail($sformatf("after the ABORT at %s: status %08h, START %0d, cancel %0d", point.name(),
                     status, unit_handoff_valid[unit], unit_handoff_cancel[unit]));
    $display("ABORT at %s after %0d cycles: RESULT %0d, job ended %0d cycles after the write",
             point.name(), lag, status[7:4], longint'(done_cycle) - longint'(abort_cycle));
    handoff_ready_percent = 50;
    cancel_answer = BZ_AM_ANSWER_WITHDRAWN;
    cancel_delay = 1;
    abort_written = 1'b0;
  endtask

  // ABORT in the handoff phase: during the arithmetic, while the START is
  // offered, and after the take with each of the window's answers to the
  // cancel (withdrawn, pending, and the scheduler's answer first). Every
  // case ends within the limit, and a normal handoff job follows each.
  task automatic test_abort_handoff();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(4, 5, 3, 1'b0);
    job.ho_ctrl = 1 | (9 << 8) | (4 << 16);
    job.ho_code_rate = 40'h00_4000_0000;
    job.ho_aid_ratio = 18'h01000;
    write_code(job);

    abort_handoff_job(job, tau, ABORT_ARITHMETIC, 20, 0, 0, 400, BZ_AM_RESULT_ABORTED);
    abort_handoff_job(job, tau, ABORT_ARITHMETIC, urange(0, 100), 0, 0, 400, BZ_AM_RESULT_ABORTED);
    abort_handoff_job(job, tau, ABORT_OFFERED, 0, 0, 0, 400, BZ_AM_RESULT_ABORTED);
    signal_job(job, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);
    abort_handoff_job(job, tau, ABORT_TAKEN, 100, BZ_AM_ANSWER_WITHDRAWN, 1, 400,
                      BZ_AM_RESULT_ABORTED);
    abort_handoff_job(job, tau, ABORT_TAKEN, urange(0, 20), BZ_AM_ANSWER_PENDING, 12, 400,
                      BZ_AM_RESULT_HO_ABORTED);
    signal_job(job, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);

    // The scheduler's answer comes before the cancel's, or in the cycle after
    // the ABORT write, and ends the job with its own result
    abort_handoff_job(job, tau, ABORT_TAKEN, 100, BZ_AM_ANSWER_PENDING, 12, 105,
                      BZ_AM_RESULT_HO_APPLIED);
    for (int unsigned lag = 96; lag <= 100; lag++) begin
      abort_handoff_job(job, tau, ABORT_TAKEN, lag, BZ_AM_ANSWER_WITHDRAWN, 1, 100,
                        BZ_AM_RESULT_HO_APPLIED);
    end
    signal_job(job, tau, 3);
    expect_result(BZ_AM_RESULT_HO_APPLIED);
  endtask

  // LFSR states of a handoff START against stepping the registers one chip
  // at a time: real tap sets and random ones, every stage count, chips near
  // 0, near the code length and in between
  function automatic logic [15:0] stepped_state(logic [15:0] taps, logic [15:0] init,
                                                int unsigned stages, int unsigned steps);
    logic [15:0] mask = 16'((17'h1 << stages) - 1);
    logic [15:0] state = init & mask;
    for (int unsigned n = 0; n < steps; n++) begin
      logic feedback = 1'b0;
      for (int unsigned bit_index = 0; bit_index < stages; bit_index++)
        feedback ^= state[bit_index] & taps[bit_index];
      state = {state[14:0], feedback} & mask;
    end
    return state;
  endfunction

  task automatic test_lfsr_jump();
    // GPS C/A G1 and G2, Galileo E5a-I base registers, E1 and random sets
    logic [31:0] taps_sets[$] = '{32'h03A6_0204, 32'h20A2_2021, 32'h0000_0C00, 32'hFFFF_FFFF,
                                  32'h8001_8001, 32'h0001_0001};
    logic [7:0] stages_sets[$] = '{8'h99, 8'hDD, 8'hFF, 8'h00, 8'h1E, 8'h77};
    int unsigned lengths[$] = '{1023, 10230, 16383, 128, 4092, 767};
    int unsigned cases = 0;

    unit_clk_enable[unit] = 1'b0;
    for (int unsigned set = 0; set < 40; set++) begin
      logic [31:0] taps = set < taps_sets.size() ? taps_sets[set] : rand32();
      logic [7:0] stages = set < stages_sets.size() ? stages_sets[set] : 8'(rand32());
      logic [31:0] init = set < 3 ? 32'h3FFF_3FFF : rand32();
      int unsigned length = set < lengths.size() ? lengths[set] : urange(128, 16383);
      int unsigned chips[$];
      chips = '{0, 1, 2, 3, length - 1, length - 2, length - 3, length / 2, urange(0, length - 1)};
      if (set % 4 == 0) chips.push_back(16383 - set / 4);
      foreach (chips[k]) begin
        int unsigned chip = chips[k];
        int unsigned steps = chip >= 2 ? chip - 2 : chip + length - 2;
        logic [15:0] want_a, want_b;
        int unsigned waited = 0;
        steps = steps % 16384;
        want_a = stepped_state(taps[15:0], init[15:0], stages[3:0] + 1, steps);
        want_b = stepped_state(taps[31:16], init[31:16], stages[7:4] + 1, steps);
        jump_cfg = '{taps_a: taps[15:0], taps_b: taps[31:16], init_a: init[15:0],
                     init_b: init[31:16], stages_a: stages[3:0], stages_b: stages[7:4]};
        jump_chip = 14'(chip);
        jump_length = 14'(length);
        jump_start = 1'b1;
        @(posedge clk);
        #1 jump_start = 1'b0;
        while (!jump_done) begin
          @(posedge clk);
          #1 waited++;
          if (waited > 200) break;
        end
        // Ready in cycle 80 counted from the start's cycle, the 79th edge after it
        if (waited != JumpCycles - 1)
          fail($sformatf("LFSR states ready %0d cycles after the start, expected %0d", waited,
                         JumpCycles));
        if (jump_state_a !== want_a || jump_state_b !== want_b)
          fail($sformatf("taps %08h init %08h stages %02h length %0d chip %0d: states %04h %04h, stepped %04h %04h",
                         taps, init, stages, length, chip, jump_state_b, jump_state_a, want_b,
                         want_a));
        cases++;
        if (urange(0, 3) == 0) repeat (urange(1, 5)) @(posedge clk);
      end
    end
    $display("%0d LFSR state cases against stepping", cases);
  endtask

  // ABORT in each phase, then a normal job
  task automatic test_abort();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(2, 9, 1, 1'b0);
    write_code(job);

    // Waiting for a start index far ahead
    job.capture_ctrl = (2 << 4) | 1;
    job.capture_index = next_index + 100000;
    abort_job(job, BZ_AM_PHASE_WAIT);
    job.capture_ctrl = 2 << 4;
    abort_job(job, BZ_AM_PHASE_CAPTURE);
    reg_write(BZ_AM_CACHE_CTRL, 3);
    abort_job(job, BZ_AM_PHASE_CODE);
    abort_job(job, BZ_AM_PHASE_SEARCH);
    reg_write(BZ_AM_ACQ_COMMAND, 2);
    reg_check(BZ_AM_ACQ_STATUS, "ACQ_STATUS after ABORT while idle");
    signal_job(job, tau, 1);
    expect_result(BZ_AM_RESULT_PASS);
  endtask

  task automatic abort_job(input job_t job, input int unsigned phase);
    int unsigned status;
    int unsigned done_before = done_count;
    longint unsigned started;
    write_job(job);
    beats_on = 1'b0;
    repeat (3) @(posedge clk);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    repeat (2) @(posedge clk);
    beats_on = 1'b1;
    started = cycle;
    do begin
      reg_read(BZ_AM_ACQ_STATUS, status);
      if (cycle - started > watchdog_cycles / 2) begin
        fail($sformatf("phase %0d never reached", phase));
        return;
      end
    end while (status[3:1] < phase);
    if (status[3:1] != phase) begin
      fail($sformatf("phase %0d passed unseen, at %0d", phase, status[3:1]));
      return;
    end
    if (phase >= BZ_AM_PHASE_CODE) beats_on = 1'b0;
    // The model is told of the search only if the unit is in it
    if (phase >= BZ_AM_PHASE_SEARCH) void'(bz_am_code(model));
    reg_write(BZ_AM_ACQ_COMMAND, 2);
    beats_on = 1'b0;
    while (done_count == done_before) begin
      @(posedge clk);
      if (cycle - started > watchdog_cycles / 2) begin
        fail("aborted job never ended");
        return;
      end
    end
    expect_result(BZ_AM_RESULT_ABORTED);
    check_results(1'b0, 1'b0);
  endtask

  // Core reset during the search
  task automatic test_reset();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    int unsigned status;
    job = lfsr_job(2, 9, 1, 1'b0);
    write_code(job);
    signal_job(job, tau, 1);

    write_job(job);
    beats_on = 1'b0;
    repeat (3) @(posedge clk);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    repeat (2) @(posedge clk);
    beats_on = 1'b1;
    do reg_read(BZ_AM_ACQ_STATUS, status); while (status[3:1] != BZ_AM_PHASE_SEARCH);
    beats_on = 1'b0;
    repeat (urange(1, 200)) @(posedge clk);
    #1 rst_n = 1'b0;
    bz_am_reset(model);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int unsigned address = 'h504; address <= 'h5CC; address += 4) begin
      if (address == BZ_AM_CACHE_CTRL || (address > 'h570 && address < 'h580)) continue;
      reg_check(address, $sformatf("0x%03h after reset", address));
    end
    write_code(job);
    signal_job(job, tau, 1);
    if (bz_am_cache_hit(model)) fail("cache survived the reset in the model");
  endtask

  // Bad settings end the job with RESULT 8, whenever the unit finds them
  task automatic test_bad_config();
    job_t job;
    int unsigned bad[$];
    job = lfsr_job(1, 3, 1, 1'b0);
    write_code(job);
    bad = '{0, 42, 63};
    foreach (bad[k]) begin
      job.search_ctrl = (job.search_ctrl & ~32'h3F) | bad[k];
      bad_job(job);
    end
    job.search_ctrl = (job.search_ctrl & ~32'h3F) | 3;
    job.code_ctrl = 0;
    write_code(job);
    bad_job(job);

    // Channels from the build's count up, and code rates of bit 39
    job.code_ctrl = 63 | (1 << 16) | (channels() << 24);
    write_code(job);
    bad_job(job);
    job.code_ctrl = 63 | (1 << 16) | (63 << 24);
    write_code(job);
    bad_job(job);
    job.code_ctrl = 63;
    job.code_rate = job.code_rate | 40'h80_0000_0000;
    write_code(job);
    bad_job(job);
    job = lfsr_job(1, 3, 1, 1'b0);
    write_code(job);
    job.ho_ctrl = 1 | (urange(channels(), 63) << 8);
    bad_job(job);
    job.ho_ctrl = 1 | ((channels() - 1) << 8);
    job.ho_code_rate = 40'h80_0000_0000;
    bad_job(job);

    // The same fields where they are not used: an LFSR code names no
    // channel and a job without handoff sends none, so both run
    job.ho_ctrl = 63 << 8;
    job.code_ctrl = 63 | (63 << 24);
    write_code(job);
    run_job(job, urange(0, points() - 1));
    expect_result(BZ_AM_RESULT_PASS);
  endtask

  task automatic bad_job(input job_t job);
    int unsigned done_before = done_count;
    longint unsigned started;
    write_job(job);
    beats_on = 1'b0;
    repeat (3) @(posedge clk);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    repeat (2) @(posedge clk);
    beats_on = 1'b1;
    started = cycle;
    while (done_count == done_before) begin
      @(posedge clk);
      if (cycle - started > 200_000) begin
        fail("job of bad settings never ended");
        break;
      end
    end
    beats_on = 1'b0;
    expect_result(BZ_AM_RESULT_BAD_CONFIG);
    check_results(1'b0, 1'b0);
  endtask

  // Random settings, every output against the model
  task automatic test_random();
    job_t job;
    for (int round = 0; round < 6; round++) begin
      int unsigned ratio = urange(1, 6);
      int unsigned bin_total = urange(1, 41);
      int unsigned bin = urange(0, bin_total - 1);
      int unsigned tau = urange(0, points() - 1);
      job = lfsr_job(ratio, bin_total, bin, chance(50));
      job.code_tag = urange(0, 3);
      job.mix_rate = rand32();
      job.bin_center = rand32();
      job.bin_step = rand32() >> urange(4, 12);
      job.search_ctrl = bin_total | (urange(8, 16) << 8) | (urange(0, 6) << 16);
      job.exclusion = urange(0, 6) | (urange(0, 3) << 16);
      job.threshold = rand32() & 32'h0FFF_03FF;
      job.capture_ctrl = urange(0, 4) << 4;
      job.ho_ctrl = chance(50) | (urange(0, channels() - 1) << 8) | (urange(0, 255) << 16);
      job.ho_carrier_if = rand32();
      job.ho_code_rate = {1'b0, 7'(rand32()), rand32()};
      job.ho_aid_ratio = rand32() & 32'h3FFFF;
      handoff_answer = urange(1, 3);
      signal.carrier = (real'(job.mix_rate) + real'(bin_rate(job, bin)) / ratio) / 4294967296.0;
      signal.noise = 0.5 + 2.0 * real'(urange(0, 100)) / 100.0;
      beat_percent = urange(40, 100);
      if (chance(50)) write_code(job);
      else reg_write(BZ_AM_CODE_TAG, job.code_tag);
      run_job(job, tau);
    end
  endtask

  // Full size: 16,384 points, 4 periods, 41 bin_total, cycles from the capture's
  // end to the result against the six million of the specification
  localparam longint unsigned SearchLimit = 6_000_000;

  task automatic test_full();
    job_t job;
    int unsigned tau = urange(0, points() - 1);
    job = lfsr_job(1, 41, 20, 1'b0);
    // GPS C/A-like spacing: 1023 chips would need a RAM code, so a 10-stage
    // LFSR of 1023 chips over 16,384 samples
    job.code_ctrl = 1023;
    job.lfsr_taps = 32'h204;
    job.lfsr_init = 32'h3FF;
    job.lfsr_stages = 32'h09;
    job.code_rate = (longint'(1023) << 40) / points();
    job.search_ctrl = 41 | (8 << 8) | (0 << 16);
    poll_status = 1'b0;
    make_chips(10, 32'h204, 1023);
    write_code(job);
    run_job(job, tau, 1'b0);
    expect_peak(tau, 20);
    $display("full size: SEARCH_CYCLES %0d, bench count %0d, limit %0d", job_search_cycles,
             job_cycles, SearchLimit);
    if (job_search_cycles >= SearchLimit || job_cycles >= SearchLimit)
      fail($sformatf("search took %0d cycles, limit %0d", job_cycles, SearchLimit));
  endtask
