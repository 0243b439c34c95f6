// Host window and sync send tests, included in tb_top

// Test points at the RAM ports behind the code RAM and pattern windows.
// Every write a RAM takes is recorded with the ACTIVE flag of its channel in
// that cycle.
typedef struct {
  int          channel;
  int          word;
  logic [31:0] data;
  bit          active;
} ram_write_t;

localparam int CodeWordBits = $clog2(CodeRamWords);
localparam int PatternWordBits = $clog2(PatternWords);

ram_write_t code_ram_writes   [$];
ram_write_t pattern_ram_writes[$];

// A pattern write the integration unit takes goes through its holding
// register and must reach the store within PatternStoreCycles, in order.
localparam int PatternStoreCycles = 7;

typedef struct {
  longint      cycle;
  int          channel;
  int          word;
} pattern_take_t;

pattern_take_t pattern_takes[$];
int            pattern_active_takes;

for (genvar s = 0; s < BZ_CFG_DEFAULT.num_slices; s++) begin : g_code_ram_port
  always @(posedge core_clk[0]) begin
    if (core_rst_n[0] && u_dut.gen_slice[s].u_corr_slice.u_replica.u_code_ram.u_ram.en_i &&
        u_dut.gen_slice[s].u_corr_slice.u_replica.u_code_ram.u_ram.we_i) begin
      logic [31:0] addr;
      int          channel;
      addr = 32'(u_dut.gen_slice[s].u_corr_slice.u_replica.u_code_ram.u_ram.addr_i);
      channel = s * BZ_CFG_DEFAULT.chans_per_slice + int'(addr >> CodeWordBits);
      code_ram_writes.push_back('{channel, int'(addr % CodeRamWords),
                                  u_dut.gen_slice[s].u_corr_slice.u_replica.u_code_ram.u_ram.wdata_i,
                                  u_dut.chan_status[channel].active});
    end
  end
end

always @(posedge core_clk[0]) begin
  if (!core_rst_n[0]) begin
    pattern_takes.delete();
  end else begin
    if (u_dut.u_integ.u_pattern.u_pattern_ram.en_i && u_dut.u_integ.u_pattern.u_pattern_ram.we_i)
    begin
      logic [31:0] addr;
      int          channel;
      int          word;
      addr = 32'(u_dut.u_integ.u_pattern.u_pattern_ram.addr_i);
      channel = int'(addr >> PatternWordBits);
      word = int'(addr % PatternWords);
      pattern_ram_writes.push_back('{channel, word, u_dut.u_integ.u_pattern.u_pattern_ram.wdata_i,
                                     u_dut.chan_status[channel].active});
      if (pattern_takes.size() == 0) begin
        fail($sformatf("pattern store wrote channel %0d word %0d without a taken write", channel,
                       word));
      end else begin
        pattern_take_t take;
        take = pattern_takes.pop_front();
        if (take.channel != channel || take.word != word)
          fail($sformatf("pattern store wrote channel %0d word %0d, oldest taken write is %0d/%0d",
                         channel, word, take.channel, take.word));
        if (master_cycle - take.cycle > PatternStoreCycles)
          fail($sformatf("pattern write to channel %0d word %0d stored %0d cycles after its take",
                         channel, word, master_cycle - take.cycle));
      end
    end
    if (u_dut.pattern_write_valid && u_dut.pattern_write_ready) begin
      int channel;
      channel = int'(u_dut.pattern_write.channel);
      pattern_takes.push_back('{master_cycle, channel, int'(u_dut.pattern_write.word)});
      if (u_dut.chan_status[channel].active) pattern_active_takes++;
    end
  end
end

function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                            logic [3:0] strb);
  logic [31:0] mask = strobe_mask(strb);
  return (new_value & mask) | (old_value & ~mask);
endfunction

function automatic logic [31:0] window_addr(bit code, int channel, int word);
  return code ? code_addr(channel, word) : pattern_addr(channel, word);
endfunction

