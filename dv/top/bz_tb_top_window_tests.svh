// Directed tests of the tracking windows, included in tb_top

// Chips per sample times 2^40 for 1.023 Mchip/s at 75 Msps
localparam longint CodeRateL1 = longint'(1099511627776.0 * 1.023 / 75.0);

task automatic chan_write(int channel, logic [31:0] register, logic [31:0] value);
  reg_write(0, chan_addr(channel, register), value);
endtask

task automatic chan_read(int channel, logic [31:0] register, output logic [31:0] value);
  reg_read(0, chan_addr(channel, register), value);
endtask

// A tracking setup with both components from the code RAM
task automatic program_channel(int channel);
  chan_write(channel, ChanCode, 32'd1023);
  chan_write(channel, ChanRamBase, {3'd0, 13'd4096, 3'd0, 13'd0});
  chan_write(channel, ChanDataLfsrTaps, '0);
  chan_write(channel, ChanDataLfsrInit, '0);
  chan_write(channel, ChanPilotLfsrTaps, '0);
  chan_write(channel, ChanPilotLfsrInit, '0);
  chan_write(channel, ChanLfsrStages, '0);
  chan_write(channel, ChanDataSubcarrier, '0);
  chan_write(channel, ChanPilotSubcarrier, 32'hFFFF_0000);
  chan_write(channel, ChanSpacing, {9'd0, 7'd32, 1'b0, 7'd16, 1'b0, 7'd16});
  chan_write(channel, ChanCarrierRate, 32'($urandom_range(200_000, 0)) - 32'd100_000);
  chan_write(channel, ChanCodeRateLo, CodeRateL1[31:0]);
  chan_write(channel, ChanCodeRateHi, {24'd0, CodeRateL1[39:32]});
  chan_write(channel, ChanCarrierPhase, $urandom);
  chan_write(channel, ChanCodeChip, 32'($urandom_range(1022)));
  chan_write(channel, ChanCodeFraction, $urandom);
  chan_write(channel, ChanIntegration, {8'd0, 8'd0, 8'd1, 8'd1});
  chan_write(channel, ChanSync, '0);
endtask

task automatic round_block(output logic [31:0] block);
  reg_read(0, RegRoundBlockLo, block);
endtask

// TARGET_BLOCK, then COMMAND; the COMMAND write's PSLVERR is returned
task automatic command(int channel, int opcode, logic [31:0] target, output logic slverr);
  chan_write(channel, ChanTargetBlock, target);
  apb_write(0, chan_addr(channel, ChanCommand), 32'(opcode), 4'hF, slverr);
endtask

task automatic command_ahead(int channel, int opcode, int margin);
  logic [31:0] block;
  logic        slverr;
  round_block(block);
  command(channel, opcode, block + margin, slverr);
  if (slverr) fail($sformatf("channel %0d: COMMAND %0d gave PSLVERR", channel, opcode));
endtask

function automatic bit status_active(logic [31:0] status);
  return status[0];
endfunction

function automatic bit status_pending(logic [31:0] status);
  return status[1];
endfunction

// Poll STATUS until ACTIVE and PENDING take the given values
task automatic wait_chan(int channel, bit active, bit pending, int limit, string what,
                         output logic [31:0] status);
  for (int tries = 0; tries < limit; tries++) begin
    chan_read(channel, ChanStatus, status);
    if (status_active(status) === active && status_pending(status) === pending) return;
    core_wait(0, 100);
  end
  fail($sformatf("channel %0d: %s: STATUS=0x%08h after %0d reads", channel, what, status, limit));
endtask

task automatic expect_chan_status(int channel, bit active, bit pending, int result,
                                  int generation, string what);
  logic [31:0] status;
  chan_read(channel, ChanStatus, status);
  check_eq($sformatf("channel %0d STATUS %s", channel, what), status,
           {20'd0, 4'(generation), 1'b0, 3'(result), 2'b00, pending, active});
endtask

// Samples at 90 percent of the sample clock and a few rounds run
task automatic bring_up();
  logic [31:0] rounds;
  int tries = 0;
  reset_all(2'b01);
  start_samples(90);
  do begin
    core_wait(0, 200);
    reg_read(0, RegRounds, rounds);
    tries++;
  end while (rounds < 4 && tries < 100);
  if (rounds < 4) fail($sformatf("only %0d rounds ran after the samples started", rounds));
endtask

// Fails unless the pending command is still pending, so that the checks made
// while it was pending were real
task automatic still_pending(int channel, string what);
  logic [31:0] status;
  chan_read(channel, ChanStatus, status);
  if (!status_pending(status))
    fail($sformatf("channel %0d: the command was no longer pending after %s (STATUS=0x%08h)",
                   channel, what, status));
endtask

task automatic test_shadow_lock();
  int          channel = $urandom_range(NumChannels - 1);
  int          other = (channel + $urandom_range(NumChannels - 1, 1)) % NumChannels;
  logic [31:0] stored[int];
  logic [31:0] data, status;
  logic        slverr;

  watchdog_limit = 3_000_000;
  bring_up();
  program_channel(channel);
  foreach (chan_table[k]) begin
    if (chan_table[k].access != AccessRw) continue;
    chan_read(channel, chan_table[k].offset, data);
    stored[k] = data;
  end

  // the first refused write follows the COMMAND directly
  command_ahead(channel, OpStart, 40);
  chan_read(channel, ChanTargetBlock, data);
  stored[find_chan_reg(ChanTargetBlock)] = data;
  foreach (chan_table[k]) begin
    logic [31:0] value = $urandom;
    logic [ 3:0] strb;
    if (chan_table[k].access != AccessRw) continue;
    expect_write_error(0, chan_addr(channel, chan_table[k].offset), value, 4'hF, $sformatf(
                       "channel %0d %s while PENDING", channel, chan_table[k].name));
    do strb = 4'($urandom); while (strb == 4'hF || strb == 4'h0);
    expect_write_error(0, chan_addr(channel, chan_table[k].offset), ~value, strb, $sformatf(
                       "channel %0d %s while PENDING, strobes %04b", channel, chan_table[k].name,
                       strb));
    expect_write_error(0, chan_addr(channel, chan_table[k].offset), value, 4'h0, $sformatf(
                       "channel %0d %s while PENDING, no strobes", channel, chan_table[k].name));
  end
  still_pending(channel, "the refused writes");
  foreach (stored[k])
    expect_reg(0, chan_addr(channel, chan_table[k].offset), stored[k], $sformatf(
               "channel %0d %s after refused writes", channel, chan_table[k].name));

  // the lock belongs to the pending channel only
  chan_write(other, ChanCarrierPhase, 32'h1357_9BDF);
  expect_reg(0, chan_addr(other, ChanCarrierPhase), 32'h1357_9BDF, $sformatf(
             "channel %0d CARRIER_PHASE while channel %0d is pending", other, channel));
  still_pending(channel, "the writes to another channel");

  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  expect_chan_status(channel, 1'b1, 1'b0, ResultApplied, 1, "after START");

  // writable again once nothing is pending, even while active
  chan_write(channel, ChanCarrierRate, 32'h0000_1234);
  expect_reg(0, chan_addr(channel, ChanCarrierRate), 32'h0000_1234, $sformatf(
             "channel %0d CARRIER_RATE after the START applied", channel));

  command_ahead(channel, OpStop, 4);
  wait_chan(channel, 1'b0, 1'b0, 400, "STOP applied", status);
  apb_write(0, chan_addr(channel, ChanSync), 32'h0100_0005, 4'hF, slverr);
  if (slverr) fail("SYNC write after the STOP gave PSLVERR");
  stop_samples();
endtask

function automatic int find_chan_reg(logic [31:0] register);
  foreach (chan_table[k]) if (chan_table[k].offset == register) return k;
  return -1;
endfunction

task automatic test_cmd_busy();
  int          channel = $urandom_range(NumChannels - 1);
  logic [31:0] status, irq_status, target;
  logic        slverr;

  watchdog_limit = 3_000_000;
  bring_up();
  program_channel(channel);
  round_block(target);
  target += 40;
  command(channel, OpStart, target, slverr);
  if (slverr) fail("START gave PSLVERR");
  reg_write(0, RegIrqStatus, IrqAll);

  // every opcode while the START is pending is busy and keeps the START
  for (int opcode = OpStart; opcode <= OpSync; opcode++) begin
    apb_write(0, chan_addr(channel, ChanCommand), {18'd0, 6'($urandom), 5'd0, 3'(opcode)}, 4'hF,
              slverr);
    if (slverr) fail($sformatf("COMMAND %0d while pending gave PSLVERR", opcode));
    expect_chan_status(channel, 1'b0, 1'b1, ResultBusy, 0, $sformatf(
                       "after COMMAND %0d while pending", opcode));
    reg_read(0, RegIrqStatus, irq_status);
    if (!irq_status[IrqCmdRejected])
      fail($sformatf("IRQ_STATUS.CMD_REJECTED clear after a busy COMMAND %0d (0x%03h)", opcode,
                     irq_status));
    reg_write(0, RegIrqStatus, 32'h1 << IrqCmdRejected);
  end
  expect_reg(0, chan_addr(channel, ChanTargetBlock), target, "TARGET_BLOCK after busy commands");

  // opcodes 0, 6 and 7 are ignored: no PSLVERR, no result, no interrupt
  for (int opcode = 0; opcode < 8; opcode++) begin
    if (opcode >= OpStart && opcode <= OpSync) continue;
    apb_write(0, chan_addr(channel, ChanCommand), 32'(opcode), 4'hF, slverr);
    if (slverr) fail($sformatf("COMMAND with opcode %0d gave PSLVERR", opcode));
    expect_chan_status(channel, 1'b0, 1'b1, ResultBusy, 0, $sformatf(
                       "after ignored opcode %0d", opcode));
  end
  core_wait(0, 4);
  reg_read(0, RegIrqStatus, irq_status);
  if (irq_status[IrqCmdRejected])
    fail($sformatf("IRQ_STATUS.CMD_REJECTED set by an ignored opcode (0x%03h)", irq_status));
  still_pending(channel, "the busy commands");

  // the START applies as written
  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  expect_chan_status(channel, 1'b1, 1'b0, ResultApplied, 1, "after the START applied");

  // a STOP is taken, the COMMAND right after it is busy, the STOP still applies
  command_ahead(channel, OpStop, 6);
  expect_chan_status(channel, 1'b1, 1'b1, ResultApplied, 1, "with the STOP pending");
  apb_write(0, chan_addr(channel, ChanCommand), 32'(OpSettings), 4'hF, slverr);
  if (slverr) fail("SETTINGS while the STOP is pending gave PSLVERR");
  expect_chan_status(channel, 1'b1, 1'b1, ResultBusy, 1, "after SETTINGS with the STOP pending");
  wait_chan(channel, 1'b0, 1'b0, 400, "STOP applied", status);
  expect_chan_status(channel, 1'b0, 1'b0, ResultApplied, 1, "after the STOP applied");

  // an ignored opcode on an idle channel leaves it idle
  apb_write(0, chan_addr(channel, ChanCommand), 32'h7, 4'hF, slverr);
  if (slverr) fail("opcode 7 on an idle channel gave PSLVERR");
  expect_chan_status(channel, 1'b0, 1'b0, ResultApplied, 1, "after opcode 7 on an idle channel");
  stop_samples();
endtask

// Code RAM writes refused with PSLVERR never reach the RAM
task automatic expect_code_refused(int channel, string what);
  int word = $urandom_range(CodeRamWords - 1);
  code_writes.delete();
  expect_write_error(0, code_addr(channel, word), $urandom, 4'hF, $sformatf(
                     "channel %0d code RAM %s", channel, what));
  if (code_writes.size() != 0)
    fail($sformatf("channel %0d: refused code RAM write (%s) reached the RAM", channel, what));
  code_writes.delete();
endtask

task automatic expect_code_taken(int channel, string what);
  int          word = $urandom_range(CodeRamWords - 1);
  logic [31:0] value = $urandom;
  logic        slverr;
  code_writes.delete();
  apb_write(0, code_addr(channel, word), value, 4'hF, slverr);
  if (slverr) fail($sformatf("channel %0d code RAM %s: PSLVERR", channel, what));
  expect_taken(code_writes, channel, word, value, $sformatf("code RAM (%s)", what));
endtask

task automatic test_code_lock();
  int          channel = $urandom_range(NumChannels - 1);
  int          other = (channel + $urandom_range(NumChannels - 1, 1)) % NumChannels;
  logic [31:0] status;

  watchdog_limit = 3_000_000;
  bring_up();
  for (int k = 0; k < 4; k++) expect_code_taken(channel, "inactive, nothing pending");
  program_channel(channel);
  program_channel(other);

  // a pending START locks the code RAM, another pending command does not
  command_ahead(channel, OpStart, 40);
  command_ahead(other, OpSettings, 40);
  for (int k = 0; k < 4; k++) expect_code_refused(channel, "with a START pending");
  for (int k = 0; k < 4; k++) expect_code_taken(other, "inactive with SETTINGS pending");
  still_pending(channel, "the code RAM writes");
  still_pending(other, "the code RAM writes");

  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  for (int k = 0; k < 4; k++) expect_code_refused(channel, "while active");

  // still active with the STOP pending, free once it applied
  command_ahead(channel, OpStop, 8);
  expect_code_refused(channel, "while active with a STOP pending");
  still_pending(channel, "the write with the STOP pending");
  wait_chan(channel, 1'b0, 1'b0, 400, "STOP applied", status);
  for (int k = 0; k < 4; k++) expect_code_taken(channel, "after the STOP");
  wait_chan(other, 1'b0, 1'b0, 400, "SETTINGS resolved", status);
  stop_samples();
endtask

task automatic expect_pattern_refused(int channel, string what);
  int word = $urandom_range(PatternWords - 1);
  pattern_writes.delete();
  expect_write_error(0, pattern_addr(channel, word), $urandom, 4'hF, $sformatf(
                     "channel %0d pattern %s", channel, what));
  if (pattern_writes.size() != 0)
    fail($sformatf("channel %0d: refused pattern write (%s) reached the store", channel, what));
  pattern_writes.delete();
endtask

task automatic expect_pattern_taken(int channel, int word, string what);
  logic [31:0] value = $urandom;
  logic        slverr;
  pattern_writes.delete();
  apb_write(0, pattern_addr(channel, word), value, 4'hF, slverr);
  if (slverr) fail($sformatf("channel %0d pattern word %0d %s: PSLVERR", channel, word, what));
  expect_taken(pattern_writes, channel, word, value, $sformatf("pattern (%s)", what));
endtask

task automatic test_pattern_lock();
  int          channel = $urandom_range(NumChannels - 1);
  logic [31:0] status;

  watchdog_limit = 3_000_000;
  bring_up();
  for (int w = 0; w < PatternWords; w++) expect_pattern_taken(channel, w, "inactive");
  program_channel(channel);

  // refused only while active, so a pending START does not lock it
  command_ahead(channel, OpStart, 40);
  for (int w = 0; w < PatternWords; w++) expect_pattern_taken(channel, w, "with a START pending");
  still_pending(channel, "the pattern writes");

  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  for (int w = 0; w < 2 * PatternWords; w++) expect_pattern_refused(channel, "while active");

  command_ahead(channel, OpStop, 8);
  expect_pattern_refused(channel, "while active with a STOP pending");
  still_pending(channel, "the write with the STOP pending");
  // the hold ends at most 81 + 8 * 3 cycles after ACTIVE first reads 0
  wait_chan(channel, 1'b0, 1'b0, 400, "STOP applied", status);
  core_wait(0, 106);
  for (int w = 0; w < PatternWords; w++) expect_pattern_taken(channel, w, "after the STOP");
  stop_samples();
endtask

// Every window access ends within the limit while every slice correlates,
// the shadow loader runs and the first writes to channels zero their blocks
task automatic test_window_time();
  localparam int Idle = 4;
  logic [31:0] status, data, cycles_max;
  logic        slverr;
  int          idle_channels[$];
  bit          idle[NumChannels];
  bit          fresh[NumChannels];

  watchdog_limit = 8_000_000;
  bring_up();
  for (int c = 0; c < NumChannels; c++) fresh[c] = 1'b1;

  // every channel but a few idle ones starts, back to back
  while (idle_channels.size() < Idle) begin
    int c = $urandom_range(NumChannels - 1);
    if (!idle[c]) idle_channels.push_back(c);
    idle[c] = 1'b1;
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (idle[c]) continue;
    for (int w = 0; w < 40; w++) reg_write(0, code_addr(c, w), $urandom);
    program_channel(c);
    fresh[c] = 1'b0;
    command_ahead(c, OpStart, 4 + c / 4);
  end
  for (int c = 0; c < NumChannels; c++) begin
    if (idle[c]) continue;
    wait_chan(c, 1'b1, 1'b0, 400, "START applied", status);
  end
  $display("window_time: %0d channels active", NumChannels - Idle);

  // random accesses to every window
  for (int op = 0; op < 4000; op++) begin
    int c = $urandom_range(NumChannels - 1);
    int idle = idle_channels[$urandom_range(idle_channels.size() - 1)];
    int k = $urandom_range(chan_table.size() - 1);
    case ($urandom_range(9))
      0, 1: apb_read(0, chan_addr(c, chan_table[k].offset), data, slverr);
      2: begin
        // a SETTINGS makes the loader read the channel's shadows
        chan_read(c, ChanStatus, status);
        if (!status_pending(status)) command_ahead(c, OpSettings, $urandom_range(3, 1));
        apb_read(0, chan_addr($urandom_range(NumChannels - 1), ChanCarrierRate), data, slverr);
      end
      3: begin
        // partial writes read the stored word first
        chan_read(idle, ChanStatus, status);
        if (!status_pending(status)) begin
          apb_write(0, chan_addr(idle, ChanCarrierPhase), $urandom, 4'b0110, slverr);
          if (slverr) fail("partial write to an idle channel gave PSLVERR");
          fresh[idle] = 1'b0;
        end
      end
      4: begin
        apb_write(0, code_addr(idle, $urandom_range(CodeRamWords - 1)), $urandom, 4'hF, slverr);
        if (slverr) fail($sformatf("code RAM write to idle channel %0d gave PSLVERR", idle));
      end
      5: begin
        apb_write(0, pattern_addr(idle, $urandom_range(PatternWords - 1)), $urandom, 4'hF, slverr);
        if (slverr) fail($sformatf("pattern write to idle channel %0d gave PSLVERR", idle));
      end
      6: apb_write(0, code_addr(c, $urandom_range(CodeRamWords - 1)), $urandom, 4'hF, slverr);
      7: apb_read(0, chan_addr(c, ChanStatus), data, slverr);
      8: begin
        // the first write to a channel zeroes its block
        int first = -1;
        foreach (fresh[f]) if (fresh[f] && first < 0) first = f;
        if (first >= 0) begin
          apb_write(0, chan_addr(first, ChanSync), 32'h0001_0002, 4'b0001, slverr);
          if (slverr) fail($sformatf("first write to channel %0d gave PSLVERR", first));
          expect_reg(0, chan_addr(first, ChanSync), 32'h0000_0002, $sformatf(
                     "channel %0d SYNC after its first write", first));
          expect_reg(0, chan_addr(first, ChanCode), '0, $sformatf(
                     "channel %0d CODE after the first write to SYNC", first));
          fresh[first] = 1'b0;
        end
      end
      default: apb_read(0, pattern_addr(c, $urandom_range(PatternWords - 1)), data, slverr);
    endcase
  end

  reg_read(0, RegRoundCyclesMax, cycles_max);
  $display("window_time: longest round %0d cycles", cycles_max);
  if (cycles_max > 420 || cycles_max == 0)
    fail($sformatf("ROUND_CYCLES_MAX=%0d with %0d channels active, expected 1 to 420", cycles_max,
                   NumChannels - Idle));
  $display("window_time: longest PREADY low in a window access: %0d cycles (%s 0x%05h), limit %0d",
           u_apb.window_waited_max, u_apb.window_waited_max_write ? "write" : "read",
           u_apb.window_waited_max_addr, u_apb.window_limit);
  $display("window_time: longest PREADY low in a window read: %0d cycles",
           u_apb.window_read_waited_max);
  if (u_apb.window_waited_max < 2) fail("no window access ever waited, the load is not there");
  stop_samples();
endtask

task automatic test_wo_reads();
  int          channel = $urandom_range(NumChannels - 1);
  logic [31:0] status, data;
  logic        slverr;

  watchdog_limit = 3_000_000;
  bring_up();
  for (int w = 0; w < CodeRamWords; w++) reg_write(0, code_addr(channel, w), 32'hFFFF_FFFF);
  for (int w = 0; w < CodeRamWords; w++)
    expect_reg(0, code_addr(channel, w), '0, $sformatf("channel %0d code RAM word %0d", channel,
                                                        w));

  // COMMAND reads 0 while pending, while active and when idle
  program_channel(channel);
  command_ahead(channel, OpStart, 20);
  expect_reg(0, chan_addr(channel, ChanCommand), '0, "COMMAND with the START pending");
  wait_chan(channel, 1'b1, 1'b0, 400, "START applied", status);
  apb_write(0, chan_addr(channel, ChanCommand), {18'd0, 6'd33, 5'd0, 3'(OpRates)}, 4'hF, slverr);
  expect_reg(0, chan_addr(channel, ChanCommand), '0, "COMMAND with RATES pending");
  for (int c = 0; c < NumChannels; c++) begin
    expect_reg(0, chan_addr(c, ChanCommand), '0, $sformatf("channel %0d COMMAND", c));
    expect_reg(0, code_addr(c, $urandom_range(CodeRamWords - 1)), '0, $sformatf(
               "channel %0d code RAM", c));
  end
  stop_samples();
endtask
