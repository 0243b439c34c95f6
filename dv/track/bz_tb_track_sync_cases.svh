// Synchronizer cases at the top: byte strobes, a late command, a host SYNC
// over a pending command, a new secondary length, both record rings and a
// time sync

localparam logic [31:0] RegSyncCtrl = 'h110;
localparam logic [31:0] RegSyncValueLo = 'h114;
localparam logic [31:0] RegSyncValueHi = 'h118;
localparam logic [31:0] RegIndexOffsetLo = 'h128;
localparam logic [31:0] RegIndexOffsetHi = 'h12C;
localparam logic [31:0] RegSyncIndexLo = 'h130;
localparam logic [31:0] RegSyncIndexHi = 'h134;
localparam logic [31:0] RegPrevOffsetLo = 'h138;
localparam logic [31:0] RegPrevOffsetHi = 'h13C;
localparam logic [31:0] RegDumpChanEnLo = 'h700;
localparam logic [31:0] RegDumpChanEnHi = 'h704;
localparam logic [31:0] Ring0Base = 'h720;
localparam int IrqSyncDone = 3;
localparam int StatusSyncArmed = 2;
localparam longint unsigned DumpRingAddress = 64'h0000_0001_0000_0000;
localparam int DumpBytes = 96;

// Byte strobes

