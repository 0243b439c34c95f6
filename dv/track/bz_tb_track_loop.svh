// Closed loops of the tracking bench: loop model, update scoreboard and loop tests

import "DPI-C" function chandle bz_lm_new(int num_chans);
import "DPI-C" function void bz_lm_reset(chandle handle);
import "DPI-C" function int bz_lm_write(
  chandle handle,
  int unsigned address,
  int unsigned data,
  int strobe,
  int is_pending
);
import "DPI-C" function int bz_lm_read(
  chandle handle,
  int unsigned address,
  output int unsigned data
);
import "DPI-C" function void bz_lm_job(
  chandle handle,
  int channel,
  int start,
  int stop,
  int settings,
  int generation,
  int unsigned rate,
  longint unsigned code_rate,
  longint unsigned block
);
import "DPI-C" function void bz_lm_rates(
  chandle handle,
  int channel,
  int unsigned rate,
  longint unsigned code_rate
);
import "DPI-C" function void bz_lm_dump_field(
  chandle handle,
  int field,
  longint unsigned value
);
import "DPI-C" function void bz_lm_dump_sum(
  chandle handle,
  int tap,
  int iq,
  int unsigned value
);
import "DPI-C" function int bz_lm_dump(chandle handle);
import "DPI-C" function longint unsigned bz_lm_update(
  chandle handle,
  int field
);
import "DPI-C" function longint unsigned bz_lm_status(
  chandle handle,
  int channel,
  int field
);
import "DPI-C" function int unsigned bz_lm_counter(
  chandle handle,
  int which
);
import "DPI-C" function int bz_lm_lock_lost(chandle handle);
import "DPI-C" function void bz_tm_rate_update(
  chandle handle,
  int channel,
  int generation,
  longint unsigned apply_index,
  int unsigned rate,
  longint unsigned code_rate
);

// Loop registers
localparam logic [31:0] LoopChannelBase = 'h08000;
localparam logic [31:0] RegLoopUpdates = 'h400;
localparam logic [31:0] RegLoopHeld = 'h404;
localparam logic [31:0] RegLoopLockLost = 'h408;
localparam int IrqLockLost = 11;
localparam int LoopWords = 16;
localparam int LoopSettingWords = 12;

localparam int LoopWordCtrl = 0;
localparam int LoopWordPllK1 = 1;
localparam int LoopWordPllK2 = 2;
localparam int LoopWordPllK3 = 3;
localparam int LoopWordFllK1 = 4;
localparam int LoopWordFllK2 = 5;
localparam int LoopWordDllK1 = 6;
localparam int LoopWordDllK2 = 7;
localparam int LoopWordAidRatio = 8;
localparam int LoopWordExtAiding = 9;
localparam int LoopWordLockThresh = 10;
localparam int LoopWordCn0Thresh = 11;
localparam int LoopWordStatus = 12;
localparam int LoopWordRate = 13;

localparam logic [31:0] CtrlEnable = 32'h1;
localparam logic [31:0] CtrlPilot = 32'h2;
localparam logic [31:0] CtrlPllThird = 32'h10;
localparam logic [31:0] CtrlFll = 32'h20;
localparam logic [31:0] CtrlDllSecond = 32'h40;
localparam logic [31:0] CtrlAiding = 32'h80;

// Loop model outcomes and fields
localparam int LmUpdate = 1;
localparam int LmHeld = 2;
localparam int LmUpdChannel = 0;
localparam int LmUpdGeneration = 1;
localparam int LmUpdApplyIndex = 2;
localparam int LmUpdRate = 3;
localparam int LmUpdCodeRate = 4;
localparam int LmStPhaseLock = 0;
localparam int LmStFreqLock = 1;
localparam int LmStCodeLock = 2;
localparam int LmStCn0 = 3;
localparam int LmStEndIndex = 4;
localparam int LmStEndValid = 6;
localparam int LmStCn0Valid = 8;
localparam int LmDumpDataNi = 10;
localparam int LmDumpPilotNi = 13;
localparam int TmEvLateUpdate = 2;

localparam int ApplyDelay = 128;
localparam int UpdateLatencyMax = 256;

// Probes of the loop processor
logic            loop_update_valid;
bz_rate_update_t loop_update;
logic            loop_drain_in;
logic            loop_drain_out;
logic            loop_lock_lost;
bz_loop_status_t loop_status[NumChannels];

assign loop_update_valid = u_dut.u_loop_proc.update_valid_o;
assign loop_update       = u_dut.u_loop_proc.update_o;
assign loop_drain_in     = u_dut.u_loop_proc.drain_i;
assign loop_drain_out    = u_dut.u_loop_proc.drain_o;
assign loop_lock_lost    = u_dut.u_loop_proc.lock_lost_o;
for (genvar c = 0; c < NumChannels; c++) begin : g_loop_probe
  assign loop_status[c] = u_dut.u_loop_proc.status_o[c];
end

// The first samples driven and the first beats. The FIFO may still be closed
// on the sample side when the bench starts driving, and then drops the first
// samples uncounted, so the signal truth is shifted by the samples dropped.
localparam int IndexProbeSamples = 192;
bit              loop_index_probe = 1'b0;
bz_iq_t          loop_input[$];
bz_iq_t          loop_beats[$];
int              loop_sample_offset = 0;

always @(posedge sample_clk) begin
  if (loop_index_probe && sample_rst_n && sample_valid && loop_input.size() < IndexProbeSamples)
    loop_input.push_back('{i: sample_i, q: sample_q});
end

always @(posedge core_clk) begin
  if (loop_index_probe && core_rst_n && beat_valid && longint'(beat.index) == loop_beats.size() &&
      loop_beats.size() < IndexProbeSamples)
    loop_beats.push_back(beat.iq);
end

// Samples dropped before internal index 0, from the first beats
function automatic void loop_find_offset();
  for (int shift = 0; shift < 8; shift++) begin
    bit same = 1'b1;
    for (int n = 0; n + shift < loop_input.size() && n < loop_beats.size(); n++)
      if (loop_beats[n] !== loop_input[n+shift]) same = 1'b0;
    if (same && loop_beats.size() >= IndexProbeSamples - 8) begin
      loop_sample_offset = shift;
      $display("internal index 0 is driven sample %0d", shift);
      return;
    end
  end
  fail($sformatf("first %0d beats match no shift of the %0d samples driven", loop_beats.size(),
                 loop_input.size()));
endfunction

// Scoreboard state
chandle          loop_model = null;
bit              loop_checks = 1'b0;
bz_rate_update_t loop_exp_q[NumChannels][$];
bz_rate_update_t loop_dut_q[NumChannels][$];
bit              loop_pending_valid[NumChannels];
bz_rate_update_t loop_pending_update[NumChannels];
bz_rate_update_t loop_due[NumChannels];
longint          loop_dump_cycle[NumChannels][longint];
bit              loop_model_ends[NumChannels][longint];
longint          loop_owed = 0;
longint          loop_drain_owed[$];
longint          loop_dut_updates = 0;
longint          loop_updates_matched = 0;
longint          loop_updates_applied = 0;
longint          loop_updates_stale = 0;
longint          loop_updates_overridden = 0;
longint          loop_model_held = 0;
longint          loop_model_lock_lost = 0;
longint          loop_lock_lost_pulses = 0;
longint          loop_latency_max = 0;
longint          loop_drains = 0;

typedef struct {
  logic [GenBits-1:0] generation;
  logic [15:0]        cn0;
  bit                 valid;
  bit                 coasted;
  bit                 taken;
} loop_cn0_t;

loop_cn0_t       loop_cn0_exp[NumChannels][longint];
loop_cn0_t       loop_cn0_seen[NumChannels][$];
longint          loop_cn0_last_end[NumChannels];
longint          loop_cn0_checked = 0;

// Notional sample rate of the loop tests. The stream stands for 8.4 MHz
// sampling, so a 1,023-chip code at 2.046 Mchip/s is 0.5 ms long.
localparam real LoopSampleRate = 8.4e6;
localparam real LoopChipRate = 2.046e6;
localparam real LoopCarrierHz = 1575.42e6;

function automatic logic [31:0] loop_addr(int channel, int word);
  return LoopChannelBase + 32'('h40 * channel + 4 * word);
