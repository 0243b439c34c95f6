// Synchronizer of the tracking bench: sync model, command and symbol scoreboard, symbol ring

import "DPI-C" function chandle bz_sm_new(int num_chans);
import "DPI-C" function void bz_sm_reset(chandle handle);
import "DPI-C" function void bz_sm_set_option(
  chandle handle,
  int option,
  int value
);
import "DPI-C" function int bz_sm_write(
  chandle handle,
  int unsigned address,
  int unsigned data,
  int strobe
);
import "DPI-C" function int bz_sm_read(
  chandle handle,
  int unsigned address,
  output int unsigned data
);
import "DPI-C" function void bz_sm_late(chandle handle);
import "DPI-C" function void bz_sm_pattern_write(
  chandle handle,
  int channel,
  int word,
  int unsigned data,
  int strobe
);
import "DPI-C" function void bz_sm_job(
  chandle handle,
  int channel,
  int start,
  int stop,
  int settings,
  int generation,
  int pilot_secondary_length
);
import "DPI-C" function void bz_sm_dump_field(
  chandle handle,
  int field,
  longint unsigned value
);
import "DPI-C" function void bz_sm_dump_sum(
  chandle handle,
  int tap,
  int iq,
  int unsigned value
);
import "DPI-C" function int bz_sm_dump(chandle handle);
import "DPI-C" function longint unsigned bz_sm_cmd(
  chandle handle,
  int field
);
import "DPI-C" function longint unsigned bz_sm_symbol(
  chandle handle,
  int field
);
import "DPI-C" function int unsigned bz_sm_status(
  chandle handle,
  int channel,
  int field
);
import "DPI-C" function void bz_tm_sync_cmd(
  chandle handle,
  int channel,
  int generation,
  int unsigned target,
  int unsync,
  int pilot_index,
  int pilot_polarity,
  int data_index,
  int data_polarity
);
import "DPI-C" function int bz_sg_data_bit(
  chandle handle,
  int sat,
  int symbol
);
import "DPI-C" function real bz_sg_cn0_expected(
  chandle handle,
  int sat,
  int component,
  int dump_periods,
  int window_dumps
);

// Register map
localparam logic [31:0] SyncChannelBase = 'h09000;
localparam logic [31:0] RegSyncedLo = 'h800;
localparam logic [31:0] RegSyncedHi = 'h804;
localparam logic [31:0] RegSyncError = 'h808;
localparam logic [31:0] Ring2Base = 'h760;
localparam int IrqRecordDropped = 13;
localparam int IrqAxiError = 14;
localparam int IrqSyncLost = 15;
localparam int SyncWordCtrl = 0;
localparam int SyncWordAlign = 1;
localparam int SyncWordBit = 2;
localparam int SyncWordStatus = 3;
localparam int SyncWordSymbols = 4;

// Model states and fields
localparam int SmIdle = 0;
localparam int SmSearch = 1;
localparam int SmConfirm = 2;
localparam int SmAlign = 3;
localparam int SmPending = 4;
localparam int SmSynced = 5;
localparam int SmLosing = 6;
localparam int SmOutCmd = 1;
localparam int SmOutSymbol = 2;
localparam int SmOutLost = 4;
localparam int SmModePilot = 1;
localparam int SmModeBit = 2;
localparam int SmStState = 0;
localparam int SmStLost = 1;
localparam int SmStPolarity = 2;
localparam int TmEvSyncLate = 3;

localparam int SyncCmdLatencyMax = 32;
localparam int SymbolLatencyMax = 32;
localparam longint unsigned SymbolRingAddress = 64'h0000_0001_2000_0000;
localparam int SymbolBytes = 32;

// Probes of the synchronizer and the inject stage
logic              sync_cmd_valid;
bz_sync_cmd_t      sync_cmd;
logic              sync_symbol_valid;
bz_symbol_t        sync_symbol;
logic              sync_lost_pulse;
logic              sync_late_pulse;
logic              sync_synced[NumChannels];
logic              sync_lost  [NumChannels];

assign sync_cmd_valid    = u_dut.u_sync.cmd_valid_o;
assign sync_cmd          = u_dut.u_sync.cmd_o;
assign sync_symbol_valid = u_dut.u_sync.symbol_valid_o;
assign sync_symbol       = u_dut.u_sync.symbol_o;
assign sync_lost_pulse   = u_dut.u_sync.sync_lost_o;
assign sync_late_pulse   = u_dut.u_sync_inject.late_o;
for (genvar c = 0; c < NumChannels; c++) begin : g_sync_probe
  assign sync_synced[c] = u_dut.u_sync.synced_o[c];
  assign sync_lost[c]   = u_dut.u_sync.lost_o[c];
end

// Scoreboard state
chandle       sync_model = null;
bz_sync_cmd_t sync_exp_cmd_q   [NumChannels][$];
bz_sync_cmd_t sync_dut_cmd_q   [NumChannels][$];
bz_symbol_t   sync_exp_symbol_q[NumChannels][$];
bz_symbol_t   sync_dut_symbol_q[NumChannels][$];
bz_symbol_t   sync_symbols_made[NumChannels][$];
bz_sync_cmd_t sync_cmds_made   [NumChannels][$];
longint       sync_dump_cycle  [NumChannels];
longint       sync_cmds_matched = 0;
longint       sync_symbols_matched = 0;
longint       sync_model_lost = 0;
longint       sync_lost_pulses = 0;
longint       sync_late_pulses = 0;
longint       sync_cmd_latency_max = 0;
int unsigned  sync_long_pilot[NumChannels];
bz_symbol_t   sync_last_dut_symbol;
longint       sync_symbol_latency_max = 0;
int           sync_mode[NumChannels];
int           sync_late_expected = 0;

// Set while the bench itself drives the command port, so that no dump
// accounts for the command's latency
bit           sync_cmd_forced = 1'b0;

// Dumps of the channels whose records go to ring 0
bit           sync_ring0_enable[NumChannels];
bz_dump_t     sync_ring0_dumps [NumChannels][$];

// Time base after the one time sync a test may apply
bit           sync_time_valid = 1'b0;
longint unsigned sync_time_index;
longint unsigned sync_time_value;

// Reported index of internal index `index` (records specification, Reported index)
function automatic longint unsigned reported_index(longint unsigned index);
  if (!sync_time_valid || index < sync_time_index) return index;
  return index + (sync_time_value - sync_time_index);
endfunction

// Signal truth of a sync channel
typedef struct {
  int  pilot_length;
  int  data_periods;
  real carrier_phase;
  real pilot_fraction;
  bit  quadrature;
  real cn0;
} sync_truth_t;

sync_truth_t sync_truth[NumChannels];

function automatic void sync_begin();
  if (sync_model == null) sync_model = bz_sm_new(NumChannels);
  bz_sm_reset(sync_model);

  // The other reading of the symbol that enters SYNCED, for diagnosis only
  if ($test$plusargs("sync_entry_unused")) begin
    bz_sm_set_option(sync_model, 0, 1);
    $display("sync model: the dump that enters SYNCED is left out of the symbols");
  end
  for (int c = 0; c < NumChannels; c++) begin
    sync_exp_cmd_q[c].delete();
    sync_dut_cmd_q[c].delete();
    sync_exp_symbol_q[c].delete();
    sync_dut_symbol_q[c].delete();
    sync_symbols_made[c].delete();
    sync_cmds_made[c].delete();
    sync_dump_cycle[c] = 0;
    sync_mode[c] = 0;
    sync_long_pilot[c] = 0;
    sync_ring0_enable[c] = 1'b0;
    sync_ring0_dumps[c].delete();
  end
endfunction

