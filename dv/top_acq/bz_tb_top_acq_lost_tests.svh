// Time lost while a START waits in the scheduler, and breaks in a capture

  localparam int IrqCmdRejected = 8;
  localparam int ResultStartLost = 6;

  // Core clock held until the FIFO's gap count saturates, so time is lost
  task automatic saturated_gap();
    core_hold = 1'b1;
    repeat (65535 + 256) @(posedge sample_clk);
    core_hold = 1'b0;
  endtask

  // A host START and a handoff START, each pending for a block after a
  // saturated gap, are both refused at the gap's first block
  task automatic test_start_time_lost();
    sat_t value;
    job_t job;
    logic [31:0] data;
    logic slverr;
    int unsigned status;
    int unsigned target;
    int unsigned reported;
    longint block;
    longint waited;
    int lost_before;
    int host_channel = 30;
    int handoff_channel = 31;
    int base = random_base();

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    load_code(value, handoff_channel, base);
    setup_channel(handoff_channel, KindE5a, base, 1'b0);
    setup_channel(host_channel, KindE5a, base, 1'b0);

    // Host START well past any block the gap can start in
    read_round_block(block);
    write_both(channel_addr(host_channel, WordTarget), 32'(block + 600));
    write_both(channel_addr(host_channel, WordCommand), {29'd0, CMD_START});

    // Handoff START with a lead of 200 blocks, pending in the scheduler
    job = make_job(value, 1'b1, handoff_channel, base, 9);
    job.ho_ctrl = 1 | (handoff_channel << 8) | (200 << 16);
    write_code(job);
    read_time_base();
    job.capture_index = last_index + 1500;
    write_job(job);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    while (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE)
      @(posedge core_clk);
    void'(bz_am_code(model));
    require(bz_am_search(model) == BZ_AM_PHASE_HANDOFF, "the model has no handoff due");
    waited = cycle;
    while (!u_dut.chan_status[handoff_channel].pending && cycle - waited < 400000)
      @(posedge core_clk);
    require(u_dut.chan_status[handoff_channel].pending, "the handoff START never became pending");
    repeat (200) @(posedge core_clk);
    reg_read(BZ_AM_SENT_TARGET, target);
    require(handoff_from_target(job, target) != 0, "the model sent no START");
    host_read(channel_addr(host_channel, WordStatus), data, slverr);
    require(data[1], $sformatf("ch%0d STATUS %08h, the host START is not pending", host_channel,
                               data));
    host_write(RegIrqStatus, 32'h1 << IrqCmdRejected, slverr);

    // The gap, then the refusals at its first block
    lost_before = time_lost_events;
    saturated_gap();
    waited = cycle;
    do reg_read(BZ_AM_ACQ_STATUS, status); while (status[0] && cycle - waited < 200000);
    require(time_lost_events > lost_before, "no time-lost event from the saturated gap");
    require(!status[0], "the handoff job did not end after the gap");
    bz_am_handoff_result(model, BZ_AM_ANSWER_LOST);
    reg_read(BZ_AM_SEARCH_CYCLES, reported);
    bz_am_set_cycles(model, reported);
    check_results(1'b1, 1'b1);
    $display("handoff START for block %0d across the gap: ACQ_STATUS %08h", target, status);
    if (status[7:4] != BZ_AM_RESULT_HO_LOST)
      fail($sformatf("handoff across the gap: RESULT %0d, expected %0d", status[7:4],
                     BZ_AM_RESULT_HO_LOST));
    for (int k = 0; k < 2; k++) begin
      int channel = k == 0 ? host_channel : handoff_channel;
      host_read(channel_addr(channel, WordStatus), data, slverr);
      $display("ch%0d STATUS after the gap: %08h", channel, data);
      require(!data[0] && !data[1] && data[6:4] == ResultStartLost,
              $sformatf("ch%0d STATUS %08h, the START was not refused", channel, data));
    end
    host_read(RegIrqStatus, data, slverr);
    require(data[IrqCmdRejected], "CMD_REJECTED clear after the refusals");
    require(!data[IrqChannelStopped], "CHANNEL_STOPPED set with no channel active");
    require(data[IrqAcqDone], "ACQ_DONE clear after the job");
  endtask

  // A sample-domain reset inside a capture, and one whose beats still in
  // the blanker reach a capture started after its time-lost event: both
  // captures are cut (RESULT 3), and the next job passes
  task automatic test_reset_capture();
    sat_t value;
    job_t job;
    outcome_t outcome;
    int unsigned status;
    int unsigned reported;
    int lost_before;
    int breaks_before;
    longint waited;

    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    boot();
    job = make_job(value, 1'b0, 0, 0, 9);
    write_code(job);

    // Reset in mid-capture
    read_time_base();
    job.capture_index = last_index + 1500;
    write_job(job);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    while (!(bz_am_phase(model) == BZ_AM_PHASE_CAPTURE &&
             last_index > longint'(job.capture_index) + 1000))
      @(posedge core_clk);
    lost_before = time_lost_events;
    breaks_before = break_beats;
    sample_rst_n = 1'b0;
    repeat (4) @(posedge sample_clk);
    sample_rst_n = 1'b1;
    waited = cycle;
    do reg_read(BZ_AM_ACQ_STATUS, status); while (status[0] && cycle - waited < 100000);
    require(!status[0], "the capture did not end after the sample-domain reset");
    wait (break_beats > breaks_before);
    require(time_lost_events > lost_before, "no time-lost event from the sample-domain reset");
    reg_read(BZ_AM_SEARCH_CYCLES, reported);
    bz_am_set_cycles(model, reported);
    check_results(1'b0, 1'b1);
    $display("reset in mid-capture: ACQ_STATUS %08h", status);
    if (status[7:4] != BZ_AM_RESULT_GAP)
      fail($sformatf("reset in mid-capture: RESULT %0d, expected 3", status[7:4]));
    find_offset(sample_offset);

    // The next START right after the time-lost event, taking the first beat
    // that comes: one still in the blanker from before the reset
    read_time_base();
    job.capture_ctrl = job.capture_ctrl & ~32'h1;
    write_job(job);
    lost_before = time_lost_events;
    breaks_before = break_beats;
    sample_rst_n = 1'b0;
    repeat (4) @(posedge sample_clk);
    sample_rst_n = 1'b1;
    wait (time_lost_events > lost_before);
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    waited = cycle;
    do reg_read(BZ_AM_ACQ_STATUS, status); while (status[0] && cycle - waited < 100000);
    require(!status[0], "the capture across the reset never ended");
    require(break_beats == breaks_before + 1,
            $sformatf("%0d flagged beats after one reset", break_beats - breaks_before));
    reg_read(BZ_AM_SEARCH_CYCLES, reported);
    bz_am_set_cycles(model, reported);
    check_results(1'b0, 1'b1);
    $display("capture from index %0d, flagged beat at %0d: ACQ_STATUS %08h", capture_start_index,
             last_break_index, status);
    require(capture_start_index < last_break_index,
            "the capture did not start before the flagged beat, so it did not span the reset");
    if (status[7:4] != BZ_AM_RESULT_GAP)
      fail($sformatf("capture across the reset: RESULT %0d, expected 3", status[7:4]));
    find_offset(sample_offset);

    job.capture_ctrl = job.capture_ctrl | 32'h1;
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "job after the resets");
    expect_truth(outcome, value, job, "after the resets");
  endtask
