// Measurement records across a loss of the time base, included in tb_top

localparam int ResultTimeLost = 5;
localparam int TimeLostSlots = 64;
localparam int TimeLostChannels = 4;

// A channel counts as active from the block its START applies at up to the
// block whose time_lost descriptor stopped it, which is open while it runs.
typedef struct {
  int          channel;
  longint      first;
  longint      last;
  logic [3:0]  generation;
} active_span_t;

active_span_t active_spans[$];

task automatic start_tracking(int channel);
  logic [31:0] block;
  logic [31:0] status;
  logic        slverr;
  round_block(block);
  command(channel, OpStart, block + 4, slverr);
  if (slverr) fail($sformatf("channel %0d: START gave PSLVERR", channel));
  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  check_eq($sformatf("channel %0d LAST_RESULT after START", channel), status[6:4], ResultApplied);
  active_spans.push_back('{channel, longint'(block) + 4, -1, status[11:8]});
endtask

// Waits for the first descriptor with time_lost after position `from` of the
// descriptor monitor and closes every open span at its block
task automatic close_spans(int from, string what, output longint block);
  int tries = 0;
  int found = -1;
  block = -1;
  while (found < 0 && tries < 2000) begin
    for (int k = from; k < descs[0].size(); k++) begin
      if (descs[0][k].time_lost) begin
        found = k;
        break;
      end
    end
    if (found < 0) core_wait(0, 100);
    tries++;
  end
  if (found < 0) begin
    fail($sformatf("%s: no descriptor with time_lost", what));
    return;
  end
  block = longint'(descs[0][found].block);
  foreach (active_spans[k]) if (active_spans[k].last < 0) active_spans[k].last = block;
  $display("meas_time_lost: %s stops the channels at block %0d", what, block);
endtask

// Every channel stopped by the event reads inactive with LAST_RESULT 5
task automatic check_stopped(string what);
  logic [31:0] status;
  logic [31:0] irq_status;
  foreach (active_spans[k]) begin
    if (active_spans[k].last < 0) continue;
    wait_chan(active_spans[k].channel, 1'b0, 1'b0, 400, what, status);
  end
  foreach (active_spans[k]) begin
    int later = 0;
    for (int j = k + 1; j < active_spans.size(); j++)
      later += active_spans[j].channel == active_spans[k].channel;
    if (later == 0)
      expect_chan_status(active_spans[k].channel, 1'b0, 1'b0, ResultTimeLost,
                         active_spans[k].generation, what);
  end
  reg_read(0, RegIrqStatus, irq_status);
  if (!irq_status[IrqChannelStopped] || !irq_status[IrqTimeLost])
    fail($sformatf("%s: IRQ_STATUS=0x%04h, CHANNEL_STOPPED and TIME_LOST expected", what,
                   irq_status));
  reg_write(0, RegIrqStatus, IrqAll);
endtask

function automatic bit active_at(int channel, longint block, output logic [3:0] generation);
  generation = '0;
  foreach (active_spans[k]) begin
    if (active_spans[k].channel == channel && block >= active_spans[k].first &&
        (active_spans[k].last < 0 || block < active_spans[k].last)) begin
      generation = active_spans[k].generation;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic wait_records(logic [31:0] count, string what);
  logic [31:0] written;
  reg_read(0, ring_reg(RingMeas, RingWrPtr), written);
  wait_reg_at_least(0, ring_reg(RingMeas, RingWrPtr), written + count, 2000, what);
endtask

// Samples at full rate while the core clock stands still, so the FIFO drops
// more than 65,535 samples in one run. A slow trickle afterwards completes
// the block that the gap touched without adding much to the backlog.
task automatic saturated_gap();
  start_samples(100);
  @(posedge core_clk[0]);
  core_clock_run[0] = 1'b0;
  sample_wait(67_000);
  core_clock_run[0] = 1'b1;
  start_samples(10);
endtask

// Lets the scheduler work through the lost run before new samples come
task automatic catch_up();
  logic [31:0] sched;
  int tries = 0;
  do begin
    core_wait(0, 2000);
    reg_read(0, RegSchedStatus, sched);
    tries++;
  end while (sched[7:4] != 0 && tries < 1000);
  if (sched[7:4] != 0) fail($sformatf("SCHED_STATUS=0x%08h after the saturated gap", sched));
endtask