endfunction

function automatic logic [31:0] gain_word(int gain, int shift);
  return {3'd0, 5'(shift), 6'd0, 18'(gain)};
endfunction

function automatic logic signed [31:0] hz_to_rate(real hz);
  return 32'(longint'(hz / LoopSampleRate * 4294967296.0));
endfunction

function automatic real rate_to_hz(logic signed [31:0] rate);
  return real'(rate) / 4294967296.0 * LoopSampleRate;
endfunction

// Code rate in chips per sample at a carrier Doppler of `hz`
function automatic real chips_per_sample(real hz);
  return LoopChipRate / LoopSampleRate * (1.0 + hz / LoopCarrierHz);
endfunction

function automatic void loop_begin();
  if (loop_model == null) loop_model = bz_lm_new(NumChannels);
  bz_lm_reset(loop_model);
  loop_checks = 1'b1;
  loop_find_offset();
  for (int c = 0; c < NumChannels; c++) begin
    loop_exp_q[c].delete();
    loop_cn0_exp[c].delete();
    loop_cn0_seen[c].delete();
    loop_cn0_last_end[c] = -1;
    loop_dut_q[c].delete();
    loop_pending_valid[c] = 1'b0;
    loop_dump_cycle[c].delete();
    loop_model_ends[c].delete();
  end
endfunction

