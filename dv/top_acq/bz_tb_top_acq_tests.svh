// Tests of the acquisition engine at the top level

  // One search for an E1-like code from the code RAM or an E5a-like code
  // from the LFSR registers
  task automatic test_signal(kind_e kind, real cn0);
    sat_t value;
    job_t job;
    outcome_t outcome;
    int channel = 16;
    int base = random_base();

    value = make_sat(kind, cn0, random_doppler(1.8));
    boot();
    if (kind == KindE1) load_code(value, channel, base);
    job = make_job(value, kind == KindE1, channel, base, 17);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "search");
    expect_truth(outcome, value, job, kind == KindE1 ? "E1-like" : "E5a-like");
    require(outcome.status[8] == 1'b0, "first job on a tag hit the cache");
  endtask

  // SinBOC(1,1) with an exclusion below half a chip: the side peaks half a
  // chip from the main one are listed and carry about a quarter of its power
  task automatic test_side_peak();
    sat_t value;
    job_t job;
    outcome_t outcome;
    int base = random_base();
    int side_peaks = 0;

    value = make_sat(KindE1, 45.0, random_doppler(1.5));
    boot();
    load_code(value, 16, base);
    job = make_job(value, 1'b1, 16, base, 17);
    job.exclusion = 1 | (4 << 16);
    job.threshold = 512 | (1024 << 16);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "side-peak search");
    expect_truth(outcome, value, job, "SinBOC(1,1)");
    for (int rank = 1; rank < 4; rank++) begin
      real distance = circular(real'(outcome.peak_tau[rank]) - real'(outcome.peak_tau[0]),
                               real'(Points));
      int bin_offset = int'(outcome.peak_bin[rank]) - int'(outcome.peak_bin[0]);
      if (!outcome.peak_valid[rank]) continue;
      if ((distance == 2.0 || distance == -2.0) && bin_offset >= -1 && bin_offset <= 1) begin
        side_peaks++;
        $display("side peak %0d at %0d acquisition samples: %0.3f of the main peak", rank,
                 int'(distance), real'(outcome.peak_value[rank]) / real'(outcome.peak_value[0]));
        if (outcome.peak_value[rank] * 10 < outcome.peak_value[0] ||
            outcome.peak_value[rank] * 2 > outcome.peak_value[0])
          fail($sformatf("side peak %0d holds %0d against %0d", rank, outcome.peak_value[rank],
                         outcome.peak_value[0]));
      end
    end
    require(side_peaks >= 1, "no side peak half a chip from the main peak");
  endtask

  // A second path 12 chips late at half the amplitude
  task automatic test_two_path();
    sat_t value;
    job_t job;
    outcome_t outcome;
    real second;
    bit found = 1'b0;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    bz_sg_set_path2(siggen, value.sat, 12.0, 0.5, 0.3);
    boot();
    job = make_job(value, 1'b0, 0, 0, 17);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "two-path search");
    expect_truth(outcome, value, job, "direct path");
    second = true_tau(value, outcome.first_index, 12.0, outcome.offset);
    for (int rank = 1; rank < 4; rank++) begin
      real error = circular(real'(outcome.peak_tau[rank]) - second, real'(Points));
      int bin_offset = int'(outcome.peak_bin[rank]) - int'(outcome.peak_bin[0]);
      if (outcome.peak_valid[rank] && error <= 1.5 && error >= -1.5 && bin_offset >= -1 && bin_offset <= 1) begin
        found = 1'b1;
        $display("second path: peak %0d at tau %0d (truth %0.2f), %0.3f of the direct path", rank,
                 outcome.peak_tau[rank], second,
                 real'(outcome.peak_value[rank]) / real'(outcome.peak_value[0]));
      end
    end
    require(found, $sformatf("no peak at the second path (tau %0.2f)", second));
  endtask

  // The same tag again runs no code transform
  task automatic test_cache();
    sat_t first;
    sat_t second;
    job_t job_first;
    job_t job_second;
    outcome_t outcome;
    int unsigned miss_cycles;
    int base = random_base();

    first = make_sat(KindE1, 45.0, random_doppler(1.5));
    second = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    load_code(first, 16, base);
    job_first = make_job(first, 1'b1, 16, base, 9);
    job_second = make_job(second, 1'b0, 0, 0, 9);

    write_code(job_first);
    run_job(job_first, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "first code, cold");
    require(outcome.status[9:8] == 2'b00, "first code: not a miss into entry 0");
    miss_cycles = outcome.search_cycles;

    reg_write(BZ_AM_CODE_TAG, job_first.code_tag);
    run_job(job_first, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "first code, cached");
    expect_truth(outcome, first, job_first, "cached E1-like");
    require(outcome.status[9:8] == 2'b01, "first code again: no hit in entry 0");
    $display("SEARCH_CYCLES %0d on a miss, %0d on a hit", miss_cycles, outcome.search_cycles);
    require(outcome.search_cycles + 2 * Points < miss_cycles,
            "a hit takes as long as a miss, so the code was transformed again");

    write_code(job_second);
    run_job(job_second, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "second code");
    require(outcome.status[9:8] == 2'b10, "second code: not a miss into entry 1");
    expect_truth(outcome, second, job_second, "E5a-like");

    reg_write(BZ_AM_CODE_TAG, job_first.code_tag);
    run_job(job_first, outcome);
    require(outcome.status[9:8] == 2'b01, "first code after the second: no hit in entry 0");
    reg_write(BZ_AM_CODE_TAG, job_second.code_tag);
    run_job(job_second, outcome);
    require(outcome.status[9:8] == 2'b11, "second code after the first: no hit in entry 1");
  endtask

  // Reset values, every register during a search, ACQ_DONE and its enable

  task automatic test_regs_irq();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] data;
    logic slverr;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    for (int unsigned address = 'h500; address < 'h600; address += 4) begin
      int unsigned expected;
      int model_error = bz_am_read(model, address, expected);
      if (write_only(address)) begin
        model_error = 0;
        expected = 0;
      end
      u_apb.read(address, data, slverr);
      if (slverr !== 1'(model_error) || (!slverr && data !== expected))
        fail($sformatf("reset value of 0x%03h: %08h PSLVERR %0d, model %08h PSLVERR %0d", address,
                       data, slverr, expected, model_error));
    end

    job = make_job(value, 1'b0, 0, 0, 17);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "first job");

    // The second job's search, with the first one's results in the registers
    keep_irq = 1'b1;
    hook_search_regs = 1'b1;
    job.bin_center = BinStep;
    run_job(job, outcome);
    hook_search_regs = 1'b0;
    require(search_regs_checked == 64, $sformatf("%0d registers read in the search",
                                                 search_regs_checked));
    expect_result(outcome, BZ_AM_RESULT_PASS, "second job");

    host_read(RegIrqStatus, data, slverr);
    require(data[IrqAcqDone], "ACQ_DONE clear after the job");
    repeat (4) @(posedge core_clk);
    require(!irq, "irq_o high with ACQ_DONE disabled");
    host_write(RegIrqEnable, 32'h1 << IrqAcqDone, slverr);
    repeat (4) @(posedge core_clk);
    require(irq, "irq_o low with ACQ_DONE raised and enabled");
    host_write(RegIrqStatus, 32'h1 << IrqAcqDone, slverr);
    repeat (4) @(posedge core_clk);
    require(!irq, "irq_o high after ACQ_DONE was cleared");
    host_read(RegIrqStatus, data, slverr);
    require(!data[IrqAcqDone], "ACQ_DONE still set after its clear");

    // A job that fails its test raises ACQ_DONE too
    job.threshold = 32'hFFFF_FFFF;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_FAIL, "job with an impossible threshold");
    repeat (4) @(posedge core_clk);
    require(irq, "irq_o low after a failed job");
    host_write(RegIrqStatus, 32'h1 << IrqAcqDone, slverr);
    host_write(RegIrqEnable, 32'h0, slverr);
    keep_irq = 1'b0;
  endtask

  // The core clock stops during the capture, so the sample FIFO overflows
  task automatic test_overflow();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] data;
    logic slverr;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    job = make_job(value, 1'b0, 0, 0, 9);
    write_code(job);
    hook_overflow = 1'b1;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_GAP, "capture cut by an overflow");
    require(index_gaps > 0, "the hold made no gap in the beats");
    host_read(RegIrqStatus, data, slverr);
    require(data[0], "IRQ_STATUS.OVERFLOW clear after the hold");

    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "job after the overflow");
    expect_truth(outcome, value, job, "after the overflow");
  endtask

  // A core reset in the search
  task automatic test_reset_core();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] data;
    logic slverr;
    int base = random_base();

    value = make_sat(KindE1, 45.0, random_doppler(1.5));
    boot();
    load_code(value, 16, base);
    job = make_job(value, 1'b1, 16, base, 9);
    write_code(job);
    hook_core_reset = 1'b1;
    run_job(job, outcome);
    hook_core_reset = 1'b0;

    do host_read(RegStatus, data, slverr); while (!data[0]);
    for (int unsigned address = 'h500; address < 'h600; address += 4) begin
      int unsigned expected;
      int model_error = bz_am_read(model, address, expected);
      if (write_only(address)) begin
        model_error = 0;
        expected = 0;
      end
      u_apb.read(address, data, slverr);
      if (slverr !== 1'(model_error) || (!slverr && data !== expected))
        fail($sformatf("0x%03h after the core reset: %08h PSLVERR %0d, model %08h PSLVERR %0d",
                       address, data, slverr, expected, model_error));
    end

    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "job after the core reset");
    require(outcome.status[8] == 1'b0, "cache hit after a core reset");
    expect_truth(outcome, value, job, "after the core reset");
  endtask

  // A sample-domain reset in the search, which the job does not see
  task automatic test_reset_sample();
    sat_t value;
    job_t job;
    outcome_t outcome;
    int lost_before;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    job = make_job(value, 1'b0, 0, 0, 9);
    write_code(job);
    lost_before = time_lost_events;
    hook_sample_reset = 1'b1;
    run_job(job, outcome);
    hook_sample_reset = 1'b0;
    require(time_lost_events > lost_before, "no time-lost event from the sample-domain reset");
    expect_result(outcome, BZ_AM_RESULT_PASS, "job with a sample reset in its search");
    expect_truth(outcome, value, job, "sample reset in the search");

    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "job after the sample reset");
    expect_truth(outcome, value, job, "after the sample reset");
  endtask

  // Channels of slice 1 that track beside the acquisition
  localparam int TrackA = 12;
  localparam int TrackB = 13;
  localparam int TrackC = 15;

  sat_t track_sats[3];

  task automatic start_neighbours();
    int channels[3] = '{TrackA, TrackB, TrackC};
    for (int k = 0; k < 3; k++) begin
      int base = random_base();
      load_code(track_sats[k], channels[k], base);
      start_tracking(channels[k], track_sats[k], base);
      compare_on[channels[k]] = 1'b1;
    end
  endtask

  function automatic void report_neighbours(int least);
    int channels[3] = '{TrackA, TrackB, TrackC};
    foreach (channels[k]) begin
      $display("ch%0d: %0d dumps, %0d equal to the reference instance", channels[k],
               dumps_seen[channels[k]], dumps_compared[channels[k]]);
      if (dumps_compared[channels[k]] < least)
        fail($sformatf("ch%0d: only %0d dumps compared with the reference", channels[k],
                       dumps_compared[channels[k]]));
    end
  endfunction

  // A handoff to a channel with a command pending
  task automatic test_handoff_busy();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] words[ChannelWords];
    logic [31:0] data;
    logic slverr;
    longint block;
    int channel = 20;
    int base = random_base();

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    load_code(value, channel, base);
    setup_channel(channel, KindE5a, base, 1'b0);
    channel_words(KindE5a, base, words);
    read_round_block(block);
    words[WordTarget] = 32'(block + 100000);
    write_both(channel_addr(channel, WordTarget), words[WordTarget]);
    write_both(channel_addr(channel, WordCommand), {29'd0, CMD_START});

    job = make_job(value, 1'b1, channel, base, 9);
    job.ho_ctrl = 1 | (channel << 8) | (4 << 16);
    write_code(job);
    handoff_answer = BZ_AM_ANSWER_BUSY;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_HO_BUSY, "handoff to a busy channel");
    for (int w = 0; w <= WordTarget; w++) begin
      host_read(channel_addr(channel, w), data, slverr);
      if (slverr || data !== words[w])
        fail($sformatf("ch%0d shadow word %0d after the refused handoff: %08h, expected %08h",
                       channel, w, data, words[w]));
    end
    host_read(channel_addr(channel, WordStatus), data, slverr);
    $display("ch%0d STATUS after the refused handoff: %08h", channel, data);
    require(!data[0] && data[1], "the pending START did not stay pending");
  endtask

  // The handoff's START is pending when a sample-domain reset stops the
  // channels in its target block, so it ends as late

  task automatic test_handoff_late();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] data;
    logic slverr;
    int channel = 21;
    int base = random_base();

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    load_code(value, channel, base);
    setup_channel(channel, KindE5a, base, 1'b0);
    job = make_job(value, 1'b1, channel, base, 9);
    job.ho_ctrl = 1 | (channel << 8) | (4 << 16);
    write_code(job);
    handoff_answer = BZ_AM_ANSWER_LATE;
    hook_late_channel = channel;
    run_job(job, outcome);
    hook_late_channel = -1;
    expect_result(outcome, BZ_AM_RESULT_HO_LATE, "handoff stopped by time lost");
    host_read(channel_addr(channel, WordStatus), data, slverr);
    $display("ch%0d STATUS after the late handoff: %08h", channel, data);
    require(!data[0] && !data[1] && data[6:4] == 5, "channel not stopped by the time-lost block");
    host_read(RegIrqStatus, data, slverr);
    require(data[IrqChannelStopped], "CHANNEL_STOPPED clear");
  endtask

  // Time lost in the search of a job with handoff: no START, RESULT 3, and
  // the search results as for a pass
  task automatic test_handoff_time_lost();
    sat_t value;
    job_t job;
    outcome_t outcome;
    logic [31:0] data;
    logic slverr;
    int channel = 22;
    int base = random_base();

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    load_code(value, channel, base);
    setup_channel(channel, KindE5a, base, 1'b0);
    job = make_job(value, 1'b1, channel, base, 9);
    job.ho_ctrl = 1 | (channel << 8) | (4 << 16);
    write_code(job);
    hook_sample_reset = 1'b1;
    run_job(job, outcome);
    hook_sample_reset = 1'b0;
    expect_result(outcome, BZ_AM_RESULT_GAP, "handoff job with time lost in its search");
    expect_truth(outcome, value, job, "search before the time loss");
    repeat (3000) @(posedge core_clk);
    host_read(channel_addr(channel, WordStatus), data, slverr);
    require(!data[0] && !data[1] && data[6:4] == 0,
            $sformatf("ch%0d STATUS %08h, a START was sent after time lost", channel, data));
  endtask

  // Code words read from the RAM of channel 16 while channels 12, 13 and 15
  // of the same slice track and the host writes channel 17's code RAM
  task automatic test_code_port();
    sat_t value;
    job_t job;
    outcome_t outcome;
    int base = random_base();

    value = make_sat(KindE1, 40.0, random_doppler(1.5));
    track_sats[0] = make_sat(KindE5a, 45.0, random_doppler(2.0));
    track_sats[1] = make_sat(KindE1, 45.0, random_doppler(2.0));
    track_sats[2] = make_sat(KindE5a, 45.0, random_doppler(2.0));
    boot(1'b1);
    start_neighbours();
    load_code(value, 16, base);
    job = make_job(value, 1'b1, 16, base, 9);
    write_code(job);
    handoff_channel = 16;
    hook_code_writes = 300;
    run_job(job, outcome);
    hook_code_writes = -1;
    expect_result(outcome, BZ_AM_RESULT_PASS, "RAM code beside tracking and host writes");
    expect_truth(outcome, value, job, "RAM code");
    require(code_writes_overlap, "the host writes did not overlap the code spectrum step");
    wait_beat(last_index + 64 * 200);
    report_neighbours(5);
  endtask

`ifdef TOP_ACQ_FULL
  // The full-size job: 41 bins, 16,384 points, four periods, code miss
  task automatic test_search_cycles();
    sat_t value;
    job_t job;
    outcome_t outcome;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    job = make_job(value, 1'b0, 0, 0, 41);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "full-size search");
    expect_truth(outcome, value, job, "full-size search");
    require(outcome.status[8] == 1'b0, "full-size job hit the cache");
    $display("SEARCH_CYCLES %0d at 41 bins, %0d points, %0d periods, code miss (limit 6000000)",
             outcome.search_cycles, Points, Periods);
    require(outcome.search_cycles < 6_000_000, "SEARCH_CYCLES at or above 6,000,000");
  endtask
`endif
