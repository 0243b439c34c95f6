// Monitors and scoreboard of the tracking bench

// Period powers of a component in the dump record
function automatic void dump_set_powers(ref bz_dump_t record, input bit pilot, input longint sum_i,
                                        input longint sum_q, input longint unsigned power);
  if (pilot) begin
    record.pilot_power.narrow_i = 23'(sum_i);
    record.pilot_power.narrow_q = 23'(sum_q);
    record.pilot_power.wide = 40'(power);
  end else begin
    record.data_power.narrow_i = 23'(sum_i);
    record.data_power.narrow_q = 23'(sum_q);
    record.data_power.wide = 40'(power);
  end
endfunction

function automatic void dump_get_powers(input bz_dump_t record, input bit pilot,
                                        output longint sum_i, output longint sum_q,
                                        output longint unsigned power);
  bz_period_power_t field = pilot ? record.pilot_power : record.data_power;
  sum_i = longint'(field.narrow_i);
  sum_q = longint'(field.narrow_q);
  power = 64'(field.wide);
endfunction

typedef struct {
  bit     epoch;
  int     epoch_offset;
  bit     erased;
  bit     lost;
  bit     time_lost;
  int     run_index;
  longint cycle;
} block_info_t;

typedef struct {
  longint             block;
  bit                 active;
  logic         [3:0] generation;
  bit                 start;
  bit                 stop;
  bit                 coasted;
  bit                 settings;
  bit                 sync;
  bit                 code_epoch;
  int                 code_epoch_offset;
  logic        [31:0] period;
  logic signed [15:0] sums[2][NumTaps][2];
} exp_psum_t;

typedef struct {
  longint  block;
  bz_nco_t nco;
} exp_latch_t;

typedef struct {
  bz_dump_t dump;
  longint   block;
} exp_dump_t;

// Samples and descriptors seen in the core
bz_iq_t      sample_store[longint];
block_info_t block_info  [longint];
longint      newest_block = -1;

// Round sequencing
int          slot_next = 0;
longint      round_block;
longint      round_start_cycle;
longint      last_job_cycle;
longint      last_round_block = -1;
int          round_mode;
int          expected_mode;
longint      rounds_seen = 0;
longint      coast_rounds_seen = 0;
longint      track_rounds_seen = 0;
longint      max_round_cycles = 0;
longint      job_cycle  [NumChannels];
longint      fed_block = -1;
bit          check_coast_rule = 1'b1;

// Records
exp_psum_t   exp_psum_q  [NumChannels][$];
bz_psum_t    dut_psum_q  [NumChannels][$];
exp_latch_t  exp_latch_q [NumChannels][$];
bz_latch_t   dut_latch_q [NumChannels][$];
exp_dump_t   exp_dump_q  [NumChannels][$];
exp_dump_t   quiet_dump_q[NumChannels][$];
bz_dump_t    dut_dump_q  [NumChannels][$];
longint      dut_dump_round_q[NumChannels][$];
bz_dump_t    dut_quiet_q [NumChannels][$];
bit          quiet_channel[NumChannels];
longint      dumps_matched = 0;
longint      psums_matched = 0;
longint      coasted_psums_matched[NumChannels];
longint      latches_matched = 0;
longint      quiet_matched = 0;
longint      dumps_per_channel[NumChannels];
bz_dump_t    last_dump [NumChannels];
bit          dump_blocks[NumChannels][longint];
int unsigned wiped_dumps[NumChannels];
int unsigned coasted_dumps = 0;

longint      job_block [NumChannels];
longint      time_lost_stops = 0;
longint      exp_dump_blocks[NumChannels][longint];
bit          check_windows = 1'b0;
longint      window_checks = 0;
longint      window_failures = 0;

// Catch-up after a gap: rounds start for blocks with at most one newer
// descriptor waiting
longint      gap_end_cycle = -1;
longint      gap_end_round = 0;
longint      gap_last_block = -1;
longint      catchup_cycle = -1;
longint      catchup_block = -1;
longint      catchup_rounds = 0;
longint      last_erased_block = -1;
longint      max_queue_after_catchup = 0;
longint      max_round_queue = 0;
longint      last_epoch_index = -1;
bit          dut_coasted_end[NumChannels][longint];
int unsigned dumps_by_generation[NumChannels][16];
longint      worst_round_block = -1;

logic        [3:0] expected_generation[NumChannels];
bz_spacing_t       expected_spacing[NumChannels];

// Registers the running channel was started with
logic        [31:0] shadow_at_start[NumChannels][ChannelWords];