// Job hook, called from the job check with the bench's view of the command
function automatic void sync_job(int channel, int opcode, bit lost_stop,
                                 logic [31:0] regs[ChannelWords]);
  if (sync_model == null) return;
  if (opcode != CMD_START && opcode != CMD_STOP && opcode != CMD_SETTINGS && !lost_stop) return;
  bz_sm_job(sync_model, channel, int'(opcode == CMD_START), int'(opcode == CMD_STOP || lost_stop),
            int'(opcode == CMD_SETTINGS), int'(expected_generation[channel]),
            int'(regs[WordIntegration][31:24]));
endfunction

// Pattern hook: a pattern write the integration unit took
function automatic void sync_pattern(int channel, int word, logic [31:0] data);
  if (sync_model != null) bz_sm_pattern_write(sync_model, channel, word, data, 'hF);
endfunction

function automatic string sync_cmd_text(bz_sync_cmd_t value);
  return $sformatf("ch%0d gen=%0d target=%0d %s pilot=%0d/%0d data=%0d/%0d", value.channel,
                   value.generation, value.target_block,
                   (value.op == SYNC_OP_UNSYNC) ? "unsync" : "sync", value.sync_set.pilot_index,
                   value.sync_set.pilot_polarity, value.sync_set.data_index,
                   value.sync_set.data_polarity);
endfunction

function automatic string sync_symbol_text(bz_symbol_t value);
  return $sformatf("ch%0d gen=%0d pol=%0d coasted=%0d count=%0d end=%0d I=%0d Q=%0d",
                   value.channel, value.generation, value.polarity, value.coasted, value.count,
                   value.end_index, $signed(value.i), $signed(value.q));
endfunction

function automatic void sync_compare(int channel);
  while (sync_exp_cmd_q[channel].size() > 0 && sync_dut_cmd_q[channel].size() > 0) begin
    bz_sync_cmd_t expected = sync_exp_cmd_q[channel].pop_front();
    bz_sync_cmd_t seen = sync_dut_cmd_q[channel].pop_front();
    if (seen !== expected)
      fail($sformatf("sync command differs\n  expected %s\n  seen     %s",
                     sync_cmd_text(expected), sync_cmd_text(seen)));
    else sync_cmds_matched++;
  end
  while (sync_exp_symbol_q[channel].size() > 0 && sync_dut_symbol_q[channel].size() > 0) begin
    bz_symbol_t expected = sync_exp_symbol_q[channel].pop_front();
    bz_symbol_t seen = sync_dut_symbol_q[channel].pop_front();
    if (seen !== expected)
      fail($sformatf("symbol differs\n  expected %s\n  seen     %s", sync_symbol_text(expected),
                     sync_symbol_text(seen)));
    else sync_symbols_matched++;
  end
endfunction

// A model dump goes through the sync model, and its command into the track model
function automatic void sync_dump(bz_dump_t record);
  int channel = int'(record.channel);
  int outcome;
  if (sync_model == null) return;
  bz_sm_dump_field(sync_model, 0, longint'(record.channel));
  bz_sm_dump_field(sync_model, 1, longint'(record.generation));
  bz_sm_dump_field(sync_model, 3, longint'(record.data_end));
  bz_sm_dump_field(sync_model, 4, longint'(record.pilot_end));
  bz_sm_dump_field(sync_model, 5, longint'(record.data_length));
  bz_sm_dump_field(sync_model, 6, longint'(record.pilot_length));
  bz_sm_dump_field(sync_model, 7, longint'(record.data_wiped));
  bz_sm_dump_field(sync_model, 8, longint'(record.pilot_wiped));
  bz_sm_dump_field(sync_model, 9, longint'(record.coasted));
  bz_sm_dump_field(sync_model, 11, longint'(record.end_index));
  bz_sm_dump_field(sync_model, 12, longint'(record.period));
  for (int t = 0; t < NumTaps; t++) begin
    bz_sm_dump_sum(sync_model, t, 0, record.sums[t].i);
    bz_sm_dump_sum(sync_model, t, 1, record.sums[t].q);
  end
  outcome = bz_sm_dump(sync_model);
  if (sync_ring0_enable[channel]) sync_ring0_dumps[channel].push_back(record);

  if ((outcome & SmOutCmd) != 0) begin
    bz_sync_cmd_t command;
    command.channel = ChanBits'(bz_sm_cmd(sync_model, 0));
    command.generation = GenBits'(bz_sm_cmd(sync_model, 1));
    command.target_block = TargetBits'(bz_sm_cmd(sync_model, 2));
    command.op = bz_sync_op_e'(bz_sm_cmd(sync_model, 3));
    command.sync_set.pilot_index = SecondaryIndexBits'(bz_sm_cmd(sync_model, 4));
    command.sync_set.pilot_polarity = 1'(bz_sm_cmd(sync_model, 5));
    command.sync_set.data_index = SecondaryIndexBits'(bz_sm_cmd(sync_model, 6));
    command.sync_set.data_polarity = 1'(bz_sm_cmd(sync_model, 7));
    bz_tm_sync_cmd(model, channel, int'(command.generation), command.target_block,
                   int'(command.op == SYNC_OP_UNSYNC), int'(command.sync_set.pilot_index),
                   int'(command.sync_set.pilot_polarity), int'(command.sync_set.data_index),
                   int'(command.sync_set.data_polarity));
    $display("model %s after the dump ending at %0d (period %0d)", sync_cmd_text(command),
             record.end_index, record.period);
    sync_exp_cmd_q[channel].push_back(command);
    sync_cmds_made[channel].push_back(command);
  end

  if ((outcome & SmOutSymbol) != 0) begin
    bz_symbol_t symbol;
    symbol.channel = ChanBits'(bz_sm_symbol(sync_model, 0));
    symbol.generation = GenBits'(bz_sm_symbol(sync_model, 1));
    symbol.polarity = 1'(bz_sm_symbol(sync_model, 2));
    symbol.coasted = 1'(bz_sm_symbol(sync_model, 3));
    symbol.count = 16'(bz_sm_symbol(sync_model, 4));
    symbol.end_index = bz_sm_symbol(sync_model, 5);
    symbol.i = 32'(bz_sm_symbol(sync_model, 6));
    symbol.q = 32'(bz_sm_symbol(sync_model, 7));
    sync_exp_symbol_q[channel].push_back(symbol);
    sync_symbols_made[channel].push_back(symbol);
  end

  if ((outcome & SmOutLost) != 0) sync_model_lost++;
  sync_compare(channel);
endfunction

// Commands, symbols and pulses of the design
always @(posedge core_clk) begin
  if (core_rst_n && sync_model != null) begin
    if (dump_valid) begin
      sync_dump_cycle[int'(dump.channel)] = cycle;
      if (dump.pilot_end && dump.pilot_wiped && dump.pilot_length == 20)
        sync_long_pilot[int'(dump.channel)]++;
    end

    if (sync_cmd_valid) begin
      automatic int channel = int'(sync_cmd.channel);
      automatic longint latency = sync_cmd_forced ? 0 : cycle - sync_dump_cycle[channel];
      if (latency > sync_cmd_latency_max) sync_cmd_latency_max = latency;
      if (latency > SyncCmdLatencyMax)
        fail($sformatf("sync command %s came %0d cycles after the channel's dump",
                       sync_cmd_text(sync_cmd), latency));
      sync_dut_cmd_q[channel].push_back(sync_cmd);
      sync_compare(channel);
    end

    if (sync_symbol_valid) begin
      automatic int channel = int'(sync_symbol.channel);
      automatic longint latency = cycle - sync_dump_cycle[channel];
      if (latency > sync_symbol_latency_max) sync_symbol_latency_max = latency;
      if (latency > SymbolLatencyMax)
        fail($sformatf("symbol %s came %0d cycles after the channel's dump",
                       sync_symbol_text(sync_symbol), latency));
      sync_dut_symbol_q[channel].push_back(sync_symbol);
      sync_last_dut_symbol = sync_symbol;
      sync_compare(channel);
    end

    if (sync_lost_pulse) sync_lost_pulses++;
    if (sync_late_pulse) sync_late_pulses++;
  end
end

// Host access to the synchronizer's registers, mirrored in the model
task automatic sync_write(logic [31:0] addr, logic [31:0] data, bit expect_error = 1'b0);
  logic slverr;
  int model_error;
  u_apb.write(addr, data, slverr);
  model_error = bz_sm_write(sync_model, addr, data, 'hF);
  if (slverr !== 1'(model_error) || slverr !== expect_error)
    fail($sformatf("sync write 0x%05h = 0x%08h: PSLVERR %0d, model %0d, expected %0d", addr, data,
                   slverr, model_error, expect_error));
endtask

task automatic sync_check_read(logic [31:0] addr, string what);
  logic [31:0] data;
  logic slverr;
  int unsigned expected;
  int model_error;
  u_apb.read(addr, data, slverr);
  model_error = bz_sm_read(sync_model, addr, expected);
  if (slverr !== 1'(model_error) || data !== (model_error ? 32'd0 : expected))
    fail($sformatf("%s: read 0x%05h gave 0x%08h PSLVERR %0d, model 0x%08h PSLVERR %0d", what, addr,
                   data, slverr, expected, model_error));
endtask

function automatic logic [31:0] sync_addr(int channel, int word);
  return SyncChannelBase + 32'('h20 * channel + 4 * word);
endfunction

// Staged sync settings of a channel, active at its next START
task automatic sync_settings(int channel, int mode, bit symbols, int rotation, int tolerance,
                             int confirm, int loss, int data_index = 0, int symbol_periods = 1,
                             int bit_periods = 20, int bit_count = 1, int bit_factor = 8);
  sync_mode[channel] = mode;
  sync_write(sync_addr(channel, SyncWordCtrl), {
             4'd0, 4'(loss), 4'd0, 4'(confirm), 1'b0, 7'(tolerance), 2'd0, 2'(rotation), 1'b0,
             symbols, 2'(mode)});
  sync_write(sync_addr(channel, SyncWordAlign), {19'd0, 5'(symbol_periods), 1'b0, 7'(data_index)});
  sync_write(sync_addr(channel, SyncWordBit), {
             8'd0, 8'(bit_factor), 8'(bit_count), 3'd0, 5'(bit_periods)});
endtask

function automatic int sync_state(int channel);
  return int'(bz_sm_status(sync_model, channel, SmStState));
endfunction

// Wait until the model has the channel in `state`, for at most `limit` rounds
task automatic sync_wait_state(int channel, int state, int limit, string what);
  longint since = rounds_seen;
  while (sync_state(channel) != state && rounds_seen - since < limit) wait_rounds(8);
  $display("ch%0d %s: state %0d after %0d rounds (block %0d)", channel, what, sync_state(channel),
           rounds_seen - since, fed_block);
  require(sync_state(channel) == state, $sformatf("ch%0d %s", channel, what));
endtask

// Registers, status ports and pulses against the model, once quiet
task automatic sync_check_state(int channels[$], string what);
  logic [31:0] data;
  logic slverr;
  foreach (channels[k]) begin
    int channel = channels[k];
    for (int word = 0; word < 8; word++)
      sync_check_read(sync_addr(channel, word), $sformatf("%s ch%0d sync word %0d", what, channel,
                                                          word));
    check_eq($sformatf("%s ch%0d synced port", what, channel), sync_synced[channel],
             bz_sm_status(sync_model, channel, SmStState) == SmSynced);
    check_eq($sformatf("%s ch%0d lost port", what, channel), sync_lost[channel],
             bz_sm_status(sync_model, channel, SmStLost));
    check_status(channel, {what, " channel STATUS"});
  end
  sync_check_read(RegSyncedLo, {what, " SYNCED_LO"});
  sync_check_read(RegSyncedHi, {what, " SYNCED_HI"});
  sync_check_read(RegSyncError, {what, " SYNC_ERROR"});
  sync_check_read('h80C, {what, " first address after SYNC_ERROR"});
  sync_check_read(sync_addr(NumChannels, 0), {what, " sync block past the last channel"});
  check_eq({what, " late commands in the design"}, sync_late_pulses, sync_late_expected);
  check_eq({what, " late commands in the model"}, bz_tm_events(model, TmEvSyncLate),
           sync_late_expected);
  if (sync_lost_pulses != sync_model_lost)
    fail($sformatf("%s: %0d SYNC_LOST pulses, model %0d", what, sync_lost_pulses,
                   sync_model_lost));
  host_read(RegIrqStatus, data, slverr);
  check_eq({what, " IRQ_STATUS SYNC_LOST"}, data[IrqSyncLost], sync_model_lost != 0);
  for (int c = 0; c < NumChannels; c++)
    if (sync_exp_cmd_q[c].size() != 0 || sync_dut_cmd_q[c].size() != 0 ||
        sync_exp_symbol_q[c].size() != 0 || sync_dut_symbol_q[c].size() != 0)
      fail($sformatf("%s: ch%0d has %0d/%0d commands and %0d/%0d symbols unmatched (model/design)",
                     what, c, sync_exp_cmd_q[c].size(), sync_dut_cmd_q[c].size(),
                     sync_exp_symbol_q[c].size(), sync_dut_symbol_q[c].size()));
  $display("sync: %0d commands and %0d symbols matched, latency up to %0d and %0d cycles, %0d losses",
           sync_cmds_matched, sync_symbols_matched, sync_cmd_latency_max, sync_symbol_latency_max,
           sync_model_lost);
endtask

// Symbol ring

task automatic ring2_write(int offset, logic [31:0] data, bit expect_error = 1'b0);
  logic slverr;
  host_write(Ring2Base + 32'(offset), data, slverr);
  if (slverr !== expect_error)
    fail($sformatf("ring 2 write 0x%03h = 0x%08h ended with PSLVERR %0d", Ring2Base + offset, data,
                   slverr));
endtask

task automatic ring2_read(int offset, output logic [31:0] data);
  logic slverr;
  host_read(Ring2Base + 32'(offset), data, slverr);
  if (slverr) fail($sformatf("ring 2 read 0x%03h ended with PSLVERR", Ring2Base + offset));
endtask

task automatic ring2_enable(int slots);
  ring2_write('h0C, 32'd0);
  ring2_write('h00, SymbolRingAddress[31:0]);
  ring2_write('h04, SymbolRingAddress[63:32]);
  ring2_write('h08, 32'(slots));
  ring2_write('h0C, 32'd1);
endtask

function automatic bit [127:0] symbol_beat(bz_symbol_t symbol, int beat);
  bit [127:0] value = '0;
  if (beat == 0) begin
    value[63:0] = reported_index(symbol.end_index);
    value[127:64] = symbol.end_index;
  end else begin
    value[31:0] = symbol.i;
    value[63:32] = symbol.q;
    value[69:64] = symbol.channel;
    value[75:72] = symbol.generation;
    value[76] = symbol.polarity;
    value[77] = symbol.coasted;
    value[95:80] = symbol.count;
  end
  return value;
endfunction

// Slots `first` to `last` of ring 2 hold symbols made by the model, each
// channel's in order. Returns how many were read.
function automatic int ring2_check_slots(int first, int last, string what);
  int read_count = 0;
  int next_made[NumChannels];
  foreach (next_made[c]) next_made[c] = 0;
  for (int slot = first; slot <= last; slot++) begin
    longint unsigned address = SymbolRingAddress + longint'(slot) * SymbolBytes;
    logic [127:0] beat1 = u_mem.read_beat(address + 16);
    logic [127:0] beat0 = u_mem.read_beat(address);
    int channel = int'(beat1[69:64]);
    bit found = 1'b0;
    if ($isunknown(beat1) || $isunknown(beat0) || channel >= NumChannels) begin
      fail($sformatf("%s: ring 2 slot %0d not written (0x%032h 0x%032h)", what, slot, beat0,
                     beat1));
      continue;
    end
    while (next_made[channel] < sync_symbols_made[channel].size() && !found) begin
      bz_symbol_t symbol = sync_symbols_made[channel][next_made[channel]];
      next_made[channel]++;
      if (symbol_beat(symbol, 1) == beat1) begin
        found = 1'b1;
        if (symbol_beat(symbol, 0) != beat0)
          fail($sformatf("%s: ring 2 slot %0d beat 0 0x%032h, expected 0x%032h for %s", what, slot,
                         beat0, symbol_beat(symbol, 0), sync_symbol_text(symbol)));
      end
    end
    if (!found)
      fail($sformatf("%s: ring 2 slot %0d holds 0x%032h 0x%032h, no later symbol of ch%0d made by the model",
                     what, slot, beat1, beat0, channel));
    read_count++;
  end
  return read_count;
endfunction

function automatic int symbols_made_total();
  int total = 0;
  for (int c = 0; c < NumChannels; c++) total += sync_symbols_made[c].size();
  return total;
endfunction

// With an enabled ring that never filled: every symbol in memory, in order
task automatic ring2_check_all(string what);
  logic [31:0] write_pointer;
  logic [31:0] drops;
  logic [31:0] status;
  int total = symbols_made_total();
  ring2_read('h10, write_pointer);
  ring2_read('h1C, drops);
  ring2_read('h18, status);
  $display("%s: ring 2 WR_PTR %0d, DROPS %0d, STATUS 0x%0h, %0d symbols made", what, write_pointer,
           drops, status, total);
  check_eq({what, " ring 2 DROPS"}, drops, 0);
  check_eq({what, " ring 2 STATUS"}, status, 0);
  check_eq({what, " ring 2 records"}, write_pointer, total);
  void'(ring2_check_slots(0, int'(write_pointer) - 1, what));
  if (u_mem.errors != 0) fail($sformatf("%s: %0d AXI protocol errors", what, u_mem.errors));
endtask

// Signal truth

// Codes are 128 chips, the shortest allowed (8 blocks a period), to keep
// the runs short
localparam int SyncCodeLength = 128;
localparam real SyncPeriodSamples = real'(SyncCodeLength) * LoopSampleRate / LoopChipRate;

// The generator's rate for C/N0 is the notional one at which a code period
// lasts as long as the signal's own (4 ms for E1, 1 ms for E5a and C/A)
function automatic chandle sync_siggen(real period_seconds);
  return bz_sg_new(seed, SyncPeriodSamples / period_seconds, 2.0);
endfunction

// Code phase of the channel's satellite at internal index `index`, not
// folded into one period
function automatic real sync_phase(int channel, longint index);
  return loop_truth[channel].code_phase +
      loop_truth[channel].code_rate * real'(index + longint'(loop_sample_offset));
endfunction

// Signal period that starts at or after internal index `index`
function automatic longint sync_period_from(int channel, longint index);
  real length = real'(chan_cfg[channel].code_length);
  return longint'($floor((sync_phase(channel, index) + length - 0.5) / length));
endfunction

// Signal period that holds internal index `index`
function automatic longint sync_period_at(int channel, longint index);
  return longint'($floor(sync_phase(channel, index) / real'(chan_cfg[channel].code_length)));
endfunction

// Channel on a satellite of its own. E1: SinBOC(1,1), data and pilot in
// phase, a 25-chip pilot code, a data symbol every period. E5a: BPSK, pilot
// in quadrature, 20-chip data and 100-chip pilot codes that start together,
// symbols of 20 periods. Ca: BPSK data only, bits of 20 periods.
function automatic void sync_add_channel(int channel, chan_kind_e kind, real cn0, real carrier_hz,
                                         real code_phase);
  chan_cfg_t cfg = loop_cfg((kind == KindE1) ? KindE1 : KindE5a, SyncCodeLength);
  int sat;
  sync_truth_t truth;
  cfg.data_lfsr = 1'b0;
  cfg.pilot_lfsr = 1'b0;
  cfg.data_sub = (kind == KindE1) ? SubBoc : SubBpsk;
  cfg.pilot_sub = cfg.data_sub;
  case (kind)
    KindE1: begin
      cfg.data_sec_length = 0;
      cfg.pilot_sec_length = 25;
      cfg.data_length = 1;
      cfg.pilot_length = 4;
      truth.data_periods = 1;
      truth.quadrature = 1'b0;
      truth.pilot_fraction = 0.5;
    end
    KindE5a: begin
      cfg.data_sec_length = 20;
      cfg.pilot_sec_length = 100;
      cfg.data_length = 4;
      cfg.pilot_length = 4;
      truth.data_periods = 20;
      truth.quadrature = 1'b1;
      truth.pilot_fraction = 0.5;
    end
    default: begin
      cfg.data_sec_length = 0;
      cfg.pilot_sec_length = 0;
      cfg.data_length = 20;
      cfg.pilot_length = 1;
      truth.data_periods = 20;
      truth.quadrature = 1'b0;
      truth.pilot_fraction = 0.0;
    end
  endcase
  truth.pilot_length = cfg.pilot_sec_length;
  truth.carrier_phase = real'($urandom % 1000) / 1000.0;
  truth.cn0 = cn0;

  sat = bz_sg_add_sat(siggen, cfg.code_length);
  bz_sg_random_code(siggen, sat, 0);
  bz_sg_random_code(siggen, sat, 1);
  bz_sg_set_subcarrier(siggen, sat, 0, cfg.data_sub);
  bz_sg_set_subcarrier(siggen, sat, 1, cfg.pilot_sub);
  bz_sg_set_power(siggen, sat, cn0, truth.pilot_fraction, int'(truth.quadrature));
  bz_sg_set_motion(siggen, sat, truth.carrier_phase, carrier_hz / LoopSampleRate, code_phase,
                   chips_per_sample(carrier_hz));
  bz_sg_set_secondary(siggen, sat, 0, cfg.data_sec_length, 0);
  bz_sg_set_secondary(siggen, sat, 1, cfg.pilot_sec_length, 0);
  for (int k = 0; k < cfg.data_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 0, k, int'(cfg.data_pattern[k]));
  for (int k = 0; k < cfg.pilot_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 1, k, int'(cfg.pilot_pattern[k]));
  bz_sg_set_data(siggen, sat, truth.data_periods);

  cfg.sat = sat;
  chan_cfg[channel] = cfg;
  sync_truth[channel] = truth;
  loop_truth[channel].carrier_hz = carrier_hz;
  loop_truth[channel].code_phase = code_phase;
  loop_truth[channel].code_rate = chips_per_sample(carrier_hz);
endfunction

// Same satellite for another channel
function automatic void sync_share_channel(int channel, int from);
  chan_cfg[channel] = chan_cfg[from];
  sync_truth[channel] = sync_truth[from];
  loop_truth[channel] = loop_truth[from];
endfunction

function automatic void sync_set_power(int channel, real cn0);
  bz_sg_set_power(siggen, chan_cfg[channel].sat, cn0, sync_truth[channel].pilot_fraction,
                  int'(sync_truth[channel].quadrature));
endfunction

// Carrier phase jump of `cycles` from now on, the code running on
function automatic void sync_phase_jump(int channel, real cycles);
  sync_truth[channel].carrier_phase += cycles;
  bz_sg_set_motion(siggen, chan_cfg[channel].sat, sync_truth[channel].carrier_phase,
                   loop_truth[channel].carrier_hz / LoopSampleRate, loop_truth[channel].code_phase,
                   loop_truth[channel].code_rate);
endfunction

// Every sync command the model made puts the first wiped period on the first
// pilot chip (PILOT) or the first period of a bit (BIT) of the signal
function automatic int sync_check_targets(int channel, string what);
  int checked = 0;
  foreach (sync_cmds_made[channel][k]) begin
    bz_sync_cmd_t command = sync_cmds_made[channel][k];
    longint first;
    int modulus = (sync_mode[channel] == SmModeBit) ? sync_truth[channel].data_periods :
                                                      sync_truth[channel].pilot_length;
    if (command.op == SYNC_OP_UNSYNC) continue;
    first = sync_period_from(channel, longint'(command.target_block) * BlockSamples);
    if (first % modulus != 0)
      fail($sformatf("%s: %s puts the first wiped period on signal period %0d, %0d past a %s",
                     what, sync_cmd_text(command), first, first % modulus,
                     (sync_mode[channel] == SmModeBit) ? "bit boundary" : "pilot code start"));
    checked++;
  end
  return checked;
endfunction

// Share of the channel's symbols whose I (rotated) sign gives the data bit.
// Without a data secondary code the data polarity changes nothing, so the
// symbol keeps the carrier loop's half-cycle ambiguity and its polarity bit
// tells which way round it is. In BIT mode nothing fixes that ambiguity, and
// a cycle slip of the Costas loop turns every later symbol, so there the
// best split into two runs of opposite sign counts. A symbol off the bit
// boundary disagrees at random and is not saved by the split.
function automatic real sync_symbol_agreement(int channel);
  int agree = 0;
  int total = 0;
  int right[$];
  bz_symbol_t last;
  string wrong = "";
  foreach (sync_symbols_made[channel][k]) begin
    bz_symbol_t symbol = sync_symbols_made[channel][k];
    longint period = sync_period_at(channel, longint'(symbol.end_index) -
                                    longint'(SyncPeriodSamples / 2.0));
    int bit_value = bz_sg_data_bit(siggen, chan_cfg[channel].sat,
                                   int'(period / sync_truth[channel].data_periods));
    if (symbol.coasted) continue;
    last = symbol;
    if (sync_mode[channel] == SmModePilot && chan_cfg[channel].data_sec_length == 0)
      bit_value ^= int'(symbol.polarity);
    total++;
    right.push_back(int'(($signed(symbol.i) < 0) == (bit_value != 0)));
    if (right[$] != 0) agree++;
    else wrong = {wrong, $sformatf(" %0d (%0d,%0d)", symbol.count, $signed(symbol.i),
                                   $signed(symbol.q))};
  end
  if (wrong != "") $display("ch%0d symbols against the data bit, wrong (I,Q):%s", channel, wrong);
  if (total > 0) $display("ch%0d last symbol %s", channel, sync_symbol_text(last));
  if (sync_mode[channel] == SmModeBit) begin
    int best = 0;
    for (int split = 0; split <= total; split++) begin
      int first = 0;
      int second = 0;
      int score;
      for (int k = 0; k < total; k++)
        if (k < split) first += right[k];
        else second += right[k];
      score = ((first > split - first) ? first : split - first) +
          ((second > total - split - second) ? second : total - split - second);
      if (score > best) best = score;
    end
    agree = best;
  end
  return (total == 0) ? 0.0 : real'(agree) / real'(total);
endfunction

// Channel start with loops on, aimed near the signal
task automatic sync_start(int channel, bit pilot, longint target, real code_offset = 0.05,
                          real carrier_error_hz = 5.0);
  logic [31:0] words[LoopSettingWords];
  chan_kind_e kind = (chan_cfg[channel].data_sub == SubBoc) ? KindE1 :
      (sync_truth[channel].pilot_fraction == 0.0) ? KindCa : KindE5a;
  loop_settings(kind, pilot, words);
  loop_aim(channel, target, code_offset, carrier_error_hz);
  load_shadows(channel);
  loop_write_settings(channel, words);
  issue_command(channel, CMD_START, target);
endtask

// Boot with the loop and sync models, codes and patterns of the channels
task automatic sync_boot(int channels[$]);
  loop_index_probe = 1'b1;
  boot();
  loop_begin();
  sync_begin();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
  end
endtask

task automatic sync_finish(int channels[$], string what, int min_dumps);
  loop_quiesce();
  loop_check_state(channels, what);
  sync_check_state(channels, what);
  finish_checks(min_dumps, 0);
endtask

// Tests

// E1-like channels at 45 and 35 dB-Hz (4 ms periods) find the 25-chip pilot
// code, then integrate the pilot over 4 and 20 periods. The 20-period
// integrations straddle the pattern's end. Data symbols of one period go to
// ring 2.
task automatic test_sync_e1();
  int channels[$] = '{5, 18};
  real cn0[2] = '{45.0, 35.0};
  longint now;
  longint target;

  siggen = sync_siggen(4.0e-3);
  foreach (channels[k])
    sync_add_channel(channels[k], KindE1, cn0[k], 1200.0 - 700.0 * real'(k), 80.0 + real'(k));
  sync_boot(channels);
  ring2_enable(4096);
  foreach (channels[k]) sync_settings(channels[k], SmModePilot, 1'b1, 0, 2, 2, 4, 0, 1);
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) sync_start(channels[k], 1'b1, target);
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 3000, "E1 sync");
  wait_rounds(200);

  // Pilot over 20 periods, across the 25-period pattern
  foreach (channels[k]) begin
    int channel = channels[k];
    chan_cfg[channel].pilot_length = 20;
    write_channel_word(channel, WordIntegration, {
                       8'(chan_cfg[channel].pilot_sec_length),
                       8'(chan_cfg[channel].data_sec_length), 3'd0,
                       5'(chan_cfg[channel].pilot_length), 3'd0,
                       5'(chan_cfg[channel].data_length)});
    read_round_block(now);
    issue_command(channel, CMD_SETTINGS, now + 6);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(900);

  foreach (channels[k]) begin
    int channel = channels[k];
    real agreement = sync_symbol_agreement(channel);
    int long_dumps = 0;
    $display("ch%0d at %0.0f dB-Hz: %0d symbols, %0.4f of them give the data bit", channel, cn0[k],
             sync_symbols_made[channel].size(), agreement);
    require(sync_symbols_made[channel].size() >= 120, $sformatf("ch%0d symbols", channel));
    // The check tells a right symbol mapping from an inverted or shifted one
    // (near 0 or 0.5). At 35 dB-Hz the loop's phase jitter costs a few
    // percent, so the bound there is lower.
    if (agreement < ((cn0[k] < 40.0) ? 0.95 : 0.99))
      fail($sformatf("ch%0d symbols give the data bit in %0.4f of cases", channel, agreement));
    require(sync_check_targets(channel, "E1") >= 1, $sformatf("ch%0d sync commands", channel));
    require(wiped_dumps[channel] >= 8, $sformatf("ch%0d wiped multi-period dumps", channel));
    require(sync_long_pilot[channel] >= 4, $sformatf("ch%0d 20-period wiped pilot dumps", channel));
  end
  sync_finish(channels, "E1", 200);
  ring2_check_all("E1");
endtask

// E5a-like channel: the 100-chip pilot code, data index 0 with it, symbols of
// 20 periods (five 4-period dumps) turned by a quarter for the quadrature pilot.
// With TOLERANCE 8 of 100 chips a false match is out of reach, so CONFIRM is
// 0 to keep the run short. Most dumps come before the sync, one a period,
// so a shorter pattern would only lengthen the run to its 300 dumps. The
// short run stops 1,050 rounds after the sync, enough for the six symbols
// checked, and the full run after 1,300.
task automatic test_sync_e5a(bit full);
  int channels[$] = '{9};
  int channel = 9;
  longint now;
  longint target;
  real agreement;

  siggen = sync_siggen(1.0e-3);
  sync_add_channel(channel, KindE5a, 45.0, -900.0, 30.0);
  sync_boot(channels);
  ring2_enable(4096);
  sync_settings(channel, SmModePilot, 1'b1, 1, 8, 0, 0, 0, 20);
  read_round_block(now);
  target = now + 10;
  sync_start(channel, 1'b1, target);
  wait_settled(channel);
  sync_wait_state(channel, SmSynced, 5000, "E5a sync");
  wait_rounds(full ? 1300 : 1050);

  agreement = sync_symbol_agreement(channel);
  $display("ch%0d: %0d symbols, %0.4f of them give the data bit", channel,
           sync_symbols_made[channel].size(), agreement);
  require(sync_symbols_made[channel].size() >= 6, "E5a symbols");
  if (agreement < 0.99)
    fail($sformatf("symbols give the data bit in %0.4f of cases", agreement));
  require(sync_check_targets(channel, "E5a") >= 1, "E5a sync command");
  require(last_dump[channel].data_length == 4 && last_dump[channel].data_wiped,
          "4-period wiped data dumps");
  sync_finish(channels, "E5a", 300);
  ring2_check_all("E5a");
endtask

// A random pattern of `length` chips whose closest cyclic shift, or inverted
// shift, differs from it in exactly `lobe` chips
function automatic logic [127:0] side_lobe_pattern(int length, int lobe);
  forever begin
    logic [127:0] pattern = random_pattern();
    int closest = length;
    for (int shift = 1; shift < length; shift++) begin
      int differ = 0;
      for (int k = 0; k < length; k++) differ += int'(pattern[k] != pattern[(k + shift) % length]);
      if (differ < closest) closest = differ;
      if (length - differ < closest) closest = length - differ;
    end
    if (closest == lobe) return pattern;
  end
endfunction

// Noise only: a channel with no satellite in PILOT and in BIT mode never
// issues a sync. A pattern with a shift that differs from it in only four
// chips, with TOLERANCE 3, syncs at the right offset only.
task automatic test_sync_noise();
  int channels[$] = '{3, 16, 29};
  logic [127:0] lobes = '0;
  longint now;
  longint target;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(3, KindE1, 40.0, 500.0, 10.0);
  sync_add_channel(16, KindCa, 40.0, -500.0, 20.0);
  sync_add_channel(29, KindE1, 50.0, 300.0, 40.0);
  sync_set_power(3, -100.0);
  sync_set_power(16, -100.0);

  lobes = side_lobe_pattern(25, 4);
  chan_cfg[29].pilot_pattern = lobes;
  for (int k = 0; k < 25; k++)
    bz_sg_set_secondary_chip(siggen, chan_cfg[29].sat, 1, k, int'(lobes[k]));

  sync_boot(channels);
  sync_settings(3, SmModePilot, 1'b0, 0, 2, 2, 4);
  sync_settings(16, SmModeBit, 1'b0, 0, 0, 0, 0, 0, 20, 20, 5, 8);
  sync_settings(29, SmModePilot, 1'b0, 0, 3, 1, 0);
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) sync_start(channels[k], channels[k] != 16, target);
  foreach (channels[k]) wait_settled(channels[k]);
  sync_wait_state(29, SmSynced, 3000, "side-lobe pattern sync");
  wait_rounds(1400);

  foreach (channels[k])
    $display("ch%0d: %0d dumps, state %0d, %0d commands", channels[k], dumps_per_channel[channels[k]],
             sync_state(channels[k]), sync_cmds_made[channels[k]].size());
  require(dumps_per_channel[3] >= 250 && dumps_per_channel[16] >= 250, "noise dumps");
  if (sync_cmds_made[3].size() != 0 || sync_cmds_made[16].size() != 0)
    fail("a sync command on noise");
  check_eq("side-lobe channel sync commands", sync_cmds_made[29].size(), 1);
  require(sync_check_targets(29, "side lobes") == 1, "side-lobe sync command");
  sync_finish(channels, "noise", 500);
endtask

// Loss: a signal cut and a half-cycle phase jump each drop the sync, and the
// channel syncs again. Pilot dumps of one period, LOSS 4.
task automatic test_sync_loss();
  int channels[$] = '{7};
  int channel = 7;
  longint now;
  longint target;
  int first_polarity;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(channel, KindE1, 45.0, 700.0, 60.0);
  chan_cfg[channel].pilot_length = 1;
  sync_boot(channels);
  sync_settings(channel, SmModePilot, 1'b1, 0, 2, 0, 4, 0, 1);
  read_round_block(now);
  target = now + 10;
  sync_start(channel, 1'b1, target);
  wait_settled(channel);
  sync_wait_state(channel, SmSynced, 3000, "first sync");
  wait_rounds(100);

  sync_set_power(channel, -100.0);
  sync_wait_state(channel, SmSearch, 2000, "loss on a signal cut");
  require(bz_sm_status(sync_model, channel, SmStLost) == 1, "LOST after the cut");
  wait_rounds(16);
  sync_set_power(channel, 45.0);
  sync_wait_state(channel, SmSynced, 4000, "sync after the cut");
  wait_rounds(100);

  first_polarity = int'(bz_sm_status(sync_model, channel, SmStPolarity));
  sync_phase_jump(channel, 0.5);
  sync_wait_state(channel, SmSearch, 400, "loss on a half-cycle jump");
  sync_wait_state(channel, SmSynced, 4000, "sync after the jump");
  wait_rounds(100);
  check_eq("polarity turned by the jump", bz_sm_status(sync_model, channel, SmStPolarity),
           first_polarity ^ 1);
  require(sync_model_lost == 2, "two losses");
  require(sync_check_targets(channel, "loss") == 3, "three sync commands");
  sync_finish(channels, "loss", 200);
endtask

// Data-only channels in BIT mode, 20 periods a bit at 40 dB-Hz (1 ms
// periods). Channel 11 starts on three equal bits, channel 24 anywhere.
// The short run searches over 2 bits instead of 8 and stops after 700
// rounds instead of 1,200, enough for the three symbols checked.
task automatic test_sync_bit(bit full);
  int channels[$] = '{11, 24};
  int bit_count = full ? 8 : 2;
  int symbol_rounds = full ? 1200 : 700;
  longint now;
  longint target;
  longint start_period;
  longint first_bit;
  longint block;

  siggen = sync_siggen(1.0e-3);
  sync_add_channel(11, KindCa, 40.0, 900.0, 5.0);
  sync_share_channel(24, 11);
  chan_cfg[24].data_base = (chan_cfg[11].data_base + 1024) % 8192;
  chan_cfg[24].pilot_base = (chan_cfg[11].pilot_base + 1024) % 8192;
  sync_boot(channels);
  sync_settings(11, SmModeBit, 1'b1, 0, 0, 0, 0, 0, 20, 20, bit_count, 8);
  sync_settings(24, SmModeBit, 1'b1, 0, 0, 0, 0, 0, 20, 20, bit_count, 8);
  read_round_block(now);

  // First bit after the boot that begins three equal ones, and the block a
  // little after its start
  start_period = sync_period_from(11, (now + 10) * BlockSamples);
  first_bit = (start_period + 19) / 20 + 1;
  while (!(bz_sg_data_bit(siggen, chan_cfg[11].sat, int'(first_bit)) ==
           bz_sg_data_bit(siggen, chan_cfg[11].sat, int'(first_bit + 1)) &&
           bz_sg_data_bit(siggen, chan_cfg[11].sat, int'(first_bit + 1)) ==
           bz_sg_data_bit(siggen, chan_cfg[11].sat, int'(first_bit + 2))))
    first_bit++;
  block = now + 10;
  while (sync_period_at(11, block * BlockSamples) < 20 * first_bit) block++;
  $display("ch11 starts at block %0d, in signal period %0d, bits %0d to %0d equal", block,
           sync_period_at(11, block * BlockSamples), first_bit, first_bit + 2);
  require(block - now < 6000, "three equal bits within reach");
  target = now + 10 + longint'($urandom % 300);
  sync_start(24, 1'b0, target);
  while (fed_block + 8 < block) wait_rounds(4);
  sync_start(11, 1'b0, block);
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 8000, "bit sync");
  wait_rounds(symbol_rounds);

  foreach (channels[k]) begin
    int channel = channels[k];
    real agreement = sync_symbol_agreement(channel);
    $display("ch%0d: %0d symbols, %0.4f give the data bit", channel,
             sync_symbols_made[channel].size(), agreement);
    require(sync_symbols_made[channel].size() >= 3, $sformatf("ch%0d symbols", channel));
    if (agreement < 0.98)
      fail($sformatf("ch%0d symbols give the data bit in %0.4f of cases", channel, agreement));
    require(sync_check_targets(channel, "BIT") == 1, $sformatf("ch%0d one sync command", channel));
  end
  sync_finish(channels, "bit", 200);
endtask

// Two data-only channels at 40 dB-Hz (10 dB per 1 ms period) find their bit
// edges with the synchronizer. Channel 11 then integrates whole 20 ms bits
// with CN0 windows of two dumps, and channel 24 keeps 1 ms dumps with
// windows of four inside the bits (CN0_BIT = 20). The FIFO then drops 0.8
// ms of samples. On channel 11 the 20 ms dump with coasted blocks leaves the
// estimate alone and CN0_VALID stays set; on channel 24 the gap holds a
// dump, which starts the estimate afresh. The valid readings after the gap
// must average within 1 dB of what the generator's signal gives at the
// correlators, and every CN0 and CN0_VALID is checked against the model on
// the way.
task automatic test_loop_cn0_gap();
  localparam int DumpRounds = 165;
  localparam int ReadingsAfter = 6;
  int channels[$] = '{11, 24};
  int gap_edges = int'(0.8 * SyncPeriodSamples) + 16;
  int first_after[NumChannels];
  int window[NumChannels];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;

  siggen = sync_siggen(1.0e-3);
  sync_add_channel(11, KindCa, 40.0, 900.0, 5.0);
  sync_share_channel(24, 11);
  chan_cfg[24].data_base = (chan_cfg[11].data_base + 1024) % 8192;
  chan_cfg[24].pilot_base = (chan_cfg[11].pilot_base + 1024) % 8192;
  chan_cfg[24].data_length = 1;
  sync_boot(channels);
  foreach (channels[k]) sync_settings(channels[k], SmModeBit, 1'b0, 0, 0, 0, 0, 0, 20, 20, 2, 8);
  read_round_block(now);
  target = now + 10;
  sync_start(11, 1'b0, target);
  target = target + 1 + longint'($urandom % 150);
  loop_settings(KindCa, 1'b0, words);
  window[11] = 2 << words[LoopWordCtrl][17:16];
  words[LoopWordCtrl] = words[LoopWordCtrl] | (32'd1 << 16) | (32'd20 << 18);
  window[24] = 2 << words[LoopWordCtrl][17:16];
  loop_aim(24, target, 0.05, 5.0);
  load_shadows(24);
  loop_write_settings(24, words);
  issue_command(24, CMD_START, target);
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 8000, "bit sync");
  wait_rounds(3 * DumpRounds);

  foreach (channels[k]) first_after[channels[k]] = loop_cn0_seen[channels[k]].size();
  overflow_fifo(gap_edges);
  $display("gap of %0d sample clocks at block %0d", gap_edges, newest_block);
  wait_rounds((ReadingsAfter + 3) * DumpRounds);

  foreach (channels[k]) begin
    int channel = channels[k];
    int coasted_at = -1;
    int readings[2] = '{0, 0};
    int invalid = 0;
    real sum_db[2] = '{0.0, 0.0};
    real mean[2];
    real expected_db;
    require(sync_check_targets(channel, "BIT") == 1, $sformatf("ch%0d one sync command", channel));
    for (int n = 0; n < loop_cn0_seen[channel].size(); n++) begin
      loop_cn0_t entry = loop_cn0_seen[channel][n];
      bit after = n >= first_after[channel];
      if (!entry.taken) continue;
      if (after && entry.coasted && coasted_at < 0) coasted_at = n;
      if (entry.coasted || (after && coasted_at < 0)) continue;
      if (!entry.valid) begin
        if (after) invalid++;
        continue;
      end
      sum_db[after] += real'($signed(entry.cn0)) / 256.0;
      readings[after]++;
    end
    require(coasted_at >= 0, $sformatf("ch%0d: a dump with coasted blocks", channel));
    require(readings[1] >= ReadingsAfter, $sformatf("ch%0d: valid readings after the gap",
                                                    channel));
    if (channel == 11 && invalid != 0)
      fail($sformatf("ch%0d: %0d readings without CN0_VALID after the gap", channel, invalid));
    foreach (mean[a]) mean[a] = readings[a] == 0 ? 0.0 : sum_db[a] / real'(readings[a]);

    // The 4-bit samples and the carrier table's eight steps at 900 Hz take
    // about 1.1 dB (20 ms) and 1.3 dB (1 ms, windows of four) off the
    // nominal 10 dB, so the generator derives the level the correlators see.
    expected_db = bz_sg_cn0_expected(siggen, chan_cfg[channel].sat, 0,
                                     chan_cfg[channel].data_length, window[channel]);
    $display("ch%0d: %0d valid and %0d invalid readings after the gap, mean %.2f dB per period (%.2f dB-Hz), reference %.2f dB (%.2f dB-Hz), signal %.2f dB-Hz",
             channel, readings[1], invalid, mean[1], mean[1] + 30.0, expected_db,
             expected_db + 30.0, sync_truth[channel].cn0);
    if (readings[1] > 0 && (mean[1] > expected_db + 1.0 || mean[1] < expected_db - 1.0))
      fail($sformatf("ch%0d: mean CN0 %.2f dB per period after the gap, reference %.2f dB",
                     channel, mean[1], expected_db));
  end
  $display("CN0 readings checked against the model: %0d", loop_cn0_checked);
  require(loop_cn0_checked >= 100, "CN0 readings against the model");
  sync_finish(channels, "cn0_gap", 20);
endtask

// Two data-only channels at 40 dB-Hz keep 1 ms dumps with their loops
// closed while the synchronizer's bit search finds the bit edges. From the
// sync on, the CN0 windows stay inside the bits (CN0_BIT = 20): four dumps a
// window on channel 5, sixteen on channel 9, which leaves out the last four
// dumps of each bit. Every reading after the sync must be valid, and their
// mean within 1 dB of what the generator's signal gives at the correlators.
// Both channels sit in slice 0 so that the run fits the small build. The
// mean over 4 bits scatters by about 0.55 dB from seed to seed, so the full
// run takes 16 bits to make the 1 dB bound a firm one.
task automatic test_loop_cn0_bit(bit full);
  localparam int BitRounds = 165;
  int bits_checked = full ? 16 : 4;
  int channels[$] = '{5, 9};
  int window_code[2] = '{1, 3};
  int window[NumChannels];
  int first_after[NumChannels];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  longint total_dumps = 0;

  siggen = sync_siggen(1.0e-3);
  sync_add_channel(5, KindCa, 40.0, 900.0, 5.0);
  sync_share_channel(9, 5);
  chan_cfg[9].data_base = (chan_cfg[5].data_base + 1024) % 8192;
  chan_cfg[9].pilot_base = (chan_cfg[5].pilot_base + 1024) % 8192;
  foreach (channels[k]) chan_cfg[channels[k]].data_length = 1;
  sync_boot(channels);
  foreach (channels[k]) sync_settings(channels[k], SmModeBit, 1'b0, 0, 0, 0, 0, 0, 20, 20, 2, 8);

  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    int channel = channels[k];
    loop_settings(KindCa, 1'b0, words);
    words[LoopWordCtrl][17:16] = 2'(window_code[k]);
    words[LoopWordCtrl][22:18] = 5'd20;
    window[channel] = 2 << window_code[k];
    loop_aim(channel, target, 0.05, 5.0);
    load_shadows(channel);
    loop_write_settings(channel, words);
    issue_command(channel, CMD_START, target);
    target = target + 1 + longint'($urandom % 150);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 8000, "bit sync");

  // The sync applies and the first window after it closes within two bits
  wait_rounds(2 * BitRounds);
  foreach (channels[k]) first_after[channels[k]] = loop_cn0_seen[channels[k]].size();
  wait_rounds(bits_checked * BitRounds);

  foreach (channels[k]) begin
    int channel = channels[k];
    int readings = 0;
    int invalid = 0;
    real sum_db = 0.0;
    real mean;
    real expected_db;
    require(sync_check_targets(channel, "BIT") == 1, $sformatf("ch%0d one sync command", channel));
    for (int n = first_after[channel]; n < loop_cn0_seen[channel].size(); n++) begin
      loop_cn0_t entry = loop_cn0_seen[channel][n];
      if (!entry.taken || entry.coasted) fail($sformatf("ch%0d: dump %0d held or coasted",
                                                        channel, n));
      else if (!entry.valid) invalid++;
      else begin
        sum_db += real'($signed(entry.cn0)) / 256.0;
        readings++;
      end
    end
    mean = readings == 0 ? 0.0 : sum_db / real'(readings);
    expected_db = bz_sg_cn0_expected(siggen, chan_cfg[channel].sat, 0, 1, window[channel]);
    $display("ch%0d, windows of %0d: %0d valid and %0d invalid readings after the sync, mean %.2f dB per period (%.2f dB-Hz), reference %.2f dB (%.2f dB-Hz)",
             channel, window[channel], readings, invalid, mean, mean + 30.0, expected_db,
             expected_db + 30.0);
    require(readings >= (bits_checked - 1) * 20, $sformatf("ch%0d: valid readings", channel));
    if (invalid != 0)
      fail($sformatf("ch%0d: %0d readings without CN0_VALID after the sync", channel, invalid));
    if (readings > 0 && (mean > expected_db + 1.0 || mean < expected_db - 1.0))
      fail($sformatf("ch%0d: mean CN0 %.2f dB per period after the sync, reference %.2f dB",
                     channel, mean, expected_db));
    total_dumps += dumps_per_channel[channel];
  end

  // The last dump's CN0 is checked by the status read at the end
  $display("CN0 readings checked against the model: %0d of %0d dumps", loop_cn0_checked,
           total_dumps);
  require(loop_cn0_checked >= total_dumps - 2 * channels.size(), "CN0 after every dump");
  sync_finish(channels, "cn0_bit", 200);
endtask

// All 48 channels on one E1-like satellite, started together, find it in the
// same dump round and send 48 commands for the same block
task automatic test_sync_all48();
  int channels[$];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  int targets[longint];

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(0, KindE1, 48.0, 400.0, 120.0);
  for (int c = 0; c < NumChannels; c++) begin
    if (c != 0) sync_share_channel(c, 0);
    channels.push_back(c);
  end
  sync_boot(channels);
  ring2_enable(4096);
  foreach (channels[k]) sync_settings(channels[k], SmModePilot, 1'b1, 0, 2, 1, 4, 0, 1);
  read_round_block(now);
  target = now + 60;
  foreach (channels[k]) begin
    int channel = channels[k];
    loop_settings(KindE1, 1'b1, words);
    loop_aim(channel, target, 0.05, 5.0);
    load_shadows(channel);
    loop_write_settings(channel, words);
  end
  foreach (channels[k]) issue_command(channels[k], CMD_START, target);
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 3000, "all-48 sync");
  wait_rounds(100);

  foreach (channels[k]) begin
    int channel = channels[k];
    require(sync_cmds_made[channel].size() == 1, $sformatf("ch%0d one sync command", channel));
    if (sync_cmds_made[channel].size() > 0)
      targets[longint'(sync_cmds_made[channel][0].target_block)]++;
  end
  foreach (targets[block]) $display("%0d channels synced at block %0d", targets[block], block);
  check_eq("blocks the 48 channels synced at", targets.num(), 1);
  require(sync_check_targets(0, "all48") == 1, "sync command of channel 0");
  sync_finish(channels, "all48", 48 * 50);
  ring2_check_counted("all48");
endtask

// With an enabled ring that may have dropped records: what is in memory is
// the model's, each channel's in order, and the rest is counted in DROPS
task automatic ring2_check_counted(string what);
  logic [31:0] write_pointer;
  logic [31:0] drops;
  int total = symbols_made_total();
  ring2_read('h10, write_pointer);
  ring2_read('h1C, drops);
  $display("%s: ring 2 WR_PTR %0d, DROPS %0d, %0d symbols made", what, write_pointer, drops, total);
  check_eq({what, " ring 2 records and drops"}, write_pointer + drops, total);
  void'(ring2_check_slots(0, int'(write_pointer) - 1, what));
  if (u_mem.errors != 0) fail($sformatf("%s: %0d AXI protocol errors", what, u_mem.errors));
endtask

// A STOP and START in the middle of a search, and a START over a channel
// in CONFIRM: the old generation's signs are forgotten and both sync
task automatic test_sync_restart();
  int channels[$] = '{2, 14};
  longint now;
  longint target;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(2, KindE1, 45.0, -300.0, 15.0);
  sync_add_channel(14, KindE1, 45.0, 600.0, 150.0);
  sync_boot(channels);
  foreach (channels[k]) sync_settings(channels[k], SmModePilot, 1'b0, 0, 2, 2, 4);
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) sync_start(channels[k], 1'b1, target);
  foreach (channels[k]) wait_settled(channels[k]);

  // Channel 2: stopped after 15 dumps, started again 5 blocks later
  while (dumps_per_channel[2] < 15) wait_rounds(1);
  require(sync_state(2) == SmSearch, "ch2 still searching");
  read_round_block(now);
  issue_command(2, CMD_STOP, now + 4);
  wait_settled(2);
  wait_rounds(5);
  read_round_block(now);
  sync_start(2, 1'b1, now + 4);

  // Channel 14: started again once in CONFIRM
  sync_wait_state(14, SmConfirm, 1500, "ch14 confirm");
  read_round_block(now);
  sync_start(14, 1'b1, now + 4);
  wait_settled(14);
  require(sync_state(14) == SmSearch, "ch14 searching after the restart");

  foreach (channels[k]) sync_wait_state(channels[k], SmSynced, 3000, "sync after the restart");
  wait_rounds(100);
  foreach (channels[k]) begin
    int channel = channels[k];
    check_eq($sformatf("ch%0d sync commands", channel), sync_cmds_made[channel].size(), 1);
    if (sync_cmds_made[channel].size() > 0)
      check_eq($sformatf("ch%0d command generation", channel),
               sync_cmds_made[channel][0].generation, expected_generation[channel]);
    void'(sync_check_targets(channel, "restart"));
  end
  sync_finish(channels, "restart", 150);
endtask

// Wait for the channel's next symbol from the design, then long enough for
// the model and the DMA to have taken it. Symbols are 16 blocks apart.
task automatic ring2_next_symbol(int channel, output bz_symbol_t symbol);
  do @(posedge core_clk); while (!(sync_symbol_valid && int'(sync_symbol.channel) == channel));
  symbol = sync_symbol;
  repeat (600) @(posedge core_clk);
endtask

// Ring 2 of four slots fills with three symbols and drops the rest. Freeing
// one slot lets exactly the next symbol in. Then a SLVERR on slot 1 of the
// ring enabled afresh stops it there.
task automatic test_sync_ring();
  int channels[$] = '{6};
  int channel = 6;
  longint now;
  longint target;
  logic [31:0] data;
  logic slverr;
  bz_symbol_t last;
  bz_symbol_t expected;
  int symbol_index;
  int first_fresh;

  siggen = sync_siggen(4.0e-3);
  sync_add_channel(channel, KindE1, 50.0, 250.0, 99.0);
  sync_boot(channels);
  ring2_enable(4);
  sync_settings(channel, SmModePilot, 1'b1, 0, 2, 1, 0, 0, 1);
  read_round_block(now);
  target = now + 10;
  sync_start(channel, 1'b1, target);
  wait_settled(channel);
  sync_wait_state(channel, SmSynced, 3000, "sync");
  do begin
    ring2_next_symbol(channel, last);
    symbol_index = last.count;
  end while (symbol_index < 6);

  // Full: slots 0 to 2 hold the first three symbols, the rest are dropped
  ring2_read('h10, data);
  check_eq("full ring WR_PTR", data, 3);
  ring2_read('h18, data);
  check_eq("full ring STATUS", data, 32'h2);
  ring2_read('h1C, data);
  check_eq("full ring DROPS", data, sync_symbols_made[channel].size() - 3);
  for (int k = 0; k < 3; k++) begin
    expected = sync_symbols_made[channel][k];
    if (u_mem.read_beat(SymbolRingAddress + longint'(k) * SymbolBytes + 16) !==
        symbol_beat(expected, 1))
      fail($sformatf("full ring slot %0d is not symbol %0d", k, k));
  end
  void'(ring2_check_slots(0, 2, "full ring"));

  // One slot freed between two symbols: the next one takes slot 3
  ring2_next_symbol(channel, last);
  ring2_write('h14, 32'd1);
  ring2_next_symbol(channel, last);
  ring2_next_symbol(channel, last);
  ring2_read('h10, data);
  check_eq("WR_PTR after freeing a slot", data, 0);
  symbol_index = last.count;
  expected = sync_symbols_made[channel][symbol_index-1];
  if (u_mem.read_beat(SymbolRingAddress + 3 * SymbolBytes + 16) !== symbol_beat(expected, 1))
    fail("slot 3 is not the first symbol after the slot was freed");
  ring2_read('h1C, data);
  check_eq("DROPS after freeing a slot", data, sync_symbols_made[channel].size() - 4);

  // Enabled afresh with a SLVERR waiting on slot 1
  ring2_write('h0C, 32'd0);
  repeat (4096) @(posedge core_clk);
  u_mem.inject_error_in(SymbolRingAddress + SymbolBytes, SymbolRingAddress + 2 * SymbolBytes - 1,
                        2'b10);
  host_write(RegIrqStatus, 32'(1) << IrqAxiError, slverr);
  host_read(RegIrqStatus, data, slverr);
  check_eq("IRQ_STATUS AXI_ERROR clear before the error", data[IrqAxiError], 1'b0);
  ring2_next_symbol(channel, last);
  ring2_write('h0C, 32'd1);
  symbol_index = last.count;
  first_fresh = symbol_index + 1;
  repeat (4) ring2_next_symbol(channel, last);
  ring2_read('h10, data);
  check_eq("WR_PTR after the error", data, 1);
  ring2_read('h18, data);
  check_eq("STATUS.ERROR after the error", data[0], 1'b1);
  host_read(RegIrqStatus, data, slverr);
  check_eq("IRQ_STATUS AXI_ERROR", data[IrqAxiError], 1'b1);
  expected = sync_symbols_made[channel][first_fresh];
  if (u_mem.read_beat(SymbolRingAddress + 16) !== symbol_beat(expected, 1))
    fail("slot 0 of the ring enabled afresh is not the first symbol after the enable");
  check_eq("AXI errors left to inject", u_mem.pending_errors(), 0);

  // Written: three, one more, then one before the error and the one that met it
  sync_finish(channels, "ring", 100);
  ring2_read('h1C, data);
  check_eq("DROPS at the end", data, sync_symbols_made[channel].size() - 6);
  if (u_mem.errors != 0) fail($sformatf("%0d AXI protocol errors", u_mem.errors));
endtask

// Register rules at the top: reset values, reserved bits, the range checks,
// read-only and unmapped addresses, each against the model, with whole
// words (sync_strobes writes single lanes)
task automatic test_sync_regs();
  int channels[$] = '{0, 23, 47};
  logic [31:0] data;
  logic slverr;

  boot();
  sync_begin();
  foreach (channels[k]) begin
    int channel = channels[k];
    for (int word = 0; word < 8; word++)
      sync_check_read(sync_addr(channel, word), $sformatf("reset ch%0d word %0d", channel, word));
    sync_write(sync_addr(channel, SyncWordCtrl), 32'hFFFF_FFFF);
    sync_write(sync_addr(channel, SyncWordAlign), 32'h0000_00FF, 1'b1);
    sync_write(sync_addr(channel, SyncWordAlign), 32'h0000_15FF, 1'b1);
    sync_write(sync_addr(channel, SyncWordAlign), 32'hFFFF_F4FF);
    sync_write(sync_addr(channel, SyncWordBit), 32'h0000_0501, 1'b1);
    sync_write(sync_addr(channel, SyncWordBit), 32'h0000_0515, 1'b1);
    sync_write(sync_addr(channel, SyncWordBit), 32'h0000_0014, 1'b1);
    sync_write(sync_addr(channel, SyncWordBit), 32'hFFFF_FF02);
    sync_write(sync_addr(channel, SyncWordStatus), 32'h1, 1'b1);
    sync_write(sync_addr(channel, SyncWordSymbols), 32'h1, 1'b1);
    for (int word = 5; word < 8; word++) sync_write(sync_addr(channel, word), 32'h1, 1'b1);
    for (int word = 0; word < 8; word++)
      sync_check_read(sync_addr(channel, word), $sformatf("written ch%0d word %0d", channel, word));
  end
  sync_write(sync_addr(NumChannels, 0), 32'h1, 1'b1);
  sync_write('h09FFC, 32'h1, 1'b1);
  sync_write(RegSyncedLo, 32'h1, 1'b1);
  sync_write(RegSyncError, 32'h1, 1'b1);
  for (logic [31:0] addr = 'h800; addr < 'h900; addr += 'h4)
    sync_check_read(addr, "global sync block");
  sync_check_read('h09FFC, "last address of the sync blocks");

  host_read(RegIrqStatus, data, slverr);
  check_eq("IRQ_STATUS SYNC_LOST", data[IrqSyncLost], 1'b0);
endtask