// A sync register write with byte strobes, given to the model with the same
// strobes
task automatic sync_write_strobed(logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                                  string what);
  logic [31:0] unused;
  logic        slverr;
  int          model_error;
  u_apb.access(1'b1, addr, data, strb, unused, slverr);
  model_error = bz_sm_write(sync_model, addr, data, int'(strb));
  if (slverr !== 1'(model_error))
    fail($sformatf("%s: write 0x%05h = 0x%08h strobes %04b, PSLVERR %0d, model %0d", what, addr,
                   data, strb, slverr, model_error));
  sync_check_read(addr, what);
endtask

// Each byte lane alone, the range checks on the value after the strobes,
// strobe-less writes to read-only and unmapped addresses, and random writes,
// every one read back against the model
task automatic test_sync_strobes();
  int channels[$] = '{0, 23, 47};
  logic [31:0] data;
  logic slverr;

  boot();
  sync_begin();
  foreach (channels[k]) begin
    int channel = channels[k];
    logic [31:0] ctrl = sync_addr(channel, SyncWordCtrl);
    logic [31:0] align = sync_addr(channel, SyncWordAlign);
    logic [31:0] bits = sync_addr(channel, SyncWordBit);
    string where = $sformatf("ch%0d", channel);

    // Lanes one at a time, then the complement under two partial writes
    for (int lane = 0; lane < 4; lane++)
      sync_write_strobed(ctrl, 32'hFFFF_FFFF, 4'(1 << lane), {where, " SYNC_CHAN_CTRL lane"});
    sync_write_strobed(ctrl, 32'h0000_0000, 4'b0000, {where, " SYNC_CHAN_CTRL no lane"});
    sync_write_strobed(ctrl, 32'h0A05_2A11, 4'b0101, {where, " SYNC_CHAN_CTRL lanes 0 and 2"});
    sync_write_strobed(ctrl, 32'h0A05_2A11, 4'b1010, {where, " SYNC_CHAN_CTRL lanes 1 and 3"});

    // SYMBOL_PERIODS sits in lane 1, so lane 0 alone keeps it
    sync_write_strobed(align, 32'h0000_1455, 4'hF, {where, " SYNC_ALIGN 20 periods"});
    sync_write_strobed(align, 32'h0000_0003, 4'b0001, {where, " SYNC_ALIGN lane 0"});
    sync_write_strobed(align, 32'h0000_0003, 4'b0010, {where, " SYNC_ALIGN lane 1 with 0"});
    sync_write_strobed(align, 32'h0000_1500, 4'b0010, {where, " SYNC_ALIGN lane 1 with 21"});
    sync_write_strobed(align, 32'hFFFF_0700, 4'b1110, {where, " SYNC_ALIGN lanes 1 to 3"});
    sync_write_strobed(align, 32'h0000_0000, 4'b1100, {where, " SYNC_ALIGN reserved lanes"});

    // BIT_PERIODS in lane 0, BIT_COUNT in lane 1, BIT_FACTOR in lane 2
    sync_write_strobed(bits, 32'h0000_0001, 4'b0001, {where, " BIT_SYNC periods 1"});
    sync_write_strobed(bits, 32'h0000_0015, 4'b0001, {where, " BIT_SYNC periods 21"});
    sync_write_strobed(bits, 32'h0000_0002, 4'b0001, {where, " BIT_SYNC periods 2"});
    sync_write_strobed(bits, 32'h0000_0014, 4'b0010, {where, " BIT_SYNC count 0"});
    sync_write_strobed(bits, 32'h0000_FF00, 4'b0010, {where, " BIT_SYNC count 255"});
    sync_write_strobed(bits, 32'h0000_0000, 4'b0100, {where, " BIT_SYNC factor 0"});
    sync_write_strobed(bits, 32'hFFFF_FFFF, 4'b1000, {where, " BIT_SYNC reserved lane"});
    sync_write_strobed(bits, 32'h0000_0000, 4'b0000, {where, " BIT_SYNC no lane"});

    // Read-only and unmapped words refuse a write without lanes too
    for (int word = SyncWordStatus; word < 8; word++)
      sync_write_strobed(sync_addr(channel, word), 32'hFFFF_FFFF, 4'b0000,
                         $sformatf("%s word %0d no lane", where, word));
  end
  sync_write_strobed(RegSyncedLo, 32'h1, 4'b0000, "SYNCED_LO no lane");
  sync_write_strobed(RegSyncError, 32'h1, 4'b0001, "SYNC_ERROR lane 0");
  sync_write_strobed(sync_addr(NumChannels, 0), 32'h1, 4'b0000, "block past the last channel");

  // Random data and lanes on the writable words
  for (int n = 0; n < 300; n++) begin
    int channel = channels[$urandom % channels.size()];
    int word = int'($urandom % 3);
    logic [31:0] value = $urandom;
    // Half of the SYNC_ALIGN and BIT_SYNC writes carry a value in range
    if ($urandom % 2 == 0) begin
      if (word == SyncWordAlign) value[12:8] = 5'(1 + $urandom % 20);
      if (word == SyncWordBit) begin
        value[4:0] = 5'(2 + $urandom % 19);
        value[15:8] = 8'(1 + $urandom % 255);
      end
    end
    sync_write_strobed(sync_addr(channel, word), value, 4'($urandom), $sformatf("random %0d", n));
  end

  host_read(RegIrqStatus, data, slverr);
  check_eq("IRQ_STATUS SYNC_LOST", data[IrqSyncLost], 1'b0);
endtask

// Late command

// Put a sync command for `behind` blocks before the current round on the
// synchronizer's port, right after the channel's record of that round has
// left the inject stage, and hand the model the same command. The bench owns
// the port for one cycle. Assertions are switched off around it, since the
// synchronizer's own check of its command latency fires on a command that no
// dump caused, and Verilator switches off every assertion whatever scope is
// named.
task automatic sync_force_late(int channel, int behind);
  bz_sync_cmd_t command;
  longint block = -1;

  while (block < 0) begin
    @(posedge core_clk);
    for (int s = 0; s < NumSlices; s++)
      if (psum_valid[s] && int'(psum[s].channel) == channel) block = longint'(psum[s].block);
  end
  while (fed_block < block) @(posedge core_clk);
  repeat (2) @(posedge core_clk);

  command = '0;
  command.channel = ChanBits'(channel);
  command.generation = expected_generation[channel];
  command.target_block = TargetBits'(block - behind);
  command.op = SYNC_OP_SYNC;
  command.sync_set.pilot_polarity = 1'b1;
  command.sync_set.data_polarity = 1'b1;
  $display("ch%0d: bench puts %s on the synchronizer's port after its record of block %0d",
           channel, sync_cmd_text(command), block);
  sync_exp_cmd_q[channel].push_back(command);
  bz_tm_sync_cmd(model, channel, int'(command.generation), command.target_block, 0, 0, 1, 0, 1);

  // +sync_late_assertions leaves them on, to see which ones fire
  if (!$test$plusargs("sync_late_assertions")) $assertoff(0, u_dut.u_sync_inject);
  @(negedge core_clk);
  force u_dut.u_sync.cmd_o = command;
  force u_dut.u_sync.cmd_valid_o = 1'b1;
  sync_cmd_forced = 1'b1;
  @(negedge core_clk);
  release u_dut.u_sync.cmd_valid_o;
  release u_dut.u_sync.cmd_o;
  sync_cmd_forced = 1'b0;
  wait_rounds(2);
  if (!$test$plusargs("sync_late_assertions")) $asserton(0, u_dut.u_sync_inject);
endtask

// A command whose block has passed is dropped and sets SYNC_LATE, which
// stays set, while the channel's records go on as if it had never come.
// The channel tracks noise, so that nothing else reaches the port.
task automatic test_sync_late();
  int channels[$] = '{13};
  int channel = 13;
  longint now;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(channel, KindE1, 45.0, 300.0, 20.0);
  sync_set_power(channel, -100.0);
  sync_boot(channels);
  sync_settings(channel, SmModePilot, 1'b1, 0, 2, 1, 4);
  read_round_block(now);
  sync_start(channel, 1'b1, now + 10);
  wait_settled(channel);
  wait_rounds(24);
  sync_check_read(RegSyncError, "SYNC_ERROR before the late command");

  sync_force_late(channel, 3);
  wait_rounds(8);
  check_eq("late commands in the model", bz_tm_events(model, TmEvSyncLate), 1);
  if (bz_tm_events(model, TmEvSyncLate) != 0) bz_sm_late(sync_model);
  check_eq("late pulses of the inject stage", sync_late_pulses, 1);
  sync_check_read(RegSyncError, "SYNC_ERROR after the late command");

  // Sticky: a second late command, then a while with none
  sync_force_late(channel, 1);
  wait_rounds(40);
  check_eq("late commands in the model, second", bz_tm_events(model, TmEvSyncLate), 2);
  check_eq("late pulses of the inject stage, second", sync_late_pulses, 2);
  sync_check_read(RegSyncError, "SYNC_ERROR later");
  check_eq("sync commands of the synchronizer", sync_cmds_made[channel].size(), 0);

  sync_late_expected = 2;
  sync_finish(channels, "late", 8);
endtask

// Host SYNC against a pending command

// The channel's sync registers against the model between two of its dumps:
// just after the design has taken one, which the model has already had
task automatic sync_check_quiet(int channel, string what);
  longint fed;
  do @(posedge core_clk); while (!(dump_valid && int'(dump.channel) == channel));
  fed = fed_block;
  while (fed_block < fed + 2) @(posedge core_clk);
  for (int word = 0; word < 5; word++)
    sync_check_read(sync_addr(channel, word), $sformatf("%s ch%0d sync word %0d", what, channel,
                                                        word));
endtask

// Wait until the model has made command number `count` of the channel, at
// the round that issues it, and return it
task automatic sync_wait_command(int channel, int count, int limit, output bz_sync_cmd_t command);
  longint since = rounds_seen;
  while (sync_cmds_made[channel].size() < count && rounds_seen - since < limit)
    @(posedge core_clk);
  require(sync_cmds_made[channel].size() >= count,
          $sformatf("ch%0d command %0d within %0d rounds", channel, count, limit));
  command = (sync_cmds_made[channel].size() >= count) ? sync_cmds_made[channel][count-1] : '0;
endtask

// Host SYNC for `target` with the given set
task automatic host_sync(int channel, longint target, int pilot_index, bit pilot_polarity,
                         int data_index, bit data_polarity);
  write_channel_word(channel, WordSync, {
                     7'd0, data_polarity, 1'b0, 7'(data_index), 7'd0, pilot_polarity, 1'b0,
                     7'(pilot_index)});
  issue_command(channel, CMD_SYNC, target);
endtask

// The synchronizer issues its sync, and the host writes a SYNC for the same
// block with both polarities turned: the host's wins, the pilot comes out
// negative and the loss check drops the sync. Its unsync then meets a host
// SYNC with the signal's own set for the same block, which wins again and
// brings the channel back from LOSING to SYNCED.
task automatic test_sync_host_pending();
  int channels[$] = '{21};
  int channel = 21;
  longint now;
  bz_sync_cmd_t command;
  bit polarity;
  longint first;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(channel, KindE1, 45.0, 650.0, 70.0);
  chan_cfg[channel].pilot_length = 1;
  sync_boot(channels);
  sync_settings(channel, SmModePilot, 1'b1, 0, 2, 0, 4, 0, 1);
  read_round_block(now);
  sync_start(channel, 1'b1, now + 10);
  wait_settled(channel);

  sync_wait_command(channel, 1, 3000, command);
  polarity = command.sync_set.pilot_polarity;
  host_sync(channel, longint'(command.target_block), 0, !polarity, 0, !polarity);
  require(fed_block < longint'(command.target_block) - 1, "host SYNC ahead of the target round");
  wait_settled(channel);
  check_eq("host SYNC applied", applied_count[channel][CMD_SYNC], 1);
  sync_wait_state(channel, SmSynced, 40, "SYNCED under the host's set");
  sync_check_quiet(channel, "SYNCED under the host's set");

  // Under the turned set the wiped pilot is negative, so only the host's set
  // leads to the loss
  sync_wait_command(channel, 2, 400, command);
  check_eq("second command is an unsync", command.op, SYNC_OP_UNSYNC);
  require(bz_sm_status(sync_model, channel, SmStLost) == 1, "LOST after the turned set");
  first = sync_period_from(channel, longint'(command.target_block) * BlockSamples);
  host_sync(channel, longint'(command.target_block), int'(first % sync_truth[channel].pilot_length),
            polarity, 0, polarity);
  require(fed_block < longint'(command.target_block) - 1, "host SYNC ahead of the unsync round");
  wait_settled(channel);
  check_eq("second host SYNC applied", applied_count[channel][CMD_SYNC], 2);
  sync_wait_state(channel, SmSynced, 40, "SYNCED again through the host");
  sync_check_quiet(channel, "SYNCED again through the host");
  wait_rounds(120);

  check_eq("commands of the synchronizer", sync_cmds_made[channel].size(), 2);
  check_eq("losses", sync_model_lost, 1);
  require(sync_state(channel) == SmSynced, "still SYNCED at the end");
  sync_finish(channels, "host pending", 80);
endtask

// Secondary length

// Channel 4 syncs on the 25-chip pilot code, then SETTINGS moves it to 50
// chips (the code twice) and back, and it returns to SYNCED each time. A
// SETTINGS that keeps the length changes nothing. Channel 17 on the same
// signal is in CONFIRM when its length changes, and searches again. The
// symbol records keep counting across each change.
task automatic test_sync_length();
  int channels[$] = '{4, 17};
  longint now;
  int symbols;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(4, KindE1, 45.0, 800.0, 45.0);
  for (int k = 0; k < 25; k++) chan_cfg[4].pilot_pattern[25+k] = chan_cfg[4].pilot_pattern[k];
  chan_cfg[4].pilot_length = 1;
  sync_share_channel(17, 4);
  chan_cfg[17].data_base = (chan_cfg[4].data_base + 1024) % 8192;
  chan_cfg[17].pilot_base = (chan_cfg[4].pilot_base + 1024) % 8192;
  sync_boot(channels);
  sync_settings(4, SmModePilot, 1'b1, 0, 2, 0, 4, 0, 1);
  sync_settings(17, SmModePilot, 1'b0, 0, 2, 2, 4);
  read_round_block(now);
  foreach (channels[k]) sync_start(channels[k], 1'b1, now + 10);
  foreach (channels[k]) wait_settled(channels[k]);

  sync_wait_state(17, SmConfirm, 1500, "ch17 confirm");
  sync_set_length(17, 50);
  check_eq("ch17 state after the new length", sync_state(17), SmSearch);
  sync_check_quiet(17, "ch17 on 50 chips");

  sync_wait_state(4, SmSynced, 3000, "ch4 sync on 25 chips");
  wait_rounds(40);
  symbols = int'(bz_sm_status(sync_model, 4, 5));
  require(symbols > 0, "ch4 symbols before the new length");
  sync_set_length(4, 50);
  sync_wait_state(4, SmSynced, 24, "ch4 SYNCED again on 50 chips");
  sync_check_quiet(4, "ch4 on 50 chips");
  require(bz_sm_status(sync_model, 4, 5) >= symbols, "ch4 SYMBOLS kept");
  wait_rounds(60);
  sync_set_length(4, 50);
  check_eq("ch4 state after the same length", sync_state(4), SmSynced);
  wait_rounds(40);
  sync_set_length(4, 25);
  sync_wait_state(4, SmSynced, 24, "ch4 SYNCED again on 25 chips");
  sync_check_quiet(4, "ch4 on 25 chips");
  wait_rounds(60);

  check_eq("ch4 commands", sync_cmds_made[4].size(), 1);
  require(sync_check_targets(4, "length") == 1, "ch4 sync command on the pilot code");
  sync_finish(channels, "length", 150);
endtask

// SETTINGS with a new PILOT_SECONDARY_LENGTH, everything else as it is
task automatic sync_set_length(int channel, int length);
  longint now;
  chan_cfg[channel].pilot_sec_length = length;
  write_channel_word(channel, WordIntegration, {
                     8'(chan_cfg[channel].pilot_sec_length), 8'(chan_cfg[channel].data_sec_length),
                     3'd0, 5'(chan_cfg[channel].pilot_length), 3'd0,
                     5'(chan_cfg[channel].data_length)});
  read_round_block(now);
  issue_command(channel, CMD_SETTINGS, now + 4);
  wait_settled(channel);
  $display("ch%0d: secondary length %0d from block %0d, state %0d", channel, length, now + 4,
           sync_state(channel));
endtask

// Both rings and a time sync

// Dump record beat, from the records specification (Dump record)
function automatic bit [127:0] dump_beat(bz_dump_t record, int beat);
  bit [127:0] value = '0;
  case (beat)
    0: begin
      value[5:0] = record.channel;
      value[11:8] = record.generation;
      value[12] = record.data_end;
      value[13] = record.pilot_end;
      value[20:16] = record.data_length;
      value[28:24] = record.pilot_length;
      value[29] = record.data_wiped;
      value[30] = record.pilot_wiped;
      value[31] = record.end_coasted;
      value[39:32] = record.coasted;
      value[47:40] = record.settings_generation;
      value[127:64] = reported_index(record.end_index);
    end
    1: begin
      value[31:0] = record.period;
      value[95:64] = record.sums[TAP_NOISE].i;
      value[127:96] = record.sums[TAP_NOISE].q;
    end
    default: begin
      value[31:0] = record.sums[2*(beat-2)].i;
      value[63:32] = record.sums[2*(beat-2)].q;
      value[95:64] = record.sums[2*(beat-2)+1].i;
      value[127:96] = record.sums[2*(beat-2)+1].q;
    end
  endcase
  return value;
endfunction

task automatic ring0_write(int offset, logic [31:0] data);
  logic slverr;
  host_write(Ring0Base + 32'(offset), data, slverr);
  if (slverr)
    fail($sformatf("ring 0 write 0x%03h = 0x%08h ended with PSLVERR", Ring0Base + offset, data));
endtask

task automatic ring0_read(int offset, output logic [31:0] data);
  logic slverr;
  host_read(Ring0Base + 32'(offset), data, slverr);
  if (slverr) fail($sformatf("ring 0 read 0x%03h ended with PSLVERR", Ring0Base + offset));
endtask

// Every model dump of the enabled channels in ring 0, each channel's in order
task automatic ring0_check_all(string what);
  logic [31:0] write_pointer;
  logic [31:0] drops;
  logic [31:0] status;
  int total = 0;
  int next_made[NumChannels];
  foreach (next_made[c]) next_made[c] = 0;
  foreach (sync_ring0_dumps[c]) total += sync_ring0_dumps[c].size();
  ring0_read('h10, write_pointer);
  ring0_read('h1C, drops);
  ring0_read('h18, status);
  $display("%s: ring 0 WR_PTR %0d, DROPS %0d, STATUS 0x%0h, %0d dumps of enabled channels", what,
           write_pointer, drops, status, total);
  check_eq({what, " ring 0 DROPS"}, drops, 0);
  check_eq({what, " ring 0 STATUS"}, status, 0);
  check_eq({what, " ring 0 records"}, write_pointer, total);
  for (int slot = 0; slot < int'(write_pointer); slot++) begin
    longint unsigned address = DumpRingAddress + longint'(slot) * DumpBytes;
    logic [127:0] first = u_mem.read_beat(address);
    int channel = int'(first[5:0]);
    bz_dump_t expected;
    if ($isunknown(first) || channel >= NumChannels ||
        next_made[channel] >= sync_ring0_dumps[channel].size()) begin
      fail($sformatf("%s: ring 0 slot %0d holds 0x%032h, no dump of that channel left", what,
                     slot, first));
      continue;
    end
    expected = sync_ring0_dumps[channel][next_made[channel]];
    next_made[channel]++;
    for (int beat = 0; beat < DumpBytes / 16; beat++) begin
      logic [127:0] seen = u_mem.read_beat(address + 16 * beat);
      if (seen !== dump_beat(expected, beat))
        fail($sformatf("%s: ring 0 slot %0d beat %0d 0x%032h, expected 0x%032h (%s)", what, slot,
                       beat, seen, dump_beat(expected, beat), dump_text(expected)));
    end
  end
  if (u_mem.errors != 0) fail($sformatf("%s: %0d AXI protocol errors", what, u_mem.errors));
endtask

// Bursts of rings 0 and 2 on the AW channel, and how often one followed the other
longint sync_aw_dump = 0;
longint sync_aw_symbol = 0;
longint sync_aw_turns = 0;
int     sync_aw_last = -1;

always @(posedge core_clk) begin
  if (core_rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
    automatic longint unsigned address = 64'(axi_req.aw.addr);
    automatic int ring = -1;
    if (address >= DumpRingAddress && address < DumpRingAddress + 64'h1000_0000) ring = 0;
    if (address >= SymbolRingAddress && address < SymbolRingAddress + 64'h1000_0000) ring = 2;
    if (ring == 0) sync_aw_dump++;
    if (ring == 2) sync_aw_symbol++;
    if (ring >= 0 && sync_aw_last >= 0 && ring != sync_aw_last) sync_aw_turns++;
    if (ring >= 0) sync_aw_last = ring;
  end
end

// Two channels on one E1 signal write dump records to ring 0 and symbols to
// ring 2 together. Midway a time sync gives sample e the reported index
// SYNC_VALUE, and every record in memory carries the reported index of its
// end_index by the rule of the records specification (Reported index).
task automatic test_sync_rings();
  int channels[$] = '{8, 30};
  longint now;
  logic [31:0] data;
  logic [31:0] high;
  logic slverr;
  longint unsigned sync_value = 64'h0123_4567_0000_0000 + 64'($urandom);
  int symbols_before;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(8, KindE1, 45.0, -450.0, 110.0);
  sync_share_channel(30, 8);
  chan_cfg[30].data_base = (chan_cfg[8].data_base + 1024) % 8192;
  chan_cfg[30].pilot_base = (chan_cfg[8].pilot_base + 1024) % 8192;
  sync_boot(channels);
  ring2_enable(4096);
  ring0_write('h0C, 32'd0);
  ring0_write('h00, DumpRingAddress[31:0]);
  ring0_write('h04, DumpRingAddress[63:32]);
  ring0_write('h08, 32'd4096);
  ring0_write('h0C, 32'd1);
  sync_ring0_enable[8] = 1'b1;
  sync_ring0_enable[30] = 1'b1;
  host_write(RegDumpChanEnLo, (32'(1) << 8) | (32'(1) << 30), slverr);
  if (slverr) fail("DUMP_CHAN_EN_LO write ended with PSLVERR");
  sync_settings(8, SmModePilot, 1'b1, 0, 2, 0, 4, 0, 1);
  sync_settings(30, SmModePilot, 1'b1, 0, 2, 0, 4, 0, 1);
  read_round_block(now);
  foreach (channels[k]) sync_start(channels[k], 1'b1, now + 10);
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 3000, "sync");
  wait_rounds(40);

  // Time sync at the next epoch strobe, sent as a two-edge strobe
  host_write(RegSyncValueLo, sync_value[31:0], slverr);
  host_write(RegSyncValueHi, sync_value[63:32], slverr);
  host_write(RegSyncCtrl, 32'h1, slverr);
  host_read(RegStatus, data, slverr);
  check_eq("STATUS.SYNC_ARMED after ARM", data[StatusSyncArmed], 1'b1);
  symbols_before = symbols_made_total();
  epoch_sync_next = 1'b1;
  while (epoch_sync_next) @(posedge core_clk);
  wait_rounds(60);
  sync_time_value = sync_value;
  sync_time_index = epoch_sync_index - longint'(loop_sample_offset);
  sync_time_valid = 1'b1;
  $display("time sync at internal index %0d, reported %0d", sync_time_index, sync_time_value);

  host_read(RegStatus, data, slverr);
  check_eq("STATUS.SYNC_ARMED after the sync", data[StatusSyncArmed], 1'b0);
  host_read(RegIrqStatus, data, slverr);
  check_eq("IRQ_STATUS.SYNC_DONE", data[IrqSyncDone], 1'b1);
  host_read(RegSyncIndexLo, data, slverr);
  host_read(RegSyncIndexHi, high, slverr);
  check_eq("SYNC_INDEX", {high, data}, sync_time_index);
  host_read(RegIndexOffsetLo, data, slverr);
  host_read(RegIndexOffsetHi, high, slverr);
  check_eq("INDEX_OFFSET", {high, data}, sync_time_value - sync_time_index);
  host_read(RegPrevOffsetLo, data, slverr);
  host_read(RegPrevOffsetHi, high, slverr);
  check_eq("PREV_OFFSET", {high, data}, 64'd0);
  wait_rounds(100);

  require(symbols_before >= 4, "symbols before the time sync");
  require(symbols_made_total() >= symbols_before + 20, "symbols after the time sync");
  sync_finish(channels, "rings", 150);
  $display("AW bursts: %0d of ring 0, %0d of ring 2, %0d changes of ring", sync_aw_dump,
           sync_aw_symbol, sync_aw_turns);
  require(sync_aw_dump > 0 && sync_aw_symbol > 0 && sync_aw_turns >= 2, "bursts of both rings");
  ring2_check_all("rings");
  ring0_check_all("rings");
endtask