task automatic test_meas_time_lost();
  logic [63:0] base = random_base();
  int          channels[TimeLostChannels];
  longint      reset_block, gap_block;
  logic [31:0] rounds, written;
  int          tries = 0;
  int          records_valid = 0, records_after_reset = 0, records_restarted = 0;
  int          records_after_gap = 0, records_after_restart = 0;
  longint      previous_index = -1;

  watchdog_limit = 8_000_000;
  active_spans.delete();
  reset_all(2'b01);
  use_memory(0, 0);
  ring_setup(0, RingMeas, base, TimeLostSlots);
  plan_epochs(sample_edges.size(), sample_edges.size() + 40_000, 300, 500);
  start_samples(90);
  do begin
    core_wait(0, 200);
    reg_read(0, RegRounds, rounds);
    tries++;
  end while (rounds < 4 && tries < 100);

  // one channel per slice, tracking before the first event
  foreach (channels[k]) begin
    channels[k] = k * BZ_CFG_DEFAULT.chans_per_slice +
        $urandom_range(BZ_CFG_DEFAULT.chans_per_slice - 1);
    for (int w = 0; w < 40; w++) reg_write(0, code_addr(channels[k], w), $urandom);
    program_channel(channels[k]);
    start_tracking(channels[k]);
  end
  wait_records(3, "records with the channels tracking");

  // sample-domain reset
  begin
    int from = descs[0].size();
    @(posedge sample_clk);
    sample_rst_n[0] = 1'b0;
    sample_wait($urandom_range(3, 12));
    @(posedge sample_clk);
    sample_rst_n[0] <= 1'b1;
    close_spans(from, "sample-domain reset", reset_block);
  end
  check_stopped("after the sample-domain reset");
  wait_records(3, "records after the sample-domain reset");
  start_tracking(channels[0]);
  wait_records(3, "records after the restart");

  // saturated gap, with the epochs planned anew behind it
  epoch_plan.delete();
  begin
    int from = descs[0].size();
    saturated_gap();
    close_spans(from, "saturated gap", gap_block);
  end
  catch_up();
  check_stopped("after the saturated gap");
  stop_samples();
  plan_epochs(sample_edges.size(), sample_edges.size() + 40_000, 300, 500);
  start_samples(90);
  wait_records(3, "records after the saturated gap");
  start_tracking(channels[1]);
  wait_records(3, "records after the second restart");
  stop_samples();
  core_wait(0, 6000);

  // every record in memory against the spans
  if (active_spans.size() != TimeLostChannels + 2 || reset_block < 0 || gap_block < 0) begin
    fail("bench: the events or restarts did not happen");
    return;
  end
  reg_read(0, ring_reg(RingMeas, RingWrPtr), written);
  if (written >= TimeLostSlots - 1)
    fail($sformatf("bench: %0d records do not fit the ring", written));
  for (int n = 0; n < int'(written) && n < TimeLostSlots; n++) begin
    longint unsigned addr = base + n * MeasRecordBytes;
    logic [127:0] beat = memory_beat(0, addr);
    longint index = longint'(beat[127:64]);
    longint block = index / BlockSamples;
    int valid_count = 0;
    if (index <= previous_index)
      fail($sformatf("record %0d: epoch index %0d after %0d", n, index, previous_index));
    previous_index = index;
    for (int c = 0; c < NumChannels; c++) begin
      logic [127:0] first = memory_beat(0, addr + 16 * (2 + 2 * c));
      logic [127:0] second = memory_beat(0, addr + 16 * (3 + 2 * c));
      logic [3:0] generation;
      bit expected = active_at(c, block, generation);
      if (expected) begin
        valid_count++;
        if (first[120] !== 1'b1 || first[127:124] !== generation)
          fail($sformatf(
               "record %0d (index %0d, block %0d) channel %0d: VALID %b generation %0d, expected valid with generation %0d",
               n, index, block, c, first[120], first[127:124], generation));
      end else if (first !== '0 || second !== '0) begin
        fail($sformatf(
             "record %0d (index %0d, block %0d) channel %0d: VALID %b, expected an inactive channel's zero beats (0x%032h 0x%032h)",
             n, index, block, c, first[120], first, second));
      end
    end
    if (block < reset_block) records_valid += valid_count == TimeLostChannels;
    else if (block < active_spans[TimeLostChannels].first) records_after_reset++;
    else if (block < gap_block) records_restarted += valid_count == 1;
    else if (block < active_spans[TimeLostChannels+1].first) records_after_gap++;
    else records_after_restart += valid_count == 1;
  end
  $display(
      "meas_time_lost: %0d records, %0d with all channels valid, %0d after the reset, %0d after the restart, %0d after the gap, %0d after the second restart",
      written, records_valid, records_after_reset, records_restarted, records_after_gap,
      records_after_restart);
  if (records_valid == 0 || records_after_reset == 0 || records_restarted == 0 ||
      records_after_gap == 0 || records_after_restart == 0)
    fail("bench: a phase of the test has no record in memory");
  epoch_plan.delete();
endtask
