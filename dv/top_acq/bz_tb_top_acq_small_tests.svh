// Tests of the small configuration's acquisition engine

  // A RAM code on channel 1 at a base of 1,024 or above, read modulo the
  // 1,024-chip code RAM, or at a base below 1,024 that makes the code run
  // across chip 1,023
  task automatic test_ram_base(bit across_end);
    sat_t value;
    job_t job;
    outcome_t outcome;
    int channel = 1;
    int chips = Cfg.code_ram_chips;
    int base;

    // BPSK, because at two acquisition samples a chip a SinBOC(1,1) peak
    // that falls between samples loses most of its power and can fail the
    // pass test
    if (across_end) base = chips - 1 - int'($urandom % (CodeLength - 1));
    else base = chips + int'($urandom % (8192 - chips));
    value = make_sat(KindE5a, 45.0, random_doppler(1.5));
    $display("CODE_RAM_BASE %0d: chips %0d to %0d of the RAM", base, base % chips,
             (base + CodeLength - 1) % chips);
    boot();
    load_code(value, channel, base);
    job = make_job(value, 1'b1, channel, base, 9);
    write_code(job);
    run_job(job, outcome);
    expect_result(outcome, BZ_AM_RESULT_PASS, "search");
    expect_truth(outcome, value, job, across_end ? "code across chip 1,023" : "base above the RAM");
  endtask