// Exactly the expected RAM writes since the list was emptied: none, or one
// of the given word and data. A pattern write may still sit in the holding
// register when the APB transfer ends, so we give it its store time first.
task automatic expect_ram_writes(bit code, int channel, int word, bit written, logic [31:0] data,
                                 string what);
  ram_write_t writes[$];
  if (!code) core_wait(0, PatternStoreCycles);
  writes = code ? code_ram_writes : pattern_ram_writes;
  if (!written) begin
    if (writes.size() != 0)
      fail($sformatf("%s: %0d RAM writes, none expected (first: channel %0d word %0d 0x%08h)",
                     what, writes.size(), writes[0].channel, writes[0].word, writes[0].data));
  end else if (writes.size() != 1) begin
    fail($sformatf("%s: %0d RAM writes, one expected", what, writes.size()));
  end else if (writes[0].channel != channel || writes[0].word != word || writes[0].data !== data) begin
    fail($sformatf("%s: RAM took channel %0d word %0d 0x%08h, expected channel %0d word %0d 0x%08h",
                   what, writes[0].channel, writes[0].word, writes[0].data, channel, word, data));
  end
  code_ram_writes.delete();
  pattern_ram_writes.delete();
endtask

// Start a few channels of the slice of `channel` so that read bursts and
// pattern reads compete with the host writes
task automatic start_neighbours(int channel, int count);
  int first = channel - channel % BZ_CFG_DEFAULT.chans_per_slice;
  int started = 0;
  logic [31:0] status;
  for (int k = 0; k < BZ_CFG_DEFAULT.chans_per_slice && started < count; k++) begin
    int other = first + k;
    if (other == channel) continue;
    for (int w = 0; w < 40; w++) reg_write(0, code_addr(other, w), $urandom);
    program_channel(other);
    command_ahead(other, OpStart, 4);
    wait_chan(other, 1'b1, 1'b0, 400, "neighbour START applied", status);
    started++;
  end
endtask

// A full word, then a partial write over it with every byte changed
task automatic check_strobe_write(bit code, int channel, int word, logic [3:0] strb,
                                  output int full_waited, output int partial_waited);
  string       window = code ? "code RAM" : "pattern";
  logic [31:0] old_value = $urandom;
  logic [31:0] new_value = ~old_value;
  logic        slverr;

  code_ram_writes.delete();
  pattern_ram_writes.delete();
  apb_write(0, window_addr(code, channel, word), old_value, 4'hF, slverr);
  if (slverr) fail($sformatf("%s channel %0d word %0d: full write gave PSLVERR", window, channel,
                             word));
  expect_ram_writes(code, channel, word, 1'b1, old_value, $sformatf(
                    "%s channel %0d word %0d, full write", window, channel, word));
  full_waited = u_apb.done_waited;

  apb_write(0, window_addr(code, channel, word), new_value, strb, slverr);
  if (slverr) fail($sformatf("%s channel %0d word %0d: write with strobes %04b gave PSLVERR",
                             window, channel, word, strb));
  expect_ram_writes(code, channel, word, strb != 4'h0, merge_bytes(old_value, new_value, strb),
                    $sformatf("%s channel %0d word %0d, strobes %04b over 0x%08h", window, channel,
                              word, strb, old_value));
  partial_waited = u_apb.done_waited;
endtask

