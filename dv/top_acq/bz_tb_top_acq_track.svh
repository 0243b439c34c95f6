// Tracking and loop models of one channel, run on the beats the core takes

  import "DPI-C" function chandle bz_tm_new(input int num_slices, input int chans_per_slice,
                                            input int code_ram_chips);
  import "DPI-C" function int bz_tm_write_reg(input chandle handle, input int channel,
                                              input int word, input int unsigned value,
                                              input int strobe);
  import "DPI-C" function int bz_tm_write_code(input chandle handle, input int channel,
                                               input int word, input int unsigned value,
                                               input int strobe);
  import "DPI-C" function void bz_tm_sample(input chandle handle, input int offset, input int i,
                                            input int q);
  import "DPI-C" function int bz_tm_block(input chandle handle, input longint unsigned block,
                                          input int mode, input int epoch, input int epoch_offset,
                                          input int time_lost, input int run_index);
  import "DPI-C" function int unsigned bz_tm_status(input chandle handle, input int channel);
  import "DPI-C" function int unsigned bz_tm_events(input chandle handle, input int which);
  import "DPI-C" function int bz_tm_dump_next(input chandle handle, input int channel);
  import "DPI-C" function longint unsigned bz_tm_dump(input chandle handle, input int field);
  import "DPI-C" function int unsigned bz_tm_dump_sum(input chandle handle, input int tap,
                                                      input int iq);
  import "DPI-C" function void bz_tm_rate_update(input chandle handle, input int channel,
                                                 input int generation,
                                                 input longint unsigned apply_index,
                                                 input int unsigned rate,
                                                 input longint unsigned code_rate);
  import "DPI-C" function int unsigned bz_tm_lfsr_state(input int unsigned taps,
                                                        input int unsigned init,
                                                        input int unsigned stages,
                                                        input int code_chip,
                                                        input int code_length);
  import "DPI-C" function chandle bz_lm_new(input int num_chans);
  import "DPI-C" function int bz_lm_write(input chandle handle, input int unsigned address,
                                          input int unsigned data, input int strobe,
                                          input int is_pending);
  import "DPI-C" function int bz_lm_read(input chandle handle, input int unsigned address,
                                         output int unsigned data);
  import "DPI-C" function void bz_lm_job(input chandle handle, input int channel, input int start,
                                         input int stop, input int settings, input int generation,
                                         input int unsigned rate,
                                         input longint unsigned code_rate,
                                         input longint unsigned block);
  import "DPI-C" function void bz_lm_dump_field(input chandle handle, input int field,
                                                input longint unsigned value);
  import "DPI-C" function void bz_lm_dump_sum(input chandle handle, input int tap, input int iq,
                                              input int unsigned value);
  import "DPI-C" function int bz_lm_dump(input chandle handle);
  import "DPI-C" function longint unsigned bz_lm_update(input chandle handle, input int field);
  import "DPI-C" function longint unsigned bz_lm_status(input chandle handle, input int channel,
                                                        input int field);

  // Model fields
  localparam int TmModeTrack = 1;
  localparam int TmEvLateUpdate = 2;
  localparam int DumpChannel = 0;
  localparam int DumpGeneration = 1;
  localparam int DumpSettingsGeneration = 2;
  localparam int DumpDataEnd = 3;
  localparam int DumpPilotEnd = 4;
  localparam int DumpDataLength = 5;
  localparam int DumpPilotLength = 6;
  localparam int DumpDataWiped = 7;
  localparam int DumpPilotWiped = 8;
  localparam int DumpCoasted = 9;
  localparam int DumpEndCoasted = 10;
  localparam int DumpEndIndex = 11;
  localparam int DumpPeriod = 12;
  localparam int DumpDataNi = 14;
  localparam int DumpPilotNi = 17;
  localparam int LmUpdate = 1;
  localparam int LmUpdGeneration = 1;
  localparam int LmUpdApplyIndex = 2;
  localparam int LmUpdRate = 3;
  localparam int LmUpdCodeRate = 4;
  localparam int LmStPhaseLock = 0;
  localparam int LmStCodeLock = 2;
  localparam int LmStCn0 = 3;
  localparam int LmStCn0Valid = 8;
  localparam int LmDumpDataNi = 10;
  localparam int LmDumpPilotNi = 13;
  localparam int BlockSamples = Cfg.samples_per_block;

  chandle          track_model = null;
  chandle          loop_model = null;
  int              model_channel = -1;
  bit              model_store = 1'b0;
  bit              model_on = 1'b0;
  longint          model_block = 0;
  longint          model_start_block = 0;
  logic      [7:0] model_beats[longint];
  bz_dump_t        model_exp_dumps[$];
  bz_dump_t        model_dut_dumps[$];
  bz_rate_update_t model_exp_updates[$];
  bz_rate_update_t model_dut_updates[$];
  int              model_dumps_matched = 0;
  int              model_updates_matched = 0;
  int              model_coast_jobs = 0;
  bz_dump_t        model_last_dump;
  logic     [31:0] model_words[ChannelWords];

  // CN0 and CN0_VALID after each dump: the model's, and the status port's
  // when the design takes the channel's next dump
  logic     [16:0] model_cn0_exp[longint];
  logic     [16:0] model_cn0_seen[longint];
  longint          model_cn0_last_end = -1;
  int              model_cn0_matched = 0;

  // Period powers of a component in the dump record
  function automatic void dump_set_powers(ref bz_dump_t record, input bit pilot,
                                          input longint sum_i, input longint sum_q,
                                          input longint unsigned power);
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

  function automatic void model_cn0_compare(longint ending);
    if (!model_cn0_exp.exists(ending) || !model_cn0_seen.exists(ending)) return;
    if (model_cn0_seen[ending] !== model_cn0_exp[ending])
      fail($sformatf("ch%0d after the dump ending at %0d: CN0 %0d valid %b, model %0d valid %b",
                     model_channel, ending, $signed(model_cn0_seen[ending][15:0]),
                     model_cn0_seen[ending][16], $signed(model_cn0_exp[ending][15:0]),
                     model_cn0_exp[ending][16]));
    else model_cn0_matched++;
    model_cn0_exp.delete(ending);
    model_cn0_seen.delete(ending);
  endfunction

  // Beats, the design's dumps, updates and jobs of the channel
  always @(posedge core_clk) begin
    if (core_rst_n && model_store && beat_valid)
      model_beats[longint'(beat.index)] = {beat.iq.i, beat.iq.q};
    if (core_rst_n && model_channel >= 0) begin
      if (dump_valid && int'(dump.channel) == model_channel) begin
        automatic bz_loop_status_t status = u_dut.u_loop_proc.status_o[model_channel];
        if (model_cn0_last_end >= 0) begin
          model_cn0_seen[model_cn0_last_end] = {status.cn0_valid, status.cn0};
          model_cn0_compare(model_cn0_last_end);
        end
        model_cn0_last_end = longint'(dump.end_index);
        model_dut_dumps.push_back(dump);
        model_compare();
      end
      if (u_dut.u_loop_proc.update_valid_o &&
          int'(u_dut.u_loop_proc.update_o.channel) == model_channel) begin
        model_dut_updates.push_back(u_dut.u_loop_proc.update_o);
        model_compare();
      end
      if (u_dut.u_chan_sched.job_valid_o &&
          int'(u_dut.u_chan_sched.job_o[model_channel / 12].channel) == model_channel &&
          u_dut.u_chan_sched.job_o[model_channel / 12].mode == SLOT_COAST) begin
        model_coast_jobs++;
        fail($sformatf("ch%0d coasted, the model tracks every block", model_channel));
      end
    end
  end

  // A block goes to the models once the beats of the next one have begun
  always @(posedge core_clk) begin
    if (model_on)
      while (last_index >= (model_block + 1) * BlockSamples + 8) model_feed(model_block++);
  end

  function automatic void model_compare();
    while (model_exp_dumps.size() > 0 && model_dut_dumps.size() > 0) begin
      automatic bz_dump_t expected = model_exp_dumps.pop_front();
      automatic bz_dump_t seen = model_dut_dumps.pop_front();
      if (seen !== expected)
        fail($sformatf("ch%0d dump %0d differs from the model: end %0d/%0d, period %0d/%0d, gen %0d/%0d, sums %0h / %0h",
                       model_channel, model_dumps_matched + 1, seen.end_index,
                       expected.end_index, seen.period, expected.period, seen.generation,
                       expected.generation, seen.sums, expected.sums));
      else model_dumps_matched++;
    end
    while (model_exp_updates.size() > 0 && model_dut_updates.size() > 0) begin
      automatic bz_rate_update_t expected = model_exp_updates.pop_front();
      automatic bz_rate_update_t seen = model_dut_updates.pop_front();
      if (seen !== expected)
        fail($sformatf("ch%0d loop update differs from the model: apply %0d/%0d rate %0d/%0d code rate %0h/%0h",
                       model_channel, seen.apply_index, expected.apply_index, $signed(seen.rate),
                       $signed(expected.rate), seen.code_rate, expected.code_rate));
      else model_updates_matched++;
    end
  endfunction

  function automatic void model_feed(longint block);
    for (int k = 0; k < BlockSamples; k++) begin
      longint index = block * BlockSamples + k;
      if (!model_beats.exists(index)) begin
        fail($sformatf("no beat at index %0d for the model", index));
        bz_tm_sample(track_model, k, 0, 0);
        continue;
      end
      bz_tm_sample(track_model, k, int'($signed(model_beats[index][7:4])),
                   int'($signed(model_beats[index][3:0])));
      model_beats.delete(index);
    end
    void'(bz_tm_block(track_model, longint'(block), TmModeTrack, 0, 0, 0, 0));

    // The loops take the START in its job, before any dump of the channel
    if (block == model_start_block) begin
      automatic int unsigned status = bz_tm_status(track_model, model_channel);
      bz_lm_job(loop_model, model_channel, 1, 0, 0, int'(status[11:8]),
                model_words[WordCarrierRate],
                {model_words[WordCodeRateHi][7:0], model_words[WordCodeRateLo]},
                longint'(block));
    end

    while (bz_tm_dump_next(track_model, model_channel)) begin
      bz_dump_t expected;
      expected.channel = ChanBits'(bz_tm_dump(track_model, DumpChannel));
      expected.generation = GenBits'(bz_tm_dump(track_model, DumpGeneration));
      expected.settings_generation = 8'(bz_tm_dump(track_model, DumpSettingsGeneration));
      expected.data_end = 1'(bz_tm_dump(track_model, DumpDataEnd));
      expected.pilot_end = 1'(bz_tm_dump(track_model, DumpPilotEnd));
      expected.data_length = IntegLengthBits'(bz_tm_dump(track_model, DumpDataLength));
      expected.pilot_length = IntegLengthBits'(bz_tm_dump(track_model, DumpPilotLength));
      expected.data_wiped = 1'(bz_tm_dump(track_model, DumpDataWiped));
      expected.pilot_wiped = 1'(bz_tm_dump(track_model, DumpPilotWiped));
      expected.coasted = 8'(bz_tm_dump(track_model, DumpCoasted));
      expected.end_coasted = 1'(bz_tm_dump(track_model, DumpEndCoasted));
      expected.end_index = bz_tm_dump(track_model, DumpEndIndex);
      expected.period = 32'(bz_tm_dump(track_model, DumpPeriod));
      for (int t = 0; t < NumTaps; t++) begin
        expected.sums[t].i = bz_tm_dump_sum(track_model, t, 0);
        expected.sums[t].q = bz_tm_dump_sum(track_model, t, 1);
      end
      for (int pilot = 0; pilot < 2; pilot++) begin
        automatic int field = pilot ? DumpPilotNi : DumpDataNi;
        dump_set_powers(expected, pilot[0], longint'(bz_tm_dump(track_model, field)),
                        longint'(bz_tm_dump(track_model, field + 1)),
                        bz_tm_dump(track_model, field + 2));
      end
      model_last_dump = expected;
      model_exp_dumps.push_back(expected);
      model_loop_dump(expected);
      model_compare();
    end
  endfunction

  // A model dump through the loop model, and its update into the track model
  function automatic void model_loop_dump(bz_dump_t record);
    bz_rate_update_t update;
    int outcome;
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
    model_cn0_exp[longint'(record.end_index)] = {
      bz_lm_status(loop_model, model_channel, LmStCn0Valid) != 0,
      16'(bz_lm_status(loop_model, model_channel, LmStCn0))};
    model_cn0_compare(longint'(record.end_index));
    if (outcome != LmUpdate) return;
    update.channel = ChanBits'(model_channel);
    update.generation = GenBits'(bz_lm_update(loop_model, LmUpdGeneration));
    update.apply_index = bz_lm_update(loop_model, LmUpdApplyIndex);
    update.rate = 32'(bz_lm_update(loop_model, LmUpdRate));
    update.code_rate = CodeFractionBits'(bz_lm_update(loop_model, LmUpdCodeRate));
    model_exp_updates.push_back(update);
    bz_tm_rate_update(track_model, model_channel, int'(update.generation), update.apply_index,
                      update.rate, update.code_rate);
  endfunction


  // Channel words and loop settings into the models, then the START for
  // `target`. The models take blocks from the target on.
  function automatic void model_start(int channel, logic [31:0] words[ChannelWords],
                                      logic [31:0] loop[LoopSettingWords], longint target);
    if (track_model == null) track_model = bz_tm_new(NumSlices, Cfg.chans_per_slice,
                                                     Cfg.code_ram_chips);
    if (loop_model == null) loop_model = bz_lm_new(NumChannels);
    model_channel = channel;
    model_words = words;
    for (int w = 0; w < ChannelWords; w++)
      if (w != WordCommand && w != WordStatus)
        void'(bz_tm_write_reg(track_model, channel, w, words[w], 'hF));
    for (int w = 0; w < LoopSettingWords; w++)
      void'(bz_lm_write(loop_model, loop_addr(channel, w), loop[w], 'hF, 0));
    void'(bz_tm_write_reg(track_model, channel, WordCommand, {29'd0, CMD_START}, 'hF));
    model_start_block = target;
    model_block = target;
    model_on = 1'b1;
  endfunction

  // A satellite's code into the track model's code RAM of the channel at chip
  // `base`, as load_code writes it to the design. Called before model_start,
  // since the model refuses code writes once the START is pending.
  function automatic void model_code(sat_t value, int channel, int base);
    logic [31:0] image[256];
    if (track_model == null) track_model = bz_tm_new(NumSlices, Cfg.chans_per_slice,
                                                     Cfg.code_ram_chips);
    foreach (image[w]) image[w] = '0;
    for (int word = 0; word * 32 < CodeLength; word++) begin
      logic [31:0] bits = bz_sg_code_word(siggen, value.sat, 0, word);
      for (int j = 0; j < 32 && word * 32 + j < CodeLength; j++) begin
        int address = (base + word * 32 + j) % 8192;
        image[address/32][address%32] = bits[j];
      end
    end
    foreach (image[w])
      if (bz_tm_write_code(track_model, channel, w, image[w], 'hF) != 0)
        fail($sformatf("ch%0d code word %0d refused by the track model", channel, w));
  endfunction

  // Stop the stream, let the design finish its rounds and give the models
  // every block whose beats all arrived, then compare what is left
  task automatic model_finish();
    longint last;
    sample_run = 1'b0;
    repeat (4000) @(posedge core_clk);
    model_on = 1'b0;
    last = (last_index + 1) / BlockSamples;
    while (model_block < last) model_feed(model_block++);
    repeat (2000) @(posedge core_clk);
    model_compare();
    if (model_exp_dumps.size() != 0 || model_dut_dumps.size() != 0)
      fail($sformatf("ch%0d: %0d model and %0d design dumps left unmatched", model_channel,
                     model_exp_dumps.size(), model_dut_dumps.size()));
    if (model_exp_updates.size() != 0 || model_dut_updates.size() != 0)
      fail($sformatf("ch%0d: %0d model and %0d design loop updates left unmatched",
                     model_channel, model_exp_updates.size(), model_dut_updates.size()));
    if (bz_tm_events(track_model, TmEvLateUpdate) != 0) fail("late loop updates in the model");
    $display("ch%0d: %0d dumps, %0d loop updates and %0d CN0 readings equal to the models",
             model_channel, model_dumps_matched, model_updates_matched, model_cn0_matched);
    if (model_cn0_matched < model_dumps_matched - 1)
      fail($sformatf("ch%0d: %0d CN0 readings compared for %0d dumps", model_channel,
                     model_cn0_matched, model_dumps_matched));
  endtask
