// Epoch timer stop and short core reset tests, included in tb_top

// The core runs at 100 MHz except around each stop and reset, since the
// timer counts in the sample domain
localparam int unsigned TimerSlowHalf = 5000;
localparam int unsigned TimerRatedHalf = 833;
localparam int unsigned TimerStartAllowance = 16;

// Timer started with TIMER_EN at enable_edge: its first strobe must come one
// period later, within the time the enable takes to cross
task automatic check_first_strobe(int first, longint enable_edge, int unsigned period,
                                  string what);
  longint delay;
  if (timer_strobes <= first) return;
  delay = timer_strobe_edges[first] - enable_edge;
  if (delay < period || delay > period + TimerStartAllowance)
    fail($sformatf("%s: first epoch %0d sample edges after the enable, period %0d", what, delay,
                   period));
endtask

// Outcomes of a stop against a pending send
typedef enum int {
  StopBeforeEpoch,
  StopAfterSync,
  StopAfterOrdinary
} stop_outcome_e;

// One stop of the timer with a SEND pending. The trial starts just after an
// epoch rose. The write of EPOCH_CTRL = 0 ends (PREADY) the given number of
// core cycles after the sample edge six edges before the next epoch is due.
// The timer is then started again, and its first epoch must carry the send
// if the stop held it.
task automatic timer_stop_send_trial(int unsigned period, int ending,
                                     output stop_outcome_e outcome);
  int          base = timer_strobes;
  longint      due_edge = timer_strobe_edges[base-1] + period;
  int          seen, first;
  longint      enable_edge;
  logic [31:0] status;
  bit          pending;
  string       what = $sformatf("stop ending %0d core cycles after the edge six before the epoch",
                                ending);

  send_write();
  reg_read(0, RegStatus, status);
  if (!status[StatusSendPending])
    fail($sformatf("%s: SYNC_SEND_PENDING 0 after the SEND, expected 1", what));

  // stop at the rated core clock
  wait (timer_count == period - 12);
  core_half_ps[0] = TimerRatedHalf;
  // A transfer ends three core edges after its setup phase is driven, and
  // four sample edges are 32 core cycles.
  wait (timer_count == period - 9);
  core_wait(0, ending + 32 - 3);
  u_apb.start_now = 1'b1;
  reg_write(0, RegEpochCtrl, 32'h0);
  wait_status(0, StatusTimerRunning, 1'b0, 100, {what, ", timer stop"});
  sample_wait(3);
  reg_read(0, RegStatus, status);
  pending = status[StatusSendPending];
  core_half_ps[0] = TimerSlowHalf;

  // at most the due epoch, whole as a sync epoch or ordinary with the send kept
  seen = timer_strobes - base;
  outcome = StopBeforeEpoch;
  if (seen > 1) begin
    fail($sformatf("%s: %0d epochs after the SEND, at most one due", what, seen));
  end else if (seen == 1) begin
    int unsigned width = timer_widths[base];
    outcome = width == 2 ? StopAfterSync : StopAfterOrdinary;
    if (timer_strobe_edges[base] != due_edge)
      fail($sformatf("%s: epoch at sample edge %0d, due at %0d", what, timer_strobe_edges[base],
                     due_edge));
    if (width == 1 && !pending)
      fail($sformatf("%s: one-cycle epoch with SYNC_SEND_PENDING 0, expected 1", what));
    else if (width == 2 && pending)
      fail($sformatf("%s: two-cycle epoch with SYNC_SEND_PENDING 1, expected 0", what));
    else if (width != 1 && width != 2)
      fail($sformatf("%s: epoch high for %0d sample-clock cycles", what, width));
  end else if (!pending) begin
    fail($sformatf("%s: no epoch and SYNC_SEND_PENDING 0, expected 1", what));
  end

  // restart, with a sync epoch first if the send was kept
  first = timer_strobes;
  u_epoch_check.restart();
  reg_write(0, RegEpochCtrl, 32'h1);
  enable_edge = sample_edge_count;
  if (timer_strobes != base + seen)
    fail($sformatf("%s: %0d epochs while the timer was stopped", what,
                   timer_strobes - base - seen));
  wait_status(0, StatusTimerRunning, 1'b1, 100, {what, ", restart"});
  wait_strobes(first + 1, period + 100, {what, ", restart"});
  sample_wait(3);
  check_first_strobe(first, enable_edge, period, {what, ", restart"});
  if (timer_strobes == first + 1 && timer_widths[first] != (pending ? 2 : 1))
    fail($sformatf("%s: first epoch after the restart high for %0d sample-clock cycles, expected %0d",
                   what, timer_widths[first], pending ? 2 : 1));
  reg_read(0, RegStatus, status);
  if (status[StatusSendPending])
    fail($sformatf("%s: SYNC_SEND_PENDING 1 after the first epoch of the restart, expected 0",
                   what));
endtask

task automatic test_timer_stop_send();
  localparam int unsigned Period = 219;
  // from ten sample edges before the due epoch to three after, counted from
  // the edge six before
  localparam int FirstEnding = 3 - 4 * 8;
  localparam int LastEnding = 3 + 9 * 8;
  // the cleared enable reaches the timer on the edge of the epoch
  localparam int EdgeFirst = 18;
  localparam int EdgeLast = 25;
  stop_outcome_e outcome;
  int            counts[3] = '{0, 0, 0};

  watchdog_limit = 400_000;
  reset_all(2'b01);
  timer_watch_start();
  start_samples(100);
  reg_write(0, RegEpochPeriod, Period);
  u_epoch_check.period = Period;
  u_epoch_check.restart();
  reg_write(0, RegEpochCtrl, 32'h1);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer start");
  core_half_ps[0] = TimerSlowHalf;
  wait_strobes(1, Period + 100, "first epoch");
  sample_wait(3);
  if (timer_strobes > 0 && timer_widths[0] != 1)
    fail($sformatf("first epoch high for %0d sample-clock cycles, expected 1", timer_widths[0]));

  for (int ending = FirstEnding; ending <= LastEnding; ending++) begin
    timer_stop_send_trial(Period, ending, outcome);
    counts[outcome]++;
    if (ending >= EdgeFirst && ending <= EdgeLast)
      $display("timer_stop_send: stop ending %0d core cycles after the edge six before the epoch: %s",
               ending, outcome.name());
  end
  $display("timer_stop_send: %0d stops before the epoch, %0d after a sync epoch, %0d after an ordinary one",
           counts[StopBeforeEpoch], counts[StopAfterSync], counts[StopAfterOrdinary]);

  // A write one core cycle later moves the stop by one sample edge at most,
  // so some stop must also land on the edge of the epoch.
  if (counts[StopBeforeEpoch] == 0) fail("no stop came before the epoch");
  if (counts[StopAfterSync] == 0) fail("no stop came after a whole sync epoch");
  if (counts[StopAfterOrdinary] == 0) fail("no stop came on the edge of the epoch");

  reg_write(0, RegEpochCtrl, 32'h0);
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  stop_samples();
  timer_watch = 1'b0;
  if (timer_unknown != 0) fail($sformatf("epoch_o was X on %0d sample edges", timer_unknown));
endtask

// A core reset of hold core cycles that falls phase + 1 core cycles after
// the sample edge at which the count of a period of 419 stands at 210. Three
// core cycles after rst_ni rises the host sets TIMER_EN, which must start
// the timer from 0 on the reset period. With run_on set, the trial waits
// for that first epoch.
task automatic timer_short_reset_trial(int hold, int phase, bit run_on);
  localparam int unsigned Period = 419;
  localparam int unsigned ResetCount = 210;
  // past the old period's third epoch after the reset
  localparam int unsigned Bound = 1300;
  localparam int unsigned HeldSamples = 65_000;
  int          strobes, high;
  longint      reset_edge, enable_edge;
  logic        slverr;
  logic [31:0] status;
  string       what = $sformatf("%s-cycle core reset at core edge %0d after the sample edge",
                                hold == 1 ? "one" : "two", phase + 1);

  // running on the short period
  reg_write(0, RegEpochPeriod, Period);
  u_epoch_check.period = Period;
  u_epoch_check.restart();
  strobes = timer_strobes;
  reg_write(0, RegEpochCtrl, 32'h1);
  wait_status(0, StatusTimerRunning, 1'b1, 100, {what, ", timer start"});
  wait_strobes(strobes + 1, Period + 100, {what, ", first epoch"});

  // the reset, at the rated core clock
  wait (timer_count == ResetCount - 8);
  core_half_ps[0] = TimerRatedHalf;
  wait (timer_count == ResetCount);
  core_wait(0, phase + 1);
  strobes = timer_strobes;
  high = timer_high;
  u_epoch_check.period = EpochPeriodReset;
  u_epoch_check.restart();
  core_reset_alone(0, hold - 1);
  reset_edge = sample_edge_count;

  // TIMER_EN while the synchronizer may still hold the core in reset
  core_wait(0, 3);
  u_apb.strict_timing = 1'b0;
  u_apb.start_now = 1'b1;
  u_apb.write(RegEpochCtrl, 32'h1, 4'hF, slverr);
  u_apb.strict_timing = 1'b1;
  enable_edge = sample_edge_count;
  if (slverr) fail($sformatf("%s: TIMER_EN write after the reset gave PSLVERR", what));
  expect_reg(0, RegEpochPeriod, EpochPeriodReset, {what, ", EPOCH_PERIOD after the reset"});
  expect_reg(0, RegEpochCtrl, 32'h1, {what, ", EPOCH_CTRL after the reset"});
  wait_status(0, StatusFifoOpen, 1'b1, 100, {what, ", FIFO after the reset"});
  wait_status(0, StatusTimerRunning, 1'b1, 100, {what, ", timer start after the reset"});
  core_half_ps[0] = TimerSlowHalf;

  // no epoch of the old period
  while (sample_edge_count - reset_edge < Bound && timer_strobes == strobes) @(posedge sample_clk);
  if (timer_strobes != strobes)
    fail($sformatf("%s: epoch %0d sample edges after the reset, the timer kept period %0d",
                   what, timer_strobe_edges[strobes] - reset_edge, Period));
  else if (timer_high != high)
    fail($sformatf("%s: epoch_o high on %0d sample edges after the reset", what,
                   timer_high - high));
  reg_read(0, RegStatus, status);
  if (!status[StatusTimerRunning])
    fail($sformatf("%s: TIMER_RUNNING 0 %0d sample edges after the restart, expected 1", what,
                   Bound));
  if (run_on) begin
    // Hold the core clock through most of the reset period to save CPU. The
    // timer counts in the sample domain, and the FIFO drops fewer than
    // 65,535 samples, so the core sees one unsaturated gap.
    @(posedge core_clk[0]);
    core_clock_run[0] = 1'b0;
    sample_wait(HeldSamples);
    core_clock_run[0] = 1'b1;
    wait_strobes(strobes + 1, EpochPeriodReset + 100, {what, ", epoch on the reset period"});
    sample_wait(3);
    check_first_strobe(strobes, enable_edge, EpochPeriodReset, {what, ", restart"});
    if (timer_strobes > strobes)
      $display("timer_short_reset: first epoch %0d sample edges after the TIMER_EN write",
               timer_strobe_edges[strobes] - enable_edge);
    if (timer_strobes == strobes + 1 && timer_widths[strobes] != 1)
      fail($sformatf("%s: epoch on the reset period high for %0d sample-clock cycles", what,
                     timer_widths[strobes]));
  end

  reg_write(0, RegEpochCtrl, 32'h0);
  wait_status(0, StatusTimerRunning, 1'b0, 100, {what, ", timer stop"});
endtask

task automatic test_timer_short_reset();
  watchdog_limit = 400_000;
  reset_all(2'b01);
  timer_watch_start();
  start_samples(100);
  core_half_ps[0] = TimerSlowHalf;
  for (int hold = 1; hold <= 2; hold++) begin
    for (int phase = 0; phase < 8; phase++)
      timer_short_reset_trial(hold, phase, hold == 2 && phase == 7);
  end
  stop_samples();
  timer_watch = 1'b0;
  if (timer_unknown != 0) fail($sformatf("epoch_o was X on %0d sample edges", timer_unknown));
endtask