// Every strobe pattern on both windows of an inactive channel, while other
// channels of its slice track
task automatic test_window_strobes();
  int          channel = $urandom_range(NumChannels - 1);
  int          full_waited, partial_waited;
  int          code_max[2] = '{0, 0};
  int          pattern_max[2] = '{0, 0};
  int          order[16];
  logic [31:0] status;
  logic [ 3:0] strb;

  watchdog_limit = 4_000_000;
  bring_up();
  start_neighbours(channel, 6);

  foreach (order[k]) order[k] = k;
  for (int pass = 0; pass < 3; pass++) begin
    order.shuffle();
    foreach (order[k]) begin
      check_strobe_write(1'b1, channel, $urandom_range(CodeRamWords - 1), 4'(order[k]),
                         full_waited, partial_waited);
      if (full_waited > code_max[0]) code_max[0] = full_waited;
      if (partial_waited > code_max[1]) code_max[1] = partial_waited;
      check_strobe_write(1'b0, channel, $urandom_range(PatternWords - 1), 4'(order[k]),
                         full_waited, partial_waited);
      if (full_waited > pattern_max[0]) pattern_max[0] = full_waited;
      if (partial_waited > pattern_max[1]) pattern_max[1] = partial_waited;
    end
  end
  $display("window_strobes: longest PREADY low in code RAM writes %0d (full) and %0d (partial)",
           code_max[0], code_max[1]);
  $display("window_strobes: longest PREADY low in pattern writes %0d (full) and %0d (partial)",
           pattern_max[0], pattern_max[1]);

  // partial writes still refused while active or with a START pending
  program_channel(channel);
  command_ahead(channel, OpStart, 40);
  do strb = 4'($urandom); while (strb == 4'h0 || strb == 4'hF);
  expect_write_error(0, code_addr(channel, $urandom_range(CodeRamWords - 1)), $urandom, strb,
                     "partial code RAM write with a START pending");
  expect_ram_writes(1'b1, channel, 0, 1'b0, '0, "refused partial code RAM write");
  still_pending(channel, "the refused partial write");
  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  for (int k = 0; k < 8; k++) begin
    do strb = 4'($urandom); while (strb == 4'h0);
    expect_write_error(0, code_addr(channel, $urandom_range(CodeRamWords - 1)), $urandom, strb,
                       $sformatf("code RAM write with strobes %04b while active", strb));
    expect_ram_writes(1'b1, channel, 0, 1'b0, '0, "refused code RAM write while active");
    expect_write_error(0, pattern_addr(channel, $urandom_range(PatternWords - 1)), $urandom, strb,
                       $sformatf("pattern write with strobes %04b while active", strb));
    expect_ram_writes(1'b0, channel, 0, 1'b0, '0, "refused pattern write while active");
  end
  stop_samples();
endtask

// Pattern writes back to back while a START applies. The write that meets
// the START is either taken before ACTIVE is set or ends with PSLVERR and
// writes nothing, and some of the refused ones must have waited for the
// holding register across the cycle ACTIVE rose.
task automatic test_pattern_start();
  localparam int Attempts = 60;
  int          channel = $urandom_range(NumChannels - 1);
  logic [31:0] status, block, image[PatternWords];
  int          across = 0, late = 0;
  ram_write_t  expected[$];

  watchdog_limit = 8_000_000;
  bring_up();
  start_neighbours(channel, 4);
  program_channel(channel);
  for (int w = 0; w < PatternWords; w++) begin
    image[w] = $urandom;
    reg_write(0, pattern_addr(channel, w), image[w]);
  end
  code_ram_writes.delete();
  pattern_ram_writes.delete();
  pattern_active_takes = 0;

  for (int attempt = 0; attempt < Attempts && !(across >= 3 && late >= 3); attempt++) begin
    longint target;
    int writes = 0;
    bit refused = 1'b0;

    logic start_error;
    round_block(block);
    target = longint'(block) + 3;
    command(channel, OpStart, target[31:0], start_error);
    if (start_error) fail("START gave PSLVERR");
    do round_block(block); while (longint'(block) + 1 < target);
    core_wait(0, $urandom_range(7));

    // The stores are checked after the run of writes, so that each write
    // can meet the previous one still in the holding register.
    code_ram_writes.delete();
    pattern_ram_writes.delete();
    expected.delete();
    while (!refused) begin
      int          word = $urandom_range(PatternWords - 1);
      logic [31:0] value = $urandom;
      logic [ 3:0] strb;
      logic        slverr;
      bit          active_at_start;
      // full words wait less, so they also meet the START between transfers
      if ($urandom_range(1) == 1) strb = 4'hF;
      else do strb = 4'($urandom); while (strb == 4'h0);
      fork
        apb_write(0, pattern_addr(channel, word), value, strb, slverr);
        begin
          // ACTIVE in the first access cycle, as the edge that ends it sees it
          repeat (3) @(posedge core_clk[0]);
          active_at_start = u_dut.chan_status[channel].active;
        end
      join
      writes++;
      if (slverr) begin
        refused = 1'b1;
        if (!active_at_start) across++;
        else late++;
      end else begin
        image[word] = merge_bytes(image[word], value, strb);
        expected.push_back('{channel, word, image[word], 1'b0});
      end
      if (writes > 2000) begin
        fail($sformatf("attempt %0d: the START never refused a pattern write", attempt));
        break;
      end
    end

    // Every write that ended without PSLVERR is stored, in order, and the
    // refused one is not
    core_wait(0, PatternStoreCycles);
    if (pattern_ram_writes.size() != expected.size())
      fail($sformatf("attempt %0d: %0d pattern stores for %0d writes taken", attempt,
                     pattern_ram_writes.size(), expected.size()));
    foreach (expected[k]) begin
      if (k >= pattern_ram_writes.size()) break;
      if (pattern_ram_writes[k].word != expected[k].word ||
          pattern_ram_writes[k].data !== expected[k].data)
        fail($sformatf("attempt %0d store %0d: word %0d 0x%08h, expected word %0d 0x%08h", attempt,
                       k, pattern_ram_writes[k].word, pattern_ram_writes[k].data, expected[k].word,
                       expected[k].data));
    end
    pattern_ram_writes.delete();

    chan_read(channel, ChanStatus, status);
    if (!status_active(status))
      fail($sformatf("attempt %0d: pattern write refused but STATUS=0x%08h", attempt, status));
    command_ahead(channel, OpStop, 3);
    wait_chan(channel, 1'b0, 1'b0, 400, "STOP applied", status);
  end

  $display("pattern_start: %0d refusals while waiting across the START, %0d after it", across,
           late);
  if (across < 3)
    fail($sformatf("only %0d pattern writes waited across the START's apply", across));
  if (late < 3) fail($sformatf("only %0d pattern writes started after the START applied", late));
  if (pattern_active_takes != 0)
    fail($sformatf("%0d pattern writes taken for a channel with ACTIVE set", pattern_active_takes));
  stop_samples();
endtask

// Sync strobes on the master's epoch_o, by sample edge, and the strobes seen
// since the last sample-domain reset
longint sync_strobe_edges[$];
int     strobes_since_reset;
int     strobe_width;

always @(posedge sample_clk) begin
  if (!sample_rst_n[0]) begin
    strobes_since_reset = 0;
    strobe_width = 0;
  end else if (epoch_out[0]) begin
    if (strobe_width == 0) strobes_since_reset++;
    strobe_width++;
  end else begin
    if (strobe_width == 2) sync_strobe_edges.push_back(sample_edge_count - 2);
    strobe_width = 0;
  end
end

// Each SEND as the sample input unit gets it: cycles since the FIFO reopened
// (-1 while closed) and whether the sample domain was in reset
int      open_age = -1;
longint  open_cycle;
int      send_ages     [$];
bit      send_in_reset [$];

always @(posedge core_clk[0]) begin
  if (!core_rst_n[0] || !u_dut.u_sample_in.fifo_read_open) begin
    open_age = -1;
  end else begin
    if (open_age < 0) open_cycle = master_cycle;
    open_age++;
  end
  if (core_rst_n[0] && u_dut.u_sample_in.cmd_i.sync_send) begin
    send_ages.push_back(open_age);
    send_in_reset.push_back(!sample_rst_n[0]);
  end
end

task automatic sample_reset_release();
  @(posedge sample_clk);
  sample_rst_n[0] <= 1'b1;
endtask

// After a SEND around a sample-domain reset: SYNC_SEND_PENDING stays set
// until the timer sends exactly one sync epoch, the first epoch after the
// reset, and it clears then
task automatic expect_one_send(int period, bit after_reset, string what);
  int          sends_before = sync_strobe_edges.size();
  logic [31:0] status;
  int          tries = 0;

  while (sync_strobe_edges.size() == sends_before) begin
    reg_read(0, RegStatus, status);
    if (sync_strobe_edges.size() != sends_before) break;
    // the report can arrive during the strobe's second cycle
    if (!status[StatusSendPending]) begin
      sample_wait(3);
      if (sync_strobe_edges.size() == sends_before)
        fail($sformatf("%s: SYNC_SEND_PENDING clear before the sync epoch was sent", what));
      break;
    end
    if (++tries > 3 * period * 4) begin
      fail($sformatf("%s: no sync epoch after the reset", what));
      return;
    end
    core_wait(0, 2);
  end
  if (after_reset && strobes_since_reset != 1)
    fail($sformatf("%s: the sync epoch is strobe %0d after the reset, expected the first", what,
                   strobes_since_reset));
  core_wait(0, 40);
  reg_read(0, RegStatus, status);
  if (status[StatusSendPending])
    fail($sformatf("%s: SYNC_SEND_PENDING still set after the sync epoch", what));
  sample_wait(period + period / 2);
  if (sync_strobe_edges.size() != sends_before + 1)
    fail($sformatf("%s: %0d sync epochs sent, expected one", what,
                   sync_strobe_edges.size() - sends_before));
  if (strobes_since_reset < 2) fail($sformatf("%s: the timer stopped after the sync epoch", what));
endtask

// Wait for an epoch strobe, so that the next one is a full period away
task automatic after_strobe();
  do @(posedge sample_clk); while (!epoch_out[0]);
  sample_wait(2);
endtask

task automatic send_write();
  logic slverr;
  apb_write(0, RegSyncCtrl, 32'h4, 4'hF, slverr);
  if (slverr) fail("SYNC_CTRL.SEND gave PSLVERR");
endtask

task automatic test_send_reset();
  localparam int Period = 200;
  int          offsets[$] = '{-120, -80, -40, -24, -12, -8, -4, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8,
                              12, 20};
  int          reopen_cycles;
  longint      release_cycle;
  logic [31:0] status;
  int          first_open = 0, last_closed = 0, unseen_reset = 0;

  watchdog_limit = 6_000_000;
  reset_all(2'b01);
  reg_write(0, RegEpochPeriod, Period);
  u_epoch_check.period = Period;
  reg_write(0, RegEpochCtrl, 32'h1);
  start_samples(100);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer start");

  // a plain send for reference
  after_strobe();
  send_write();
  expect_one_send(Period, 1'b0, "SEND with the FIFO open");

  // SEND while the FIFO is closed
  for (int k = 0; k < 3; k++) begin
    after_strobe();
    sample_rst_n[0] = 1'b0;
    wait_status(0, StatusFifoOpen, 1'b0, 50, "FIFO closed by the sample reset");
    core_wait(0, $urandom_range(30));
    send_write();
    reg_read(0, RegStatus, status);
    if (!status[StatusSendPending] || status[StatusFifoOpen])
      fail($sformatf("SEND during the sample reset: STATUS=0x%08h", status));
    sample_wait($urandom_range(10, 2));
    sample_reset_release();
    expect_one_send(Period, 1'b1, $sformatf("SEND during the sample reset (%0d)", k));
  end

  // SEND around the reset's assertion, from before the timer took it to
  // after the core side saw the reset
  foreach (offsets[k]) begin
    int base = 150;
    after_strobe();
    fork
      begin
        core_wait(0, base);
        sample_rst_n[0] = 1'b0;
      end
      begin
        core_wait(0, base + offsets[k]);
        send_write();
      end
    join
    sample_wait(4);
    sample_reset_release();
    expect_one_send(Period, 1'b1, $sformatf("SEND %0d core cycles after the sample reset", offsets[k]));
  end

  // how long the FIFO takes to reopen after the release
  after_strobe();
  sample_rst_n[0] = 1'b0;
  sample_wait(4);
  sample_reset_release();
  release_cycle = master_cycle;
  wait_status(0, StatusFifoOpen, 1'b1, 100, "FIFO reopens");
  reopen_cycles = int'(open_cycle - release_cycle);
  $display("send_reset: the FIFO reopens %0d core cycles after the release", reopen_cycles);

  // SEND around the reopening, down to its first open cycle
  for (int delay = reopen_cycles - 10; delay <= reopen_cycles + 2; delay++) begin
    after_strobe();
    sample_rst_n[0] = 1'b0;
    sample_wait(4);
    sample_reset_release();
    core_wait(0, delay > 0 ? delay : 0);
    send_write();
    expect_one_send(Period, 1'b1, $sformatf("SEND %0d core cycles after the release", delay));
  end

  foreach (send_ages[k]) begin
    if (send_ages[k] == 0) first_open++;
    if (send_ages[k] < 0 && !send_in_reset[k]) last_closed++;
    if (send_ages[k] >= 0 && send_in_reset[k]) unseen_reset++;
  end
  $display("send_reset: %0d SENDs in the first open cycle, %0d while closed after the release, %0d before the core saw the reset",
           first_open, last_closed, unseen_reset);
  if (first_open == 0) fail("no SEND reached the sample input in the FIFO's first open cycle");
  if (last_closed == 0) fail("no SEND reached the sample input just before the FIFO reopened");
  if (unseen_reset == 0) fail("no SEND reached the sample input before the core saw the reset");
  stop_samples();
endtask

// Strobes of the timer monitor from first on: each is high for one
// sample-clock cycle, except the one at index sync (-1 for none)
task automatic expect_widths(int first, int sync, string what);
  sample_wait(3);
  for (int k = first; k < timer_widths.size(); k++) begin
    int unsigned due = k - first == sync ? 2 : 1;
    if (timer_widths[k] != due)
      fail($sformatf(
           "%s: epoch %0d high for %0d sample-clock cycles, expected %0d",
           what,
           k - first + 1,
           timer_widths[k],
           due
           ));
  end
endtask

task automatic test_send_core_reset();
  // 12 sample-clock cycles at the rated core clock
  localparam int ResetCycles = 96;
  localparam int unsigned SlowHalf = 5000;
  localparam int unsigned FastHalf = 833;
  int unsigned periods[4] = '{670, 600, 1789, 3000};
  int unsigned counts [4] = '{239, 440, 1300, 760};
  int strobes, high, first;
  logic  [31:0] status;
  string        what;

  watchdog_limit = 200_000;
  reset_all(2'b01);
  timer_watch_start();
  start_samples(100);

  // The core clock runs slowly except around each core reset, since the
  // timer counts in the sample domain
  foreach (periods[k]) begin
    what = $sformatf("period %0d, core reset at count %0d", periods[k], counts[k]);

    // core reset with a send pending
    core_half_ps[0] = SlowHalf;
    timer_restart(periods[k]);
    sample_wait(4);
    send_write();
    reg_read(0, RegStatus, status);
    if (!status[StatusSendPending])
      fail($sformatf("%s: SYNC_SEND_PENDING 0 after the SEND, expected 1", what));
    wait (timer_count == counts[k] - 40);
    core_half_ps[0] = FastHalf;
    timer_core_reset(counts[k], strobes, high, ResetCycles);
    core_half_ps[0] = SlowHalf;
    sample_wait(periods[k]);
    if (timer_strobes != strobes || timer_high != high)
      fail($sformatf(
           "%s: %0d epoch strobes and %0d high edges after the core reset, expected none",
           what,
           timer_strobes - strobes,
           timer_high - high
           ));
    reg_read(0, RegStatus, status);
    if (status[StatusSendPending] || status[StatusTimerRunning])
      fail($sformatf(
           "%s: SYNC_SEND_PENDING %0b and TIMER_RUNNING %0b after the core reset, expected 0 and 0",
           what,
           status[StatusSendPending],
           status[StatusTimerRunning]
           ));

    // restart without a SEND
    first = timer_strobes;
    timer_restart(periods[k]);
    expect_widths(first, -1, {what, ", restart without SEND"});

    // a new SEND after the restart
    send_write();
    expect_one_send(periods[k], 1'b0, {what, ", SEND after the restart"});
    expect_widths(first + 3, 0, {what, ", SEND after the restart"});

    reg_write(0, RegEpochCtrl, 32'h0);
    wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  end

  // SEND in the first cycle after the core reset, while the FIFO is closed
  what = "SEND before the FIFO reopened";
  timer_restart(900);
  wait (timer_count == 560);
  core_half_ps[0] = FastHalf;
  timer_core_reset(600, strobes, high, ResetCycles, 1'b1);
  core_half_ps[0] = SlowHalf;
  wait_status(0, StatusFifoOpen, 1'b1, 100, "FIFO after the core reset");
  reg_read(0, RegStatus, status);
  if (!status[StatusSendPending] || status[StatusTimerRunning])
    fail($sformatf(
         "%s: SYNC_SEND_PENDING %0b and TIMER_RUNNING %0b with the FIFO open again, expected 1 and 0",
         what,
         status[StatusSendPending],
         status[StatusTimerRunning]
         ));
  first = timer_strobes;
  timer_restart(900);
  expect_widths(first, 0, what);
  reg_read(0, RegStatus, status);
  if (status[StatusSendPending])
    fail($sformatf("%s: SYNC_SEND_PENDING 1 after the sync epoch, expected 0", what));

  reg_write(0, RegEpochCtrl, 32'h0);
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  stop_samples();
  timer_watch = 1'b0;
  if (timer_unknown != 0) fail($sformatf("epoch_o was X on %0d sample edges", timer_unknown));
endtask