// Code settings in the job context, as loaded by the last START
function automatic void check_job_context(string where, bz_slot_job_t slot_job,
                                          logic [31:0] regs[ChannelWords]);
  bz_code_cfg_t code = slot_job.ctx.code;
  check_eq({where, " ctx.active"}, slot_job.ctx.active, 1'b1);
  check_eq({where, " ctx.generation"}, slot_job.ctx.generation, expected_generation[slot_job.channel]);
  check_eq({where, " ctx.code_length"}, code.code_length, regs[WordCode][13:0]);
  check_eq({where, " ctx.data_lfsr"}, code.data_lfsr, regs[WordCode][16]);
  check_eq({where, " ctx.pilot_lfsr"}, code.pilot_lfsr, regs[WordCode][17]);
  check_eq({where, " ctx.data_base"}, code.data_base, regs[WordRamBase][12:0]);
  check_eq({where, " ctx.pilot_base"}, code.pilot_base, regs[WordRamBase][28:16]);
  check_eq({where, " ctx.data_subcarrier"}, code.data_subcarrier, regs[WordDataSub]);
  check_eq({where, " ctx.pilot_subcarrier"}, code.pilot_subcarrier, regs[WordPilotSub]);
  check_eq({where, " ctx.data_lfsr_cfg"}, code.data_lfsr_cfg, {
           regs[WordDataTaps][15:0], regs[WordDataTaps][31:16], regs[WordDataInit][15:0],
           regs[WordDataInit][31:16], regs[WordStages][3:0], regs[WordStages][7:4]});
  check_eq({where, " ctx.pilot_lfsr_cfg"}, code.pilot_lfsr_cfg, {
           regs[WordPilotTaps][15:0], regs[WordPilotTaps][31:16], regs[WordPilotInit][15:0],
           regs[WordPilotInit][31:16], regs[WordStages][11:8], regs[WordStages][15:12]});
  check_eq({where, " ctx.spacing"}, slot_job.ctx.spacing, expected_spacing[slot_job.channel]);
endfunction


function automatic void clear_records(bit reset_only = 1'b0);
  for (int c = 0; c < NumChannels; c++) begin
    exp_psum_q[c].delete();
    dut_psum_q[c].delete();
    exp_latch_q[c].delete();
    dut_latch_q[c].delete();
    exp_dump_q[c].delete();
    quiet_dump_q[c].delete();
    dut_dump_q[c].delete();
    dut_dump_round_q[c].delete();
    exp_dump_blocks[c].delete();
    rate_sum[c].active = 1'b0;
    dut_quiet_q[c].delete();
    tracker[c] = '{default: '0};
    pending[c].valid = 1'b0;
    pending[c].target = '0;
    bench_active[c] = 1'b0;
    if (!reset_only) quiet_channel[c] = 1'b0;
    expected_generation[c] = '0;
    dumps_per_channel[c] = 0;
    coasted_psums_matched[c] = 0;
    refused_count[c] = 0;
    wiped_dumps[c] = 0;
    job_cycle[c] = 0;
    for (int op = 0; op < 8; op++) applied_count[c][op] = 0;
    dump_blocks[c].delete();
    dut_coasted_end[c].delete();
    for (int g = 0; g < 16; g++) dumps_by_generation[c][g] = 0;
  end
  sample_store.delete();
  block_info.delete();
  newest_block = -1;
  slot_next = 0;
  last_round_block = -1;
  fed_block = -1;
endfunction

// Beats and descriptors
always @(posedge core_clk) begin
  if (core_rst_n && beat_valid) sample_store[longint'(beat.index)] = beat.iq;

  if (core_rst_n && desc_valid) begin
    automatic longint first = longint'(desc.block);
    for (int k = 0; k < int'(desc.count); k++) begin
      block_info_t info;
      info.epoch = desc.epoch && (int'(desc.epoch_offset) / BlockSamples == k);
      info.epoch_offset = int'(desc.epoch_offset) % BlockSamples;
      info.erased = desc.erased;
      info.lost = desc.lost;
      info.time_lost = desc.time_lost;
      info.run_index = k;
      info.cycle = cycle;
      if (first + k != newest_block + 1 && newest_block >= 0)
        fail($sformatf("descriptor for block %0d after block %0d", first + k, newest_block));
      block_info[first+k] = info;
      newest_block = first + k;
      if (info.erased) last_erased_block = first + k;
      if (info.epoch) last_epoch_index = (first + k) * BlockSamples + info.epoch_offset;
    end
  end
end

// Blocks newer than `block` whose descriptors had arrived by cycle `when`
function automatic longint newer_blocks(longint block, longint when);
  longint newest = newest_block;
  while (newest > block && block_info.exists(newest) && block_info[newest].cycle > when) newest--;
  return (newest > block) ? newest - block : 0;
endfunction

// Pending command at the prefetch of `block`. Returns the applied opcode or 0.
function automatic int resolve_command(int channel, longint block);
  command_t command = pending[channel];
  int distance;
  if (!command.valid || command.written >= job_cycle[channel]) return 0;
  distance = int'(command.target - block[31:0]);

  // The first block of a time_lost run refuses a START still waiting for a
  // later block
  if (distance > 0 && command.opcode == CMD_START && block_info.exists(block) &&
      block_info[block].time_lost && block_info[block].run_index == 0) begin
    pending[channel].valid = 1'b0;
    rejected_count++;
    refused_count[channel]++;
    return 0;
  end
  if (distance > 0) return 0;
  pending[channel].valid = 1'b0;
  if (distance < 0) begin
    rejected_count++;
    return 0;
  end
  if (command.opcode != CMD_START && !bench_active[channel]) begin
    rejected_count++;
    return 0;
  end
  applied_count[channel][command.opcode]++;
  return command.opcode;
endfunction

function automatic void check_job(bz_slot_job_t slot_job, longint block);
  int channel = int'(slot_job.channel);
  int opcode;
  bit lost_stop;
  bit loop_change;
  command_t command;
  string where;

  where = $sformatf("job ch%0d block %0d", channel, block);
  job_cycle[channel] = cycle;
  job_block[channel] = block;
  command = pending[channel];
  opcode = resolve_command(channel, block);

  // A time_lost run stops the channel at its first block, after the command
  // of that block, in band like a host stop
  lost_stop = block_info.exists(block) && block_info[block].time_lost &&
      block_info[block].run_index == 0 &&
      (opcode == CMD_START || (bench_active[channel] && opcode != CMD_STOP));
  if (lost_stop) time_lost_stops++;

  check_eq({where, " start"}, slot_job.start, opcode == CMD_START);
  check_eq({where, " stop"}, slot_job.stop, opcode == CMD_STOP || lost_stop);
  loop_change = loop_rate_due(channel, block, opcode, lost_stop);
  check_eq({where, " rate_update"}, slot_job.rate_update, opcode == CMD_RATES || loop_change);
  check_eq({where, " rates"}, slot_job.rates, opcode == CMD_RATES);
  check_eq({where, " settings"}, slot_job.settings, opcode == CMD_SETTINGS);
  check_eq({where, " sync"}, slot_job.sync, opcode == CMD_SYNC);

  if (opcode == CMD_START) begin
    bench_active[channel] = 1'b1;
    expected_generation[channel]++;
  end
  if (opcode == CMD_START || opcode == CMD_SETTINGS)
    expected_spacing[channel] = {
      command.regs[WordSpacing][6:0], command.regs[WordSpacing][14:8],
      command.regs[WordSpacing][22:16]};
  if (opcode == CMD_STOP || lost_stop) bench_active[channel] = 1'b0;
  loop_job(channel, block, opcode, lost_stop, command.regs);
  sync_job(channel, opcode, lost_stop, command.regs);

  if (!bench_active[channel]) begin
    check_eq({where, " mode"}, slot_job.mode, SLOT_IDLE);
    tracker[channel].active = 1'b0;
    rate_sum[channel].active = 1'b0;
    return;
  end

  if (slot_job.mode == SLOT_IDLE) begin
    fail({where, ": idle job for an active channel"});
    tracker[channel].active = 1'b0;
    return;
  end
  if (round_mode == 0) round_mode = int'(slot_job.mode);
  else if (round_mode != int'(slot_job.mode))
    fail($sformatf("%s: mode %0d in a round of mode %0d", where, slot_job.mode, round_mode));
  if (expected_mode != 0 && int'(slot_job.mode) != expected_mode)
    fail($sformatf("%s: mode %0d, coasting rules give %0d", where, slot_job.mode, expected_mode));

  check_eq({where, " epoch"}, slot_job.epoch, block_info[block].epoch);
  if (block_info[block].epoch)
    check_eq({where, " epoch_offset"}, slot_job.epoch_offset, block_info[block].epoch_offset);

  // Settings carried by the job
  if (opcode == CMD_SETTINGS)
    check_eq({where, " integ_cfg"}, slot_job.integ_cfg, {
             command.regs[WordIntegration][4:0], command.regs[WordIntegration][12:8],
             command.regs[WordIntegration][23:16], command.regs[WordIntegration][31:24]});
  if (opcode == CMD_SYNC)
    check_eq({where, " sync_set"}, slot_job.sync_set, {
             command.regs[WordSync][6:0], command.regs[WordSync][8],
             command.regs[WordSync][22:16], command.regs[WordSync][24]});
  if (opcode == CMD_START) shadow_at_start[channel] = command.regs;
  check_job_context(where, slot_job, shadow_at_start[channel]);

  // NCO tracker: every block is consumed once, in order
  if (opcode == CMD_START) begin
    tracker[channel] = '{default: '0};
    tracker[channel].active = 1'b1;
    tracker[channel].current.block = block;
    tracker[channel].current.start = start_state(command.regs);
    sum_start(channel, block, command.regs);
  end else begin
    if (!tracker[channel].active || tracker[channel].current.block != block - 1) begin
      fail($sformatf("%s: channel tracker at block %0d", where, tracker[channel].current.block));
    end
    tracker[channel].previous = tracker[channel].current;
    tracker[channel].has_previous = 1'b1;
    tracker[channel].current.block = block;
    tracker[channel].current.start = plan_state_at(tracker[channel].previous, BlockSamples);
    tracker[channel].current.change = 1'b0;
  end
  check_eq({where, " ctx.nco"}, slot_job.ctx.nco, nco_pack(tracker[channel].current.start));
  if (rate_sum[channel].active) begin
    check_eq({where, " ctx.nco against the start and the sum of the rates"}, slot_job.ctx.nco,
             sum_state(channel, block * BlockSamples, 1'b0));
    sum_job_checks++;
  end
  if (check_windows && !slot_job.start) check_code_windows(where, slot_job);

  if (opcode == CMD_RATES) begin
    logic signed [31:0] new_rate = command.regs[WordCarrierRate];
    logic [39:0] new_code_rate = {command.regs[WordCodeRateHi][7:0], command.regs[WordCodeRateLo]};
    check_eq({where, " rate_offset"}, slot_job.rate_offset, command.offset);
    check_eq({where, " new_rate"}, slot_job.new_rate, new_rate);
    check_eq({where, " new_code_rate"}, slot_job.new_code_rate, new_code_rate);
    tracker[channel].current.change = 1'b1;
    tracker[channel].current.change_offset = command.offset;
    tracker[channel].current.new_rate = new_rate;
    tracker[channel].current.new_code_rate = new_code_rate;
    sum_change(channel, block * BlockSamples + command.offset, new_rate, new_code_rate);
    loop_rates(channel, new_rate, new_code_rate);
  end
  if (loop_change) loop_rate_apply(where, slot_job);
endfunction


// Model round for the block of the round that just issued its last job
function automatic void feed_model(chandle handle, longint block, int mode, bit quiet);
  block_info_t info = block_info[block];

  for (int k = 0; k < BlockSamples; k++) begin
    longint index = block * BlockSamples + k;
    int i_value = 0;
    int q_value = 0;
    if (sample_store.exists(index)) begin
      i_value = int'(sample_store[index].i);
      q_value = int'(sample_store[index].q);
    end else if (mode == TmModeTrack) begin
      fail($sformatf("block %0d tracked without sample %0d in the core", block, index));
    end
    bz_tm_sample(handle, k, i_value, q_value);
  end
  void'(bz_tm_block(handle, longint'(block), mode, int'(info.epoch), info.epoch_offset,
                      int'(info.time_lost), info.run_index));

  while (bz_tm_dump_next(handle, -1)) begin
    exp_dump_t expected;
    int channel = int'(bz_tm_dump(handle, DumpChannel));
    expected.block = longint'(bz_tm_dump(handle, DumpBlock));
    expected.dump.channel = ChanBits'(channel);
    expected.dump.generation = GenBits'(bz_tm_dump(handle, DumpGeneration));
    expected.dump.settings_generation = 8'(bz_tm_dump(handle, DumpSettingsGeneration));
    expected.dump.data_end = 1'(bz_tm_dump(handle, DumpDataEnd));
    expected.dump.pilot_end = 1'(bz_tm_dump(handle, DumpPilotEnd));
    expected.dump.data_length = IntegLengthBits'(bz_tm_dump(handle, DumpDataLength));
    expected.dump.pilot_length = IntegLengthBits'(bz_tm_dump(handle, DumpPilotLength));
    expected.dump.data_wiped = 1'(bz_tm_dump(handle, DumpDataWiped));
    expected.dump.pilot_wiped = 1'(bz_tm_dump(handle, DumpPilotWiped));
    expected.dump.coasted = 8'(bz_tm_dump(handle, DumpCoasted));
    expected.dump.end_coasted = 1'(bz_tm_dump(handle, DumpEndCoasted));
    expected.dump.end_index = bz_tm_dump(handle, DumpEndIndex);
    expected.dump.period = 32'(bz_tm_dump(handle, DumpPeriod));
    for (int t = 0; t < NumTaps; t++) begin
      expected.dump.sums[t].i = bz_tm_dump_sum(handle, t, 0);
      expected.dump.sums[t].q = bz_tm_dump_sum(handle, t, 1);
    end
    for (int pilot = 0; pilot < 2; pilot++) begin
      int field = pilot ? DumpPilotNi : DumpDataNi;
      dump_set_powers(expected.dump, pilot[0], longint'(bz_tm_dump(handle, field)),
                      longint'(bz_tm_dump(handle, field + 1)), bz_tm_dump(handle, field + 2));
    end
    if (quiet) begin
      if (quiet_channel[channel]) begin
        quiet_dump_q[channel].push_back(expected);
        compare_quiet(channel);
      end
    end else begin
      exp_dump_q[channel].push_back(expected);
      exp_dump_blocks[channel][expected.block] = 1'b1;
      compare_dumps(channel);
      loop_dump(expected.dump);
      sync_dump(expected.dump);
    end
  end
  if (quiet) return;

  for (int channel = 0; channel < NumChannels; channel++) begin
    exp_psum_t expected;
    expected.block = longint'(bz_tm_psum(handle, channel, PsumBlock));
    expected.active = 1'(bz_tm_psum(handle, channel, PsumActive));
    expected.generation = 4'(bz_tm_psum(handle, channel, PsumGeneration));
    expected.start = 1'(bz_tm_psum(handle, channel, PsumStart));
    expected.stop = 1'(bz_tm_psum(handle, channel, PsumStop));
    expected.coasted = 1'(bz_tm_psum(handle, channel, PsumCoasted));
    expected.settings = 1'(bz_tm_psum(handle, channel, PsumSettings));
    expected.sync = 1'(bz_tm_psum(handle, channel, PsumSync));
    expected.code_epoch = 1'(bz_tm_psum(handle, channel, PsumCodeEpoch));
    expected.code_epoch_offset = int'(bz_tm_psum(handle, channel, PsumCodeEpochOffset));
    expected.period = 32'(bz_tm_psum(handle, channel, PsumPeriod));
    for (int set = 0; set < 2; set++)
      for (int t = 0; t < NumTaps; t++)
        for (int iq = 0; iq < 2; iq++)
          expected.sums[set][t][iq] = 16'(bz_tm_psum_sum(handle, channel, set, t, iq));
    exp_psum_q[channel].push_back(expected);
    compare_psums(channel);

    if (bz_tm_latch_valid(handle, channel)) begin
      exp_latch_t latched;
      latched.block = block;
      latched.nco.phase = 32'(bz_tm_latch(handle, channel, NcoPhase));
      latched.nco.rate = 32'(bz_tm_latch(handle, channel, NcoRate));
      latched.nco.cycles = 32'(bz_tm_latch(handle, channel, NcoCycles));
      latched.nco.chip = CodeChipBits'(bz_tm_latch(handle, channel, NcoChip));
      latched.nco.fraction = CodeFractionBits'(bz_tm_latch(handle, channel, NcoFraction));
      latched.nco.code_rate = CodeFractionBits'(bz_tm_latch(handle, channel, NcoCodeRate));
      latched.nco.period = 32'(bz_tm_latch(handle, channel, NcoPeriod));
      exp_latch_q[channel].push_back(latched);
      compare_latches(channel);
    end
  end
endfunction

function automatic void compare_psums(int channel);
  while (exp_psum_q[channel].size() > 0 && dut_psum_q[channel].size() > 0) begin
    exp_psum_t expected = exp_psum_q[channel].pop_front();
    bz_psum_t seen = dut_psum_q[channel].pop_front();
    string where = $sformatf("psum ch%0d block %0d", channel, expected.block);
    int errors_before = errors;
    check_eq({where, " block"}, seen.block, expected.block);
    check_eq({where, " active"}, seen.active, expected.active);
    check_eq({where, " start"}, seen.start, expected.start);
    check_eq({where, " stop"}, seen.stop, expected.stop);
    if (expected.active) begin
      check_eq({where, " generation"}, seen.generation, expected.generation);
      check_eq({where, " coasted"}, seen.coasted, expected.coasted);
      check_eq({where, " settings"}, seen.settings, expected.settings);
      check_eq({where, " sync"}, seen.sync, expected.sync);
      check_eq({where, " code_epoch"}, seen.code_epoch, expected.code_epoch);
      if (expected.code_epoch)
        check_eq({where, " code_epoch_offset"}, seen.code_epoch_offset,
                 expected.code_epoch_offset);
      check_eq({where, " period"}, seen.period, expected.period);
    end
    for (int t = 0; t < NumTaps; t++) begin
      check_eq($sformatf("%s current tap %0d I", where, t), $unsigned(seen.current_sums[t].i),
               expected.active ? $unsigned(expected.sums[0][t][0]) : 16'd0);
      check_eq($sformatf("%s current tap %0d Q", where, t), $unsigned(seen.current_sums[t].q),
               expected.active ? $unsigned(expected.sums[0][t][1]) : 16'd0);
      check_eq($sformatf("%s next tap %0d I", where, t), $unsigned(seen.next_sums[t].i),
               expected.active ? $unsigned(expected.sums[1][t][0]) : 16'd0);
      check_eq($sformatf("%s next tap %0d Q", where, t), $unsigned(seen.next_sums[t].q),
               expected.active ? $unsigned(expected.sums[1][t][1]) : 16'd0);
    end
    if (errors == errors_before) psums_matched++;
    if (errors == errors_before && expected.active && expected.coasted)
      coasted_psums_matched[channel]++;
  end
endfunction

function automatic void compare_latches(int channel);
  while (exp_latch_q[channel].size() > 0 && dut_latch_q[channel].size() > 0) begin
    exp_latch_t expected = exp_latch_q[channel].pop_front();
    bz_latch_t seen = dut_latch_q[channel].pop_front();
    string where = $sformatf("latch ch%0d block %0d", channel, expected.block);
    int errors_before = errors;
    check_eq({where, " block"}, seen.block, expected.block);
    check_eq({where, " nco"}, seen.nco, expected.nco);
    if (errors == errors_before) latches_matched++;
  end
endfunction

function automatic string dump_text(bz_dump_t value);
  string text;
  text = $sformatf(
      "gen=%0d sgen=%0d ends=%0d/%0d len=%0d/%0d wiped=%0d/%0d coasted=%0d/%0d end=%0d period=%0d sums",
      value.generation, value.settings_generation, value.data_end, value.pilot_end,
      value.data_length, value.pilot_length, value.data_wiped, value.pilot_wiped, value.coasted,
      value.end_coasted, value.end_index, value.period);
  for (int t = 0; t < NumTaps; t++)
    text = {text, $sformatf(" %0d,%0d", $signed(value.sums[t].i), $signed(value.sums[t].q))};
  return text;
endfunction

function automatic void compare_dumps(int channel);
  while (exp_dump_q[channel].size() > 0 && dut_dump_q[channel].size() > 0) begin
    exp_dump_t expected = exp_dump_q[channel].pop_front();
    bz_dump_t seen = dut_dump_q[channel].pop_front();
    longint round = dut_dump_round_q[channel].pop_front();
    if (seen !== expected.dump) begin
      fail($sformatf("dump ch%0d (model round %0d) differs\n  expected %s\n  seen     %s", channel,
                     expected.block, dump_text(expected.dump), dump_text(seen)));
    end else if (round != expected.block) begin
      fail($sformatf("dump ch%0d left after the job of block %0d, expected in the round of block %0d\n  %s",
                     channel, round, expected.block, dump_text(seen)));
    end else begin
      dumps_matched++;
    end
  end
endfunction

function automatic void compare_quiet(int channel);
  while (quiet_dump_q[channel].size() > 0 && dut_quiet_q[channel].size() > 0) begin
    exp_dump_t expected = quiet_dump_q[channel].pop_front();
    bz_dump_t seen = dut_quiet_q[channel].pop_front();
    if (seen !== expected.dump)
      fail($sformatf("dump ch%0d differs from the run without the start and stop\n  expected %s\n  seen     %s",
                     channel, dump_text(expected.dump), dump_text(seen)));
    else quiet_matched++;
  end
endfunction

// Invariants at a latch: the state at the epoch sample follows the samples
// and the rates written
function automatic void check_latch_invariant(bz_latch_t seen);
  int channel = int'(seen.channel);
  nco_state_t state;
  string where = $sformatf("latch ch%0d block %0d", channel, seen.block);
  if (!tracker[channel].active || tracker[channel].current.block != longint'(seen.block)) begin
    fail({where, ": no tracked state for the latched block"});
    return;
  end
  check_eq({where, " offset"}, seen.offset, block_info[longint'(seen.block)].epoch_offset);
  state = plan_state_at(tracker[channel].current, int'(seen.offset));
  check_eq({where, " nco against the sample count and rates"}, seen.nco, nco_pack(state));
  if (rate_sum[channel].active) begin
    check_eq({where, " nco against the start and the sum of the rates"}, seen.nco,
             sum_state(channel, longint'(seen.block) * BlockSamples + longint'(seen.offset), 1'b1));
    sum_latch_checks++;
  end
endfunction

// The period that a dump closes, from the start and the sum of the rates
function automatic void check_dump_sum(bz_dump_t seen);
  int channel = int'(seen.channel);
  longint index = longint'(seen.end_index);
  string where = $sformatf("dump ch%0d end %0d", channel, index);
  bz_nco_t closing;
  bz_nco_t opening;

  if (!rate_sum[channel].active) return;
  check_eq({where, " made in the round of its block"}, index / BlockSamples, job_block[channel]);
  if (seen.end_coasted) begin
    check_eq({where, " coasted end on the first sample of the block"}, index % BlockSamples, 0);
    closing = sum_state(channel, index - 1, 1'b0);
    opening = sum_state(channel, index + BlockSamples - 1, 1'b0);
    check_eq({where, " sum of rates: period before the coasted block"}, closing.period, seen.period);
    check_eq({where, " sum of rates: period at the end of the coasted block"}, opening.period,
             seen.period + 1);
  end else begin
    closing = sum_state(channel, index - 1, 1'b0);
    opening = sum_state(channel, index, 1'b0);
    check_eq({where, " sum of rates: period before end_index"}, closing.period, seen.period);
    check_eq({where, " sum of rates: period at end_index"}, opening.period, seen.period + 1);
    check_eq({where, " sum of rates: chip at end_index"}, opening.chip, 0);
  end
  sum_dump_checks++;
endfunction

// Code windows in a job context. An LFSR window holds V valid chips, V being
// lfsr_chip - first_chip modulo the code length, with zeros above them, and
// its registers produce chip lfsr_chip. The slice fills 40 more chips before
// the block, so every chip the taps reach over the block must lie below
// V + 40. A RAM window is rebuilt from the code RAM every slot, and only its
// first 32 chips are sure to be valid, so only those are compared. Only the
// first few mismatches are printed.
function automatic void window_fail(string what);
  window_failures++;
  if (window_failures <= 4) fail(what);
  else errors++;
endfunction

function automatic void check_window(string where, bz_slot_job_t slot_job, int component,
                                     bz_code_window_t window);
  int channel = int'(slot_job.channel);
  chan_cfg_t cfg = chan_cfg[channel];
  bit lfsr = (component == 0) ? cfg.data_lfsr : cfg.pilot_lfsr;
  logic [31:0] taps = (component == 0) ? cfg.data_taps : cfg.pilot_taps;
  logic [31:0] init = (component == 0) ? cfg.data_init : cfg.pilot_init;
  logic [31:0] stages = (component == 0) ? 32'(cfg.stages[7:0]) : 32'(cfg.stages[15:8]);
  logic [39:0] rate = slot_job.ctx.nco.code_rate;
  int first = int'(window.first_chip);
  int prompt = int'(slot_job.ctx.nco.chip);
  int spread;
  longint end_position;
  int low;
  int high;
  int valid;
  int reach;
  string name = $sformatf("%s %s window", where, (component == 0) ? "data" : "pilot");

  if (first >= cfg.code_length) begin
    window_fail($sformatf("%s: first chip %0d past the code length", name, first));
    return;
  end

  // Valid part
  if (lfsr) begin
    valid = ((int'(window.lfsr_chip) - first) % cfg.code_length + cfg.code_length) % cfg.code_length;
    if (valid > WindowChips) begin
      window_fail($sformatf("%s: %0d valid chips (from chip %0d, LFSR at chip %0d)", name, valid,
                            first, window.lfsr_chip));
      return;
    end
    reach = (valid + 40 < WindowChips) ? valid + 40 : WindowChips;
  end else begin
    valid = 32;
    reach = WindowChips;
  end

  for (int j = 0; j < WindowChips; j++) begin
    int m = (first + j) % cfg.code_length;
    logic expected;
    if (j >= valid) begin
      if (lfsr && window.chips[j] !== 1'b0)
        window_fail($sformatf("%s: position %0d above the %0d valid chips is not 0 (0x%016h)", name,
                              j, valid, window.chips));
      if (lfsr && window.chips[j] !== 1'b0) return;
      continue;
    end
    expected = lfsr ? 1'(bz_sg_lfsr_chip(taps, init, stages, m)) :
                      1'(bz_sg_code_chip(siggen, cfg.sat, component, m));
    if (window.chips[j] !== expected) begin
      window_fail($sformatf("%s from chip %0d (prompt chip %0d, lfsr_chip %0d): position %0d is %0b, code gives %0b (0x%016h)",
                            name, first, prompt, window.lfsr_chip, j, window.chips[j], expected,
                            window.chips));
      return;
    end
  end

  // Reach of the taps over the block's 64 samples, in 1/32 chip
  if (component == 0) begin
    spread = int'(slot_job.ctx.spacing.data_el);
  end else begin
    spread = int'(slot_job.ctx.spacing.pilot_el);
    if (int'(slot_job.ctx.spacing.pilot_wide) > spread) spread = int'(slot_job.ctx.spacing.pilot_wide);
  end
  if (slot_job.rate_update && slot_job.new_code_rate > rate) rate = slot_job.new_code_rate;
  end_position = (longint'(prompt) << 40) + longint'(slot_job.ctx.nco.fraction) + 63 * longint'(rate);
  low = 32 * prompt + int'(slot_job.ctx.nco.fraction >> 35) - spread;
  low = (low >= 0) ? low / 32 : -((31 - low) / 32);
  high = int'((end_position >> 35) + longint'(spread)) / 32;
  for (int chip = low; chip <= high; chip++) begin
    int m = ((chip % cfg.code_length) + cfg.code_length) % cfg.code_length;
    int position = ((m - first) % cfg.code_length + cfg.code_length) % cfg.code_length;
    if (position >= reach) begin
      window_fail($sformatf("%s: chip %0d in reach of prompt chip %0d is past the %0d chips ready from chip %0d",
                            name, m, prompt, reach, first));
      return;
    end
  end

  if (lfsr) begin
    logic [31:0] state = bz_sg_lfsr_state(taps, init, stages, int'(window.lfsr_chip) + 2,
                                          cfg.code_length);
    if ({window.lfsr_b, window.lfsr_a} !== state)
      window_fail($sformatf("%s: LFSR registers 0x%08h for chip %0d, expected 0x%08h", name,
                            {window.lfsr_b, window.lfsr_a}, window.lfsr_chip, state));
  end
endfunction

function automatic void check_code_windows(string where, bz_slot_job_t slot_job);
  check_window(where, slot_job, 0, slot_job.ctx.data_window);
  check_window(where, slot_job, 1, slot_job.ctx.pilot_window);
  window_checks++;
endfunction

// Invariants at a dump: the period ends exactly at end_index
function automatic void check_dump_invariant(bz_dump_t seen);
  int channel = int'(seen.channel);
  nco_state_t at_end;
  nco_state_t before_end;
  longint index = longint'(seen.end_index);
  string where = $sformatf("dump ch%0d end %0d", channel, index);

  if (cycle - job_cycle[channel] > 2 * Cfg.slot_cycles + 64)
    fail($sformatf("%s: left %0d cycles after its job, later than 64 cycles after the slot end",
                   where, cycle - job_cycle[channel]));
  if (!tracker[channel].active) return;
  if (seen.end_coasted) begin
    index = index + BlockSamples;
    if (!tracker_state_at(channel, index - 1, at_end) ||
        !tracker_state_at(channel, longint'(seen.end_index) - 1, before_end)) begin
      fail({where, ": coasted end outside the tracked blocks"});
      return;
    end
    check_eq({where, " period ended inside the coasted block"}, at_end.period, seen.period + 1);
    check_eq({where, " period before the coasted block"}, before_end.period, seen.period);
    return;
  end
  if (!tracker_state_at(channel, index, at_end) ||
      !tracker_state_at(channel, index - 1, before_end)) begin
    fail({where, ": end outside the tracked blocks"});
    return;
  end
  check_eq({where, " period at end_index"}, at_end.period, seen.period + 1);
  check_eq({where, " period before end_index"}, before_end.period, seen.period);
  check_eq({where, " chip at end_index"}, at_end.code >> 40, 0);
endfunction

// Jobs, records and rounds
always @(posedge core_clk) begin
  if (core_rst_n) begin
    automatic bit any_job = 1'b0;
    for (int s = 0; s < NumSlices; s++) any_job |= job_valid[s];

    if (any_job) begin
      automatic int slot = int'(job[0].channel);
      automatic longint block = longint'(job[0].block);
      for (int s = 0; s < NumSlices; s++) begin
        if (!job_valid[s]) fail($sformatf("slice %0d has no job in slot %0d", s, slot));
        if (int'(job[s].channel) != s * SlotsPerRound + slot)
          fail($sformatf("slice %0d job for channel %0d in slot %0d", s, job[s].channel, slot));
        if (longint'(job[s].block) != block)
          fail($sformatf("slice %0d job for block %0d, slice 0 for %0d", s, job[s].block, block));
      end

      if (slot != slot_next) fail($sformatf("job for slot %0d, expected slot %0d", slot, slot_next));
      if (slot == 0) begin
        automatic longint newer_now = newer_blocks(block, cycle);
        automatic longint newer_before = newer_blocks(block, cycle - 64);
        if (last_round_block >= 0 && block != last_round_block + 1)
          fail($sformatf("round for block %0d after block %0d", block, last_round_block));
        if (!block_info.exists(block)) begin
          fail($sformatf("round for block %0d without a descriptor", block));
          block_info[block] = '{default: '0};
        end
        round_block = block;
        round_start_cycle = cycle;
        round_mode = 0;
        if (newer_now > max_round_queue) max_round_queue = newer_now;
        if (gap_end_cycle >= 0 && gap_last_block >= 0 && block > gap_last_block) begin
          if (catchup_cycle < 0 && newer_now <= 1) begin
            catchup_cycle = cycle;
            catchup_block = block;
            catchup_rounds = rounds_seen - gap_end_round;
          end else if (catchup_cycle >= 0 && newer_now > max_queue_after_catchup) begin
            max_queue_after_catchup = newer_now;
          end
        end
        if (block_info[block].lost || block_info[block].erased) expected_mode = int'(SLOT_COAST);
        else if (newer_now >= 2 && newer_before >= 2) expected_mode = int'(SLOT_COAST);
        else if (newer_now < 2 && newer_before < 2) expected_mode = int'(SLOT_TRACK);
        else expected_mode = 0;
        if (!check_coast_rule && !(block_info[block].lost || block_info[block].erased))
          expected_mode = 0;
      end else begin
        if (block != round_block)
          fail($sformatf("slot %0d of the round for block %0d serves block %0d", slot,
                         round_block, block));
        if (cycle - last_job_cycle != Cfg.slot_cycles)
          fail($sformatf("slot %0d job %0d cycles after the previous one", slot,
                         cycle - last_job_cycle));
      end
      last_job_cycle = cycle;
      slot_next = (slot + 1) % SlotsPerRound;

      for (int s = 0; s < NumSlices; s++) check_job(job[s], block);

      if (slot == SlotsPerRound - 1) begin
        automatic int mode = round_mode;
        if (mode == 0) mode = (expected_mode == int'(SLOT_COAST)) ? TmModeCoast : TmModeTrack;
        if (round_mode == TmModeCoast) coast_rounds_seen++;
        if (round_mode == TmModeTrack) track_rounds_seen++;
        rounds_seen++;
        last_round_block = block;
        feed_model(model, block, mode, 1'b0);
        if (quiet_model != null) feed_model(quiet_model, block, mode, 1'b1);
        fed_block = block;
        for (longint index = block * BlockSamples; index < (block + 1) * BlockSamples; index++)
          sample_store.delete(index);
      end
    end

    for (int s = 0; s < NumSlices; s++) begin
      if (psum_valid[s]) begin
        automatic int channel = int'(psum[s].channel);
        dut_psum_q[channel].push_back(psum[s]);
        compare_psums(channel);
        if (channel % SlotsPerRound == SlotsPerRound - 1 && s == 0) begin
          automatic longint length = cycle - round_start_cycle;
          if (length > max_round_cycles) begin
            max_round_cycles = length;
            worst_round_block = longint'(psum[s].block);
          end
          if (length > 420)
            fail($sformatf("round for block %0d took %0d cycles from its first job to its last record",
                           psum[s].block, length));
        end
      end
      if (latch_valid[s] && latch[s].active) begin
        automatic int channel = int'(latch[s].channel);
        check_latch_invariant(latch[s]);
        dut_latch_q[channel].push_back(latch[s]);
        compare_latches(channel);
      end
    end

    if (dump_valid) begin
      automatic int channel = int'(dump.channel);
      check_dump_invariant(dump);
      check_dump_sum(dump);
      dumps_per_channel[channel]++;
      last_dump[channel] = dump;
      if (!dump.end_coasted) dump_blocks[channel][longint'(dump.end_index)/BlockSamples] = 1'b1;
      else dut_coasted_end[channel][longint'(dump.end_index)/BlockSamples] = 1'b1;
      dumps_by_generation[channel][dump.generation]++;
      if ((dump.pilot_end && dump.pilot_wiped && dump.pilot_length > 1) ||
          (dump.data_end && dump.data_wiped && dump.data_length > 1))
        wiped_dumps[channel]++;
      if (dump.coasted != 0) coasted_dumps++;
      dut_dump_q[channel].push_back(dump);
      dut_dump_round_q[channel].push_back(job_block[channel]);
      compare_dumps(channel);
      if (quiet_model != null && quiet_channel[channel]) begin
        dut_quiet_q[channel].push_back(dump);
        compare_quiet(channel);
      end
    end
  end
end

// Every record has its counterpart once the core is idle
function automatic void check_drained();
  for (int c = 0; c < NumChannels; c++) begin
    if (exp_psum_q[c].size() != 0 || dut_psum_q[c].size() != 0)
      fail($sformatf("ch%0d: %0d model and %0d DUT partial-sum records unmatched", c,
                     exp_psum_q[c].size(), dut_psum_q[c].size()));
    if (exp_latch_q[c].size() != 0 || dut_latch_q[c].size() != 0)
      fail($sformatf("ch%0d: %0d model and %0d DUT latches unmatched", c, exp_latch_q[c].size(),
                     dut_latch_q[c].size()));
    if (exp_dump_q[c].size() != 0 || dut_dump_q[c].size() != 0) begin
      fail($sformatf("ch%0d: %0d model and %0d DUT dumps unmatched", c, exp_dump_q[c].size(),
                     dut_dump_q[c].size()));
      foreach (exp_dump_q[c][k])
        $display("  model dump of round %0d: %s", exp_dump_q[c][k].block,
                 dump_text(exp_dump_q[c][k].dump));
      foreach (dut_dump_q[c][k])
        $display("  DUT dump after the job of block %0d: %s", dut_dump_round_q[c][k],
                 dump_text(dut_dump_q[c][k]));
    end
    if (quiet_dump_q[c].size() != 0 || dut_quiet_q[c].size() != 0)
      fail($sformatf("ch%0d: %0d quiet-model and %0d DUT dumps unmatched", c,
                     quiet_dump_q[c].size(), dut_quiet_q[c].size()));
  end
endfunction