// Job hooks, called from the job check with the bench's own view of the command
function automatic void loop_job(int channel, longint block, int opcode, bit lost_stop,
                                 logic [31:0] regs[ChannelWords]);
  if (!loop_checks) return;
  if (opcode == CMD_RATES)
    bz_lm_rates(loop_model, channel, regs[WordCarrierRate],
                {regs[WordCodeRateHi][7:0], regs[WordCodeRateLo]});
  if (opcode != CMD_START && opcode != CMD_STOP && opcode != CMD_SETTINGS && !lost_stop) return;
  bz_lm_job(loop_model, channel, int'(opcode == CMD_START), int'(opcode == CMD_STOP || lost_stop),
            int'(opcode == CMD_SETTINGS), int'(expected_generation[channel]),
            regs[WordCarrierRate], {regs[WordCodeRateHi][7:0], regs[WordCodeRateLo]},
            longint'(block));
endfunction

// Whether the pending model update lands in this job. A START in the block
// makes it stale, a STOP leaves nothing to apply it to, and a RATES command
// drops it whichever block it is due in.
function automatic bit loop_rate_due(int channel, longint block, int opcode, bit lost_stop);
  bz_rate_update_t update = loop_pending_update[channel];
  longint due_block;
  logic [GenBits-1:0] generation;
  bit active;
  if (!loop_checks || !loop_pending_valid[channel]) return 1'b0;
  if (opcode == CMD_RATES) begin
    loop_pending_valid[channel] = 1'b0;
    loop_updates_overridden++;
    return 1'b0;
  end
  due_block = longint'(update.apply_index) / BlockSamples;
  if (due_block > block) return 1'b0;
  loop_pending_valid[channel] = 1'b0;
  if (due_block < block) begin
    fail($sformatf("ch%0d: model update for index %0d still pending at the job of block %0d",
                   channel, update.apply_index, block));
    return 1'b0;
  end
  generation = expected_generation[channel] + GenBits'(opcode == CMD_START);
  active = opcode == CMD_START || (bench_active[channel] && opcode != CMD_STOP && !lost_stop);
  if (!active || update.generation != generation) begin
    loop_updates_stale++;
    return 1'b0;
  end
  loop_due[channel] = update;
  return 1'b1;
endfunction

// A RATES seeds the loop model, and the update still pending in the model,
// computed before the command, is dropped whatever block it is due in
function automatic void loop_rates(int channel, logic [31:0] rate, logic [39:0] code_rate);
  if (!loop_checks) return;
  bz_lm_rates(loop_model, channel, rate, code_rate);
  if (loop_pending_valid[channel]) begin
    loop_pending_valid[channel] = 1'b0;
    loop_updates_overridden++;
  end
endfunction

function automatic void loop_rate_apply(string where, bz_slot_job_t slot_job);
  int channel = int'(slot_job.channel);
  bz_rate_update_t update = loop_due[channel];
  int offset = int'(longint'(update.apply_index) % BlockSamples);
  check_eq({where, " loop update rate_offset"}, slot_job.rate_offset, offset);
  check_eq({where, " loop update new_rate"}, slot_job.new_rate, update.rate);
  check_eq({where, " loop update new_code_rate"}, slot_job.new_code_rate, update.code_rate);
  tracker[channel].current.change = 1'b1;
  tracker[channel].current.change_offset = offset;
  tracker[channel].current.new_rate = update.rate;
  tracker[channel].current.new_code_rate = update.code_rate;
  sum_change(channel, longint'(update.apply_index), update.rate, update.code_rate);
  loop_updates_applied++;
endfunction

// A model dump goes through the loop model, and its update into the track model
function automatic void loop_dump(bz_dump_t record);
  int channel = int'(record.channel);
  int outcome;
  bz_rate_update_t update;
  if (!loop_checks) return;
  bz_lm_dump_field(loop_model, 0, longint'(record.channel));
  bz_lm_dump_field(loop_model, 1, longint'(record.generation));
  bz_lm_dump_field(loop_model, 2, longint'(record.data_end));
  bz_lm_dump_field(loop_model, 3, longint'(record.pilot_end));
  bz_lm_dump_field(loop_model, 4, longint'(record.data_length));
  bz_lm_dump_field(loop_model, 5, longint'(record.pilot_length));
  bz_lm_dump_field(loop_model, 6, longint'(record.data_wiped));
  bz_lm_dump_field(loop_model, 7, longint'(record.pilot_wiped));
  bz_lm_dump_field(loop_model, 8, longint'(record.coasted));
  bz_lm_dump_field(loop_model, 9, longint'(record.end_index));
  for (int pilot = 0; pilot < 2; pilot++) begin
    longint sum_i;
    longint sum_q;
    longint unsigned power;
    int field = pilot ? LmDumpPilotNi : LmDumpDataNi;
    dump_get_powers(record, pilot[0], sum_i, sum_q, power);
    bz_lm_dump_field(loop_model, field, sum_i);
    bz_lm_dump_field(loop_model, field + 1, sum_q);
    bz_lm_dump_field(loop_model, field + 2, power);
  end
  for (int t = 0; t < NumTaps; t++) begin
    bz_lm_dump_sum(loop_model, t, 0, record.sums[t].i);
    bz_lm_dump_sum(loop_model, t, 1, record.sums[t].q);
  end
  outcome = bz_lm_dump(loop_model);
  loop_cn0_note(record, outcome);
  if (bz_lm_lock_lost(loop_model) != 0) loop_model_lock_lost++;
  if (outcome == LmHeld) loop_model_held++;
  if (outcome != LmUpdate) return;

  update.channel = ChanBits'(bz_lm_update(loop_model, LmUpdChannel));
  update.generation = GenBits'(bz_lm_update(loop_model, LmUpdGeneration));
  update.apply_index = bz_lm_update(loop_model, LmUpdApplyIndex);
  update.rate = 32'(bz_lm_update(loop_model, LmUpdRate));
  update.code_rate = CodeFractionBits'(bz_lm_update(loop_model, LmUpdCodeRate));
  if (update.apply_index != record.end_index + ApplyDelay)
    fail($sformatf("ch%0d: model update applies at %0d for a dump ending at %0d", channel,
                   update.apply_index, record.end_index));
  loop_exp_q[channel].push_back(update);
  loop_pending_valid[channel] = 1'b1;
  loop_pending_update[channel] = update;
  bz_tm_rate_update(model, channel, int'(update.generation), update.apply_index, update.rate,
                    update.code_rate);
  loop_model_ends[channel][longint'(record.end_index)] = 1'b1;
  if (loop_dump_cycle[channel].exists(longint'(record.end_index))) loop_owed++;
  loop_compare(channel);
endfunction

// CN0 and CN0_VALID after each model dump, checked against the status port
// when the design takes the channel's next dump, by which time the update
// of the dump before has long been written
function automatic void loop_cn0_note(bz_dump_t record, int outcome);
  int channel = int'(record.channel);
  loop_cn0_t entry;
  entry.generation = record.generation;
  entry.taken = outcome == LmUpdate || outcome == LmHeld;
  entry.cn0 = 16'(bz_lm_status(loop_model, channel, LmStCn0));
  entry.valid = bz_lm_status(loop_model, channel, LmStCn0Valid) != 0;
  entry.coasted = record.coasted != 0;
  loop_cn0_exp[channel][longint'(record.end_index)] = entry;
endfunction

function automatic void loop_cn0_check(int channel, bz_dump_t record);
  longint previous = loop_cn0_last_end[channel];
  loop_cn0_last_end[channel] = longint'(record.end_index);
  if (previous < 0 || !loop_cn0_exp[channel].exists(previous)) return;
  if (loop_cn0_exp[channel][previous].generation != record.generation) return;
  if (loop_status[channel].cn0 !== loop_cn0_exp[channel][previous].cn0 ||
      loop_status[channel].cn0_valid !== loop_cn0_exp[channel][previous].valid)
    fail($sformatf("ch%0d: after the dump ending at %0d CN0 %0d valid %b, model %0d valid %b",
                   channel, previous, $signed(loop_status[channel].cn0),
                   loop_status[channel].cn0_valid, $signed(loop_cn0_exp[channel][previous].cn0),
                   loop_cn0_exp[channel][previous].valid));
  else loop_cn0_checked++;
  loop_cn0_seen[channel].push_back(loop_cn0_exp[channel][previous]);
  loop_cn0_exp[channel].delete(previous);
endfunction

function automatic string update_text(bz_rate_update_t value);
  return $sformatf("gen=%0d apply=%0d rate=%0d code_rate=0x%010h", value.generation,
                   value.apply_index, $signed(value.rate), value.code_rate);
endfunction

function automatic void loop_compare(int channel);
  while (loop_exp_q[channel].size() > 0 && loop_dut_q[channel].size() > 0) begin
    bz_rate_update_t expected = loop_exp_q[channel].pop_front();
    bz_rate_update_t seen = loop_dut_q[channel].pop_front();
    if (seen !== expected)
      fail($sformatf("loop update ch%0d differs\n  expected %s\n  seen     %s", channel,
                     update_text(expected), update_text(seen)));
    else loop_updates_matched++;
  end
endfunction

// Updates, drains and lock-loss pulses of the design
always @(posedge core_clk) begin
  if (core_rst_n && loop_checks) begin
    if (dump_valid) begin
      automatic int channel = int'(dump.channel);
      automatic longint ending = longint'(dump.end_index);
      loop_cn0_check(channel, dump);
      loop_dump_cycle[channel][ending] = cycle;
      if (loop_model_ends[channel].exists(ending)) loop_owed++;
    end

    if (loop_update_valid) begin
      automatic int channel = int'(loop_update.channel);
      automatic longint ending = longint'(loop_update.apply_index) - ApplyDelay;
      loop_dut_updates++;
      if (!loop_dump_cycle[channel].exists(ending)) begin
        fail($sformatf("loop update ch%0d for index %0d without a dump ending at %0d", channel,
                       loop_update.apply_index, ending));
      end else begin
        automatic longint latency = cycle - loop_dump_cycle[channel][ending];
        if (latency > loop_latency_max) loop_latency_max = latency;
        if (latency > UpdateLatencyMax)
          fail($sformatf("loop update ch%0d for the dump ending at %0d came %0d cycles after it",
                         channel, ending, latency));
      end
      loop_dut_q[channel].push_back(loop_update);
      loop_compare(channel);
    end

    // Every update owed at a drain's arrival is out before the drain leaves
    if (loop_drain_in) loop_drain_owed.push_back(loop_owed);
    if (loop_drain_out) begin
      loop_drains++;
      if (loop_drain_owed.size() == 0) begin
        fail("loop drain out without a drain in");
      end else begin
        automatic longint owed = loop_drain_owed.pop_front();
        if (loop_dut_updates < owed)
          fail($sformatf("loop drain passed on with %0d of %0d owed updates written",
                         loop_dut_updates, owed));
      end
    end

    if (loop_lock_lost) loop_lock_lost_pulses++;
  end
end

// Host access to the loop registers, mirrored in the model
task automatic loop_write(int channel, int word, logic [31:0] value, bit expect_error = 1'b0);
  logic slverr;
  int model_error;
  u_apb.write(loop_addr(channel, word), value, slverr);
  model_error = bz_lm_write(loop_model, loop_addr(channel, word), value, 'hF,
                            int'(pending[channel].valid));
  if (slverr !== 1'(model_error) || slverr !== expect_error)
    fail($sformatf("loop write ch%0d word %0d = 0x%08h: PSLVERR %0d, model %0d, expected %0d",
                   channel, word, value, slverr, model_error, expect_error));
endtask

task automatic loop_write_settings(int channel, logic [31:0] words[LoopSettingWords]);
  for (int word = 0; word < LoopSettingWords; word++) loop_write(channel, word, words[word]);
endtask

task automatic loop_check_read(logic [31:0] addr, string what);
  logic [31:0] data;
  logic slverr;
  int unsigned expected;
  int model_error;
  u_apb.read(addr, data, slverr);
  model_error = bz_lm_read(loop_model, addr, expected);
  if (slverr !== 1'(model_error) || (!slverr && data !== expected))
    fail($sformatf("%s: read 0x%05h gave 0x%08h PSLVERR %0d, model 0x%08h PSLVERR %0d", what, addr,
                   data, slverr, expected, model_error));
endtask

// Stop the stream and wait until every dump and update is out
task automatic loop_quiesce();
  longint idle_since;
  sample_run = 1'b0;
  idle_since = cycle;
  while (cycle - idle_since < 3000) begin
    @(posedge core_clk);
    if (dump_valid || job_valid[0] || loop_update_valid) idle_since = cycle;
  end
endtask

// Registers, status port and counters against the model, once quiet
task automatic loop_check_state(int channels[$], string what);
  logic [31:0] data;
  logic slverr;
  foreach (channels[k]) begin
    int channel = channels[k];
    bz_loop_status_t status = loop_status[channel];
    for (int word = 0; word < LoopWords; word++)
      loop_check_read(loop_addr(channel, word), $sformatf("%s ch%0d loop word %0d", what, channel,
                                                          word));
    check_eq($sformatf("%s ch%0d status phase_lock", what, channel), status.phase_lock,
             bz_lm_status(loop_model, channel, LmStPhaseLock));
    check_eq($sformatf("%s ch%0d status freq_lock", what, channel), status.freq_lock,
             bz_lm_status(loop_model, channel, LmStFreqLock));
    check_eq($sformatf("%s ch%0d status code_lock", what, channel), status.code_lock,
             bz_lm_status(loop_model, channel, LmStCodeLock));
    check_eq($sformatf("%s ch%0d status cn0", what, channel), $unsigned(status.cn0),
             16'(bz_lm_status(loop_model, channel, LmStCn0)));
    check_eq($sformatf("%s ch%0d status cn0_valid", what, channel), status.cn0_valid,
             bz_lm_status(loop_model, channel, LmStCn0Valid));
    if (bz_lm_status(loop_model, channel, LmStEndValid) != 0)
      check_eq($sformatf("%s ch%0d status end_index", what, channel), status.end_index,
               bz_lm_status(loop_model, channel, LmStEndIndex));
  end
  loop_check_read(RegLoopUpdates, {what, " LOOP_UPDATES"});
  loop_check_read(RegLoopHeld, {what, " LOOP_HELD"});
  loop_check_read(RegLoopLockLost, {what, " LOOP_LOCK_LOST"});
  loop_check_read('h40C, {what, " first address after the loop globals"});
  loop_check_read(loop_addr(NumChannels, 0), {what, " loop block past the last channel"});
  if (loop_lock_lost_pulses != loop_model_lock_lost)
    fail($sformatf("%s: %0d lock-loss pulses, model %0d", what, loop_lock_lost_pulses,
                   loop_model_lock_lost));
  host_read(RegIrqStatus, data, slverr);
  check_eq({what, " IRQ_STATUS LOCK_LOST"}, data[IrqLockLost], loop_model_lock_lost != 0);
  check_eq({what, " IRQ_STATUS LATE_UPDATE"}, data[IrqLateUpdate], 1'b0);
  host_read(RegSchedStatus, data, slverr);
  check_eq({what, " SCHED_STATUS LATE_UPDATE"}, data[0], 1'b0);
  check_eq({what, " late updates in the model"}, bz_tm_events(model, TmEvLateUpdate), 0);
  for (int c = 0; c < NumChannels; c++)
    if (loop_exp_q[c].size() != 0 || loop_dut_q[c].size() != 0)
      fail($sformatf("%s: ch%0d has %0d model and %0d design loop updates unmatched", what, c,
                     loop_exp_q[c].size(), loop_dut_q[c].size()));
  if (loop_drain_owed.size() != 0)
    fail($sformatf("%s: %0d loop drains not passed on", what, loop_drain_owed.size()));
  $display("loop updates: %0d matched, %0d applied by jobs, %0d stale, %0d lost to RATES, %0d held dumps, latency up to %0d cycles, %0d drains",
           loop_updates_matched, loop_updates_applied, loop_updates_stale, loop_updates_overridden,
           loop_model_held, loop_latency_max, loop_drains);
endtask

// Channel and signal setup
typedef struct {
  real carrier_hz;
  real code_phase;
  real code_rate;
} loop_truth_t;

loop_truth_t loop_truth[NumChannels];

// Replica settings of a loop channel. Codes are 1,023 chips unless the test
// shortens them. Both components integrate one period until a SYNC.
function automatic chan_cfg_t loop_cfg(chan_kind_e kind, int code_length);
  chan_cfg_t cfg = make_cfg(kind);
  cfg.code_length = code_length;
  cfg.code_rate = 40'(longint'(chips_per_sample(0.0) * 1099511627776.0));
  cfg.data_length = 1;
  cfg.pilot_length = 1;
  cfg.pilot_base = (cfg.data_base + code_length + 32) % 8192;
  if (kind == KindE1) begin
    cfg.data_el = 8;
    cfg.pilot_el = 8;
    cfg.pilot_wide = 16;
  end
  return cfg;
endfunction

// Satellite for a loop channel, with half the power in a quadrature pilot
// and code phase `code_phase` at the first sample driven
function automatic int loop_satellite(chan_cfg_t cfg, real carrier_hz, real code_phase,
                                      real cn0_dbhz);
  int sat = bz_sg_add_sat(siggen, cfg.code_length);
  if (cfg.data_lfsr)
    bz_sg_lfsr_code(siggen, sat, 0, cfg.data_taps, cfg.data_init, 32'(cfg.stages[7:0]));
  else bz_sg_random_code(siggen, sat, 0);
  if (cfg.pilot_lfsr)
    bz_sg_lfsr_code(siggen, sat, 1, cfg.pilot_taps, cfg.pilot_init, 32'(cfg.stages[15:8]));
  else bz_sg_random_code(siggen, sat, 1);
  bz_sg_set_subcarrier(siggen, sat, 0, cfg.data_sub);
  bz_sg_set_subcarrier(siggen, sat, 1, cfg.pilot_sub);
  bz_sg_set_power(siggen, sat, cn0_dbhz, 0.5, 1);
  bz_sg_set_motion(siggen, sat, real'($urandom % 1000) / 1000.0, carrier_hz / LoopSampleRate,
                   code_phase, chips_per_sample(carrier_hz));
  bz_sg_set_secondary(siggen, sat, 0, cfg.data_sec_length, 0);
  bz_sg_set_secondary(siggen, sat, 1, cfg.pilot_sec_length, 0);
  for (int k = 0; k < cfg.data_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 0, k, int'(cfg.data_pattern[k]));
  for (int k = 0; k < cfg.pilot_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 1, k, int'(cfg.pilot_pattern[k]));
  bz_sg_set_data(siggen, sat, 4);
  return sat;
endfunction

function automatic void loop_add_channel(int channel, chan_kind_e kind, int code_length,
                                         real carrier_hz, real code_phase, real cn0_dbhz);
  chan_cfg[channel] = loop_cfg(kind, code_length);
  chan_cfg[channel].sat = loop_satellite(chan_cfg[channel], carrier_hz, code_phase, cn0_dbhz);
  loop_truth[channel].carrier_hz = carrier_hz;
  loop_truth[channel].code_phase = code_phase;
  loop_truth[channel].code_rate = chips_per_sample(carrier_hz);
endfunction

// True code phase of the channel's satellite at internal index `index`,
// modulo the code length
function automatic real true_code_phase(int channel, longint index);
  real phase = loop_truth[channel].code_phase +
      loop_truth[channel].code_rate * real'(index + longint'(loop_sample_offset));
  real length = real'(chan_cfg[channel].code_length);
  return phase - length * $floor(phase / length);
endfunction

// Start rates and code phase for a START at `target`: the replica is
// `code_offset` chips ahead of the signal and `carrier_error_hz` off
function automatic void loop_aim(int channel, longint target, real code_offset,
                                 real carrier_error_hz);
  real hz = loop_truth[channel].carrier_hz + carrier_error_hz;
  real phase = true_code_phase(channel, target * BlockSamples) + code_offset;
  real length = real'(chan_cfg[channel].code_length);
  phase = phase - length * $floor(phase / length);
  chan_cfg[channel].carrier_rate = hz_to_rate(hz);
  chan_cfg[channel].code_rate = 40'(longint'(chips_per_sample(hz) * 1099511627776.0));
  chan_cfg[channel].code_chip = int'($floor(phase));
  chan_cfg[channel].code_fraction = 32'(longint'((phase - $floor(phase)) * 4294967296.0));
endfunction

// Loop settings: FLL-assisted second-order PLL and a first-order DLL with
// carrier aiding. At 4,200 samples per dump the largest gain at shift 15
// (131,071) moves the rate by a sixteenth of a phase error per dump. PLL_K2
// (40,000 with shift 15) gives about 0.02 of the phase error per dump into
// the frequency integrator. The DLL gain is two thirds of the largest for
// SinBOC(1,1), whose discriminator is steeper. A data-only channel with
// 20-period bits takes PLL_K2 1,000, because its loop must stay damped at
// 10,510 samples per dump once the bits are integrated whole.
// AID_RATIO is 2.046e6 / 1575.42e6 times 2^23. Lock needs a filtered phase
// error below 4,000 (22 degrees) and C/N0 above 10 dB in the dump bandwidth.
function automatic void loop_settings(chan_kind_e kind, bit pilot,
                                      output logic [31:0] words[LoopSettingWords]);
  foreach (words[w]) words[w] = '0;
  words[LoopWordCtrl] = CtrlEnable | CtrlFll | CtrlAiding | (pilot ? CtrlPilot : 32'd0) |
      (32'd2 << 8) | (32'd1 << 12);
  words[LoopWordPllK1] = gain_word(131071, 15);
  words[LoopWordPllK2] = (kind == KindCa) ? gain_word(1000, 15) : gain_word(40000, 15);
  words[LoopWordFllK1] = gain_word(131071, 15);
  words[LoopWordDllK1] = (kind == KindE1) ? gain_word(87381, 15) : gain_word(131071, 15);
  words[LoopWordAidRatio] = 32'd10894;
  words[LoopWordLockThresh] = {16'd3000, 16'd4000};
  words[LoopWordCn0Thresh] = 32'd2560;
endfunction

// Shadows aimed at the signal and loop settings of a channel, then its START
task automatic loop_start(int channel, logic [31:0] words[LoopSettingWords], longint target,
                          real code_offset, real carrier_error_hz);
  loop_aim(channel, target, code_offset, carrier_error_hz);
  load_shadows(channel);
  loop_write_settings(channel, words);
  issue_command(channel, CMD_START, target);
endtask

// Channel's replica code phase at the start of the block after the last
// one it ran, against the signal
function automatic real loop_code_error(int channel);
  nco_state_t state = plan_state_at(tracker[channel].current, BlockSamples);
  longint index = (tracker[channel].current.block + 1) * BlockSamples;
  real replica = real'(state.code >> 40) + real'(state.code[39:0]) / 1099511627776.0;
  real error = replica - true_code_phase(channel, index);
  real length = real'(chan_cfg[channel].code_length);
  if (error > length / 2.0) error -= length;
  if (error < -length / 2.0) error += length;
  return error;
endfunction

// Early and late powers of the pilot in the design's dumps of one channel
int  centre_channel = -1;
real centre_early[$];
real centre_late[$];

function automatic real tap_power(logic signed [31:0] i, logic signed [31:0] q);
  return real'(i) * real'(i) + real'(q) * real'(q);
endfunction

always @(posedge core_clk) begin
  if (core_rst_n && dump_valid && int'(dump.channel) == centre_channel) begin
    centre_early.push_back(tap_power(dump.sums[TAP_PILOT_EARLY].i, dump.sums[TAP_PILOT_EARLY].q));
    centre_late.push_back(tap_power(dump.sums[TAP_PILOT_LATE].i, dump.sums[TAP_PILOT_LATE].q));
  end
end

// Mean late over mean early power of the last `count` dumps, within the
// centring bound of doc/test_plan.rst (Handoff centring)
localparam real CentreLow = 0.8;
localparam real CentreHigh = 1.25;

function automatic void check_centre(int count);
  real early = 0.0;
  real late = 0.0;
  int size = centre_early.size();
  if (size < count) begin
    fail($sformatf("ch%0d: %0d dumps, %0d needed for the centring check", centre_channel, size,
                   count));
    return;
  end
  for (int k = size - count; k < size; k++) begin
    early += centre_early[k];
    late += centre_late[k];
  end
  $display("ch%0d over the last %0d of %0d dumps: late over early power %0.3f", centre_channel,
           count, size, late / early);
  if (!(late >= CentreLow * early && late <= CentreHigh * early))
    fail($sformatf("ch%0d code loop off centre: late over early power %0.3f", centre_channel,
                   late / early));
endfunction

// Pull-in: 200 Hz and 0.3 chip off at the start, locked 2,600 blocks later.
// The SinBOC(1,1) code loop comes within 0.01 chip only about 2,000 blocks
// in, so its full run goes on to 3,400 blocks to have 20 settled dumps.
// One 1,023-chip period per dump (4,200 samples, 0.5 ms at the notional
// rate), 60 dB-Hz, loops on the pilot. The carrier loop and the BPSK code
// loop take shift 16, an eighth of a phase error per dump. With shift 15
// the loop has about 40 dumps for 200 Hz, too few for SinBOC(1,1), whose
// prompt is a tenth of its peak at 0.3 chip until the DLL has pulled in.
// The short run starts 50 Hz and 0.1 chip off, as after a handoff, and
// stops after 2,100 blocks (31 dumps), just past the 30 updates checked below.
task automatic test_loop_pullin(chan_kind_e kind, bit full);
  int channel = (kind == KindE1) ? 5 : 17 % NumChannels;
  int channels[$] = '{channel};
  real start_offset = full ? 0.3 : 0.1;
  real start_error_hz = full ? -200.0 : -50.0;
  int steps = full ? ((kind == KindE1) ? 17 : 13) : 7;
  int step_blocks = full ? 200 : 300;
  real offset = (seed % 2 == 1) ? start_offset : -start_offset;
  logic [31:0] words[LoopSettingWords];
  logic [31:0] status;
  logic [31:0] rate;
  logic slverr;
  longint now;
  longint target;
  real frequency_error;
  real code_error;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  centre_channel = channel;
  loop_add_channel(channel, kind, 1023, 1500.0 + real'($urandom % 1000), 50.0, 60.0);
  loop_settings(kind, 1'b1, words);
  words[LoopWordPllK1] = gain_word(131071, 16);
  words[LoopWordFllK1] = gain_word(131071, 16);
  if (kind == KindE5a) words[LoopWordDllK1] = gain_word(131071, 16);
  boot();
  loop_begin();
  load_code_ram(channel);
  load_patterns(channel);
  read_round_block(now);
  target = now + 8;
  loop_start(channel, words, target, offset, start_error_hz);
  wait_settled(channel);
  $display("%s channel %0d: code 1023 chips at %f chips/sample, carrier %f Hz, start %f Hz and %f chips off",
           (kind == KindE1) ? "SinBOC(1,1)" : "BPSK", channel, chips_per_sample(0.0),
           loop_truth[channel].carrier_hz, start_error_hz, offset);

  for (int step = 0; step < steps; step++) begin
    wait_fed(target + step_blocks * (step + 1));
    $display("block %0d: carrier error %7.2f Hz, code error %7.4f chips, LOOP_STATUS %0d%0d%0d",
             target + step_blocks * (step + 1),
             rate_to_hz(loop_pending_update[channel].rate) - loop_truth[channel].carrier_hz,
             loop_code_error(channel), bz_lm_status(loop_model, channel, LmStCodeLock),
             bz_lm_status(loop_model, channel, LmStFreqLock),
             bz_lm_status(loop_model, channel, LmStPhaseLock));
  end

  loop_quiesce();
  loop_check_state(channels, "pull-in");
  host_read(loop_addr(channel, LoopWordStatus), status, slverr);
  host_read(loop_addr(channel, LoopWordRate), rate, slverr);
  frequency_error = rate_to_hz(rate) - loop_truth[channel].carrier_hz;
  code_error = loop_code_error(channel);
  $display("after pull-in: LOOP_STATUS 0x%08h, carrier error %f Hz, code error %f chips", status,
           frequency_error, code_error);
  if (!status[0] || !status[2])
    fail($sformatf("no PHASE_LOCK and CODE_LOCK after pull-in: LOOP_STATUS 0x%08h", status));
  if (frequency_error > 30.0 || frequency_error < -30.0)
    fail($sformatf("carrier %f Hz off after pull-in", frequency_error));
  if (code_error > 0.1 || code_error < -0.1)
    fail($sformatf("code %f chips off after pull-in", code_error));
  check_centre(20);
  require(loop_updates_matched >= 30, "updates of a pull-in");
  require(loop_updates_applied >= 30, "updates applied by jobs");
  finish_checks(30, 10);
endtask

// Every channel dumps on the same sample: equal code phases and rates, and no
// DLL, so the code rates stay equal. 255-chip codes (16 blocks a period).
task automatic test_loop_e128_all48();
  int channels[$];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  longint end_counts[longint];
  int full_rounds = 0;
  int waiting = 0;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  for (int c = 0; c < NumChannels; c++) begin
    loop_add_channel(c, chan_kind_e'(c % 2 == 0 ? KindE1 : KindE5a), 255,
                     -3000.0 + 125.0 * real'(c), 40.0, 48.0);
    channels.push_back(c);
  end
  boot();
  loop_begin();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
  end
  read_round_block(now);
  target = now + 40;
  foreach (channels[k]) begin
    int channel = channels[k];
    loop_settings(KindE5a, channel % 3 != 0, words);
    words[LoopWordCtrl] &= ~CtrlAiding;
    words[LoopWordDllK1] = '0;
    loop_aim(channel, target, 0.0, 40.0);
    chan_cfg[channel].code_rate = chan_cfg[0].code_rate;
    chan_cfg[channel].code_chip = chan_cfg[0].code_chip;
    chan_cfg[channel].code_fraction = chan_cfg[0].code_fraction;
    load_shadows(channel);
    loop_write_settings(channel, words);
  end
  foreach (channels[k]) issue_command(channels[k], CMD_START, target);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_fed(target + 220);

  for (int c = 0; c < NumChannels; c++) begin
    if (dumps_per_channel[c] < 10) fail($sformatf("ch%0d made %0d dumps", c, dumps_per_channel[c]));
    foreach (loop_dump_cycle[c][ending]) end_counts[ending]++;
  end
  foreach (end_counts[ending])
    if (end_counts[ending] == NumChannels) full_rounds++;
  $display("%0d dump samples shared by all 48 channels", full_rounds);
  require(full_rounds >= 10, "rounds in which all 48 channels dump on the same sample");

  loop_quiesce();
  loop_check_state(channels, "all 48");
  for (int c = 0; c < NumChannels; c++) waiting += int'(loop_pending_valid[c]);
  require(loop_updates_matched >= 10 * NumChannels, "updates of every channel");
  if (loop_updates_applied + waiting != loop_updates_matched || loop_updates_stale != 0 ||
      loop_updates_overridden != 0)
    fail($sformatf("%0d updates applied by jobs and %0d still waiting for their block, %0d made",
                   loop_updates_applied, waiting, loop_updates_matched));
  finish_checks(10 * NumChannels, 10);
endtask

// SETTINGS with new gains and lengths in the middle of an integration
task automatic test_loop_settings_mid();
  int channels[$] = '{9, 34};
  chan_kind_e kinds[2] = '{KindE1, KindE5a};
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  longint epoch_block;
  int epoch_offset;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  foreach (channels[k]) loop_add_channel(channels[k], kinds[k], 255, 800.0 * real'(k + 1),
                                         20.0 * real'(k + 1), 55.0);
  boot();
  loop_begin();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
  end
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(kinds[k], k == 0, words);
    words[LoopWordCtrl][3:2] = (k == 0) ? 2'd1 : 2'd0;
    loop_start(channels[k], words, target, 0.1, 50.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(120);

  for (int step = 0; step < 3; step++) begin
    foreach (channels[k]) begin
      int channel = channels[k];
      loop_settings(kinds[k], (k + step) % 2 == 0, words);
      words[LoopWordCtrl][3:2] = 2'(step + k);
      if (step != 1) words[LoopWordCtrl] |= CtrlPllThird | CtrlDllSecond;
      words[LoopWordCtrl][17:16] = 2'(step);
      words[LoopWordPllK1] = gain_word(131072 + 40000 * step, 15 - step);
      words[LoopWordPllK2] = gain_word(20000 * (step + 1), 15);
      words[LoopWordPllK3] = gain_word(300 * (step + 1), 10);
      words[LoopWordFllK1] = gain_word(100000, 15);
      words[LoopWordFllK2] = gain_word(500, 12);
      words[LoopWordDllK2] = gain_word(2000, 8);
      words[LoopWordExtAiding] = 32'(signed'(step * 37 - 40));
      loop_write_settings(channel, words);
      chan_cfg[channel].data_length = 1 + (step + k) % 3;
      chan_cfg[channel].pilot_length = 2 + step;
      write_channel_word(channel, WordIntegration, {
                         8'(chan_cfg[channel].pilot_sec_length),
                         8'(chan_cfg[channel].data_sec_length), 3'd0,
                         5'(chan_cfg[channel].pilot_length), 3'd0,
                         5'(chan_cfg[channel].data_length)});
      read_round_block(now);
      predict_epoch(channel, now + 4, epoch_block, epoch_offset);
      issue_command(channel, CMD_SETTINGS, epoch_block + 5);
      loop_write(channel, LoopWordPllK1, 32'd1, 1'b1);
    end
    foreach (channels[k]) wait_settled(channels[k]);
    wait_rounds(150);
  end

  foreach (channels[k])
    if (last_dump[channels[k]].settings_generation < 3)
      fail($sformatf("ch%0d settings generation %0d after three SETTINGS", channels[k],
                     last_dump[channels[k]].settings_generation));
  loop_quiesce();
  loop_check_state(channels, "settings_mid");
  require(loop_updates_matched >= 40, "updates around the SETTINGS");
  finish_checks(40, 3);
endtask

// Restart on another satellite within three blocks of a dump. The update of
// that dump applies two blocks after it, so a START at one or two blocks, or a
// STOP before it, must drop it, while a START at three blocks lets it apply.
task automatic test_loop_restart();
  int channels[$] = '{2, 15, 28, 41, 7};
  int stop_block[$] = '{0, 1, 0, 2, 0};
  int start_block[$] = '{1, 2, 2, 3, 3};
  chan_cfg_t second_cfg[NumChannels];
  loop_truth_t second_truth[NumChannels];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  longint stale_before;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  foreach (channels[k]) begin
    int channel = channels[k];
    loop_add_channel(channel, chan_kind_e'((k + 1) % 2), 255, -700.0 * real'(k + 1),
                     100.0 + 10.0 * real'(k), 55.0);
    chan_cfg[channel].data_base = 4096 + 512 * k;
    chan_cfg[channel].pilot_base = chan_cfg[channel].data_base + 256;
    second_cfg[channel] = chan_cfg[channel];
    second_truth[channel] = loop_truth[channel];
    loop_add_channel(channel, chan_kind_e'(k % 2), 255, 500.0 * real'(k), 30.0 * real'(k), 55.0);
    chan_cfg[channel].data_base = 512 * k;
    chan_cfg[channel].pilot_base = chan_cfg[channel].data_base + 256;
  end
  boot();
  loop_begin();

  // The next satellite's codes go in while the RAM is still writable
  foreach (channels[k]) begin
    int channel = channels[k];
    chan_cfg_t first_cfg = chan_cfg[channel];
    chan_cfg[channel] = second_cfg[channel];
    load_code_ram(channel);
    chan_cfg[channel] = first_cfg;
    load_code_ram(channel);
    load_patterns(channel);
  end
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(chan_kind_e'(k % 2), k % 2 == 0, words);
    loop_start(channels[k], words, target, 0.05, 30.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(60);
  stale_before = loop_updates_stale;

  foreach (channels[k]) begin
    int channel = channels[k];
    longint dump_block;
    int epoch_offset;
    logic [3:0] old_generation = expected_generation[channel];

    read_round_block(now);
    predict_epoch(channel, now + 6, dump_block, epoch_offset);
    chan_cfg[channel] = second_cfg[channel];
    loop_truth[channel] = second_truth[channel];
    loop_settings(chan_kind_e'((k + 1) % 2), k % 2 == 1, words);
    loop_aim(channel, dump_block + start_block[k], 0.1, -50.0);
    load_shadows(channel);
    loop_write_settings(channel, words);
    if (stop_block[k] != 0) begin
      issue_command(channel, CMD_STOP, dump_block + stop_block[k]);
      wait_fed(dump_block + stop_block[k]);
    end
    issue_command(channel, CMD_START, dump_block + start_block[k]);
    wait_settled(channel);
    if (expected_generation[channel] != old_generation + 4'd1)
      fail($sformatf("ch%0d restart did not apply", channel));
    require(exp_dump_blocks[channel].exists(dump_block),
            $sformatf("ch%0d dump just before the restart", channel));
    wait_rounds(2);
  end

  wait_rounds(100);
  foreach (channels[k]) begin
    int channel = channels[k];
    int generation = int'(expected_generation[channel]);
    if (dumps_by_generation[channel][generation] < 3)
      fail($sformatf("ch%0d made %0d dumps in generation %0d", channel,
                     dumps_by_generation[channel][generation], generation));
  end
  $display("%0d updates of the old generations dropped", loop_updates_stale - stale_before);
  require(loop_updates_stale - stale_before >= 4, "updates of the old generation dropped");
  loop_quiesce();
  loop_check_state(channels, "restart");
  finish_checks(60, 5);
endtask

// Sample clock above spec with loops on: rounds fall behind and coast, and a
// dump with more than a quarter of its blocks coasted is held
task automatic test_loop_coast();
  int channels[$] = '{0, 13, 26, 39};
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  foreach (channels[k])
    loop_add_channel(channels[k], chan_kind_e'(k % 2), 255, 600.0 * real'(k), 10.0 * real'(k),
                     55.0);
  boot();
  loop_begin();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
  end
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(chan_kind_e'(k % 2), k < 2, words);
    loop_start(channels[k], words, target, 0.05, 20.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(60);

  sample_half_ps = 4600;
  repeat (130 * 384) @(posedge core_clk);
  sample_half_ps = 6667;
  wait_rounds(200);

  $display("coasted rounds %0d, coasted dumps %0d, held loop dumps %0d", coast_rounds_seen,
           coasted_dumps, loop_model_held);
  require(coast_rounds_seen > 0, "coasted rounds");
  require(loop_model_held > 0, "held loop dumps");
  require(loop_updates_matched >= 20, "updates around the coasting");
  loop_quiesce();
  loop_check_state(channels, "coast");
  finish_checks(20, 3);
endtask

// A saturated gap stops every loop channel in band. In the gap block a
// SETTINGS brings new loop gains and an idle channel starts with loops on,
// so its job carries both the start and the stop flag.
task automatic test_loop_time_lost();
  int channels[$] = '{3, 16, 29, 42};
  int settings_channel = 16;
  int idle_channel = 30;
  int all[$];
  logic [31:0] words[LoopSettingWords];
  longint now;
  longint target;
  longint block;

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  foreach (channels[k])
    loop_add_channel(channels[k], chan_kind_e'(k % 2), 255, 400.0 * real'(k), 5.0 * real'(k),
                     55.0);
  loop_add_channel(idle_channel, KindE1, 255, 900.0, 7.0, 55.0);
  boot();
  loop_begin();
  all = channels;
  all.push_back(idle_channel);
  foreach (all[k]) begin
    load_code_ram(all[k]);
    load_patterns(all[k]);
  end
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(chan_kind_e'(k % 2), k % 2 == 0, words);
    loop_start(channels[k], words, target, 0.05, 20.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(60);

  // Commands for the block that the gap will start in
  wait_beat(newest_block * BlockSamples + 70);
  block = newest_block + 3;
  loop_settings(KindE5a, 1'b0, words);
  words[LoopWordPllK1] = gain_word(100000, 14);
  loop_write_settings(settings_channel, words);
  issue_command(settings_channel, CMD_SETTINGS, block);
  loop_settings(KindE1, 1'b1, words);
  loop_aim(idle_channel, block, 0.0, 0.0);
  load_shadows(idle_channel);
  loop_write_settings(idle_channel, words);
  issue_command(idle_channel, CMD_START, block);
  require(last_round_block < block, "commands written before the round of the gap block");
  wait_beat(block * BlockSamples + 4);
  overflow_fifo(65535 + 256);

  // Let the stream finish the gap, then hold it while the rounds coast
  repeat (4096) @(posedge core_clk);
  sample_run = 1'b0;
  require(block_info.exists(block) && block_info[block].time_lost, "time_lost on the gap block");
  while (last_round_block < newest_block) @(posedge core_clk);
  sample_run = 1'b1;
  wait_rounds(10);
  require(applied_count[idle_channel][CMD_START] == 1, "START in the gap block");
  require(applied_count[settings_channel][CMD_SETTINGS] == 1, "SETTINGS in the gap block");
  loop_quiesce();
  loop_check_state(all, "after the gap");
  foreach (all[k])
    if (bz_lm_status(loop_model, all[k], LmStCn0) != 64'hFFFF_FFFF_FFFF_8000)
      fail($sformatf("ch%0d: model CN0 not at -32768 after the time_lost stop", all[k]));

  // Loops start afresh
  sample_run = 1'b1;
  wait_rounds(4);
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(chan_kind_e'(k % 2), k % 2 == 1, words);
    loop_start(channels[k], words, target, -0.05, -20.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(100);
  require(loop_updates_matched >= 28, "updates before and after the gap");
  loop_quiesce();
  loop_check_state(all, "restart after the gap");
  finish_checks(28, 3);
endtask

// First design update of a channel from a dump that ended in or after a
// given block, so computed after a RATES there
longint             first_after_block[NumChannels];
bit                 first_after_seen[NumChannels];
logic signed [31:0] first_after_rate[NumChannels];

initial foreach (first_after_block[c]) first_after_block[c] = -1;

always @(posedge core_clk) begin
  if (core_rst_n && loop_update_valid) begin
    automatic int channel = int'(loop_update.channel);
    if (first_after_block[channel] >= 0 && !first_after_seen[channel] &&
        longint'(loop_update.apply_index) - ApplyDelay >= first_after_block[channel] * BlockSamples) begin
      first_after_seen[channel] = 1'b1;
      first_after_rate[channel] = loop_update.rate;
    end
  end
end

// RATES to channels whose loops run, one per slice, placed so that the
// update of the dump before it is due in the RATES block, in the block after
// it, or in neither. The next update keeps the command's rates plus the
// loop's own small correction. A fourth channel is steered with its loop off
// and then handed to the loop by SETTINGS, which starts from the RATES seed.
task automatic test_loop_rates();
  int channels[$] = '{5, 17, 30, 43};
  int after_epoch[$] = '{2, 1, 8, 2};
  logic [31:0] words[LoopSettingWords];
  logic signed [31:0] steered[4];
  longint now;
  longint target;
  longint rates_block[4];
  longint epoch_block;
  int epoch_offset;
  int step = 32'(hz_to_rate(200.0));

  siggen = bz_sg_new(seed, LoopSampleRate, 2.0);
  loop_index_probe = 1'b1;
  foreach (channels[k])
    loop_add_channel(channels[k], KindE5a, 255, 600.0 * real'(k + 1), 10.0 * real'(k + 1), 55.0);
  boot();
  loop_begin();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
  end
  read_round_block(now);
  target = now + 10;
  foreach (channels[k]) begin
    loop_settings(KindE5a, 1'b0, words);
    if (k == 3) words[LoopWordCtrl][0] = 1'b0;
    loop_start(channels[k], words, target, 0.05, 5.0);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(200);

  // Each channel moved 200 Hz up from the rate it runs at
  foreach (channels[k]) begin
    int channel = channels[k];
    logic [31:0] rate;
    logic [39:0] code_rate;
    read_round_block(now);
    predict_epoch(channel, now + 6, epoch_block, epoch_offset);
    rates_block[k] = epoch_block + after_epoch[k];
    rate = (k == 3) ? chan_cfg[channel].carrier_rate : tracker[channel].current.start.rate;
    code_rate = tracker[channel].current.start.code_rate;
    steered[k] = rate + step;
    write_channel_word(channel, WordCarrierRate, steered[k]);
    write_channel_word(channel, WordCodeRateLo, code_rate[31:0]);
    write_channel_word(channel, WordCodeRateHi, {24'd0, code_rate[39:32]});
    issue_command(channel, CMD_RATES, rates_block[k], 17);
    first_after_seen[channel] = 1'b0;
    first_after_block[channel] = rates_block[k];
  end
  foreach (channels[k]) wait_settled(channels[k]);

  // The loop of the fourth channel on from a later block
  loop_settings(KindE5a, 1'b0, words);
  loop_write_settings(channels[3], words);
  read_round_block(now);
  issue_command(channels[3], CMD_SETTINGS, now + 4);
  wait_settled(channels[3]);

  // The first update after each mark stays near the steered rate
  wait_rounds(40);
  foreach (channels[k]) begin
    int channel = channels[k];
    longint distance = longint'(first_after_rate[channel]) - longint'(steered[k]);
    $display("ch%0d: RATES at block %0d to %0d, first update after it %0d (%0d off)", channel,
             rates_block[k], steered[k], first_after_rate[channel], distance);
    require(first_after_seen[channel], $sformatf("ch%0d made no update after the RATES", channel));
    if (distance > step / 8 || distance < -step / 8)
      fail($sformatf("ch%0d first update %0d is %0d from the steered %0d", channel,
                     first_after_rate[channel], distance, steered[k]));
    first_after_block[channel] = -1;
  end

  wait_rounds(100);
  loop_quiesce();
  loop_check_state(channels, "rates");
  $display("%0d model updates dropped by RATES", loop_updates_overridden);
  require(loop_updates_overridden >= 2, "no pending update met a RATES");
  require(loop_updates_matched >= 40, "updates around the RATES");
  finish_checks(40, 3);
endtask
