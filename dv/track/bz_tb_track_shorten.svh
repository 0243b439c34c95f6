// Secondary codes shortened by SETTINGS while synced

// First code epoch at or after internal index `from_index`, and the period
// count that starts there. The channel runs at constant rates from its last
// tracked block on.
function automatic longint epoch_from(int channel, longint from_index,
                                      output logic [31:0] period);
  nco_state_t state = plan_state_at(tracker[channel].current, BlockSamples);
  longint index = (tracker[channel].current.block + 1) * BlockSamples;
  if (from_index <= index) fail($sformatf("ch%0d: epoch asked before sample %0d", channel, index));
  state = nco_advance(state, int'(from_index - 1 - index));
  index = from_index - 1;
  forever begin
    nco_state_t next = nco_advance(state, 1);
    index++;
    if (next.period != state.period) begin
      period = next.period;
      return index;
    end
    state = next;
  end
endfunction

// First integration of `length` periods, aligned to the SYNC period
// `sync_period`, that starts at or after internal index `from_index`
function automatic longint integration_from(int channel, longint from_index,
                                            logic [31:0] sync_period, int length,
                                            output logic [31:0] period);
  longint index = epoch_from(channel, from_index, period);
  while (int'(period - sync_period) % length != 0) index = epoch_from(channel, index + 1, period);
  return index;
endfunction

task automatic write_integration(int channel);
  write_channel_word(channel, WordIntegration, {
                     8'(chan_cfg[channel].pilot_sec_length),
                     8'(chan_cfg[channel].data_sec_length), 3'd0,
                     5'(chan_cfg[channel].pilot_length), 3'd0,
                     5'(chan_cfg[channel].data_length)});
endtask

// Channel 2 takes 128-chip codes at 128/260 chips per sample, one period per
// dump, and a 127-chip pilot code from index 100 cut to 16. Channel 6 cuts a
// two-period data code, and channel 9 both codes over integrations of three
// and four periods, the pilot's becoming two. Every cut lands where the
// index of the first period under the new length is above the new length,
// so its end must wrap into range, and the length is nudged up where that
// step would land on 0.
task automatic test_secondary_shorten();
  int channels[$] = '{2, 6, 9};
  int new_data[NumChannels];
  int new_pilot[NumChannels];
  int new_pilot_length[NumChannels];
  logic [31:0] sync_period[NumChannels];
  longint dumps_before[NumChannels];
  longint now;

  foreach (channels[k]) begin
    int channel = channels[k];
    chan_cfg[channel] = make_cfg(KindCa);
    chan_cfg[channel].code_length = 128;
    chan_cfg[channel].code_rate = 40'(((longint'(128) << 40) + 259) / 260);
    chan_cfg[channel].pilot_base = (chan_cfg[channel].data_base + 128 +
                                    int'($urandom % 64)) % 8192;
    chan_cfg[channel].code_chip = int'($urandom % 128);
  end

  chan_cfg[2].pilot_sec_length = 127;
  chan_cfg[2].pilot_index = 100;
  new_data[2] = 0;
  new_pilot[2] = 16;
  new_pilot_length[2] = 1;

  chan_cfg[6].code_rate = code_rate_of(0.40, 0.48);
  chan_cfg[6].data_length = 2;
  chan_cfg[6].data_sec_length = 80;
  chan_cfg[6].data_index = 20 + int'($urandom % 20);
  chan_cfg[6].pilot_length = 3;
  chan_cfg[6].pilot_sec_length = 25;
  chan_cfg[6].pilot_index = int'($urandom % 25);
  new_data[6] = 4 + int'($urandom % 12);
  new_pilot[6] = 25;
  new_pilot_length[6] = 3;

  chan_cfg[9].code_rate = code_rate_of(0.40, 0.48);
  chan_cfg[9].data_length = 3;
  chan_cfg[9].data_sec_length = 64;
  chan_cfg[9].data_index = 10 + int'($urandom % 20);
  chan_cfg[9].data_polarity = 1;
  chan_cfg[9].pilot_length = 4;
  chan_cfg[9].pilot_sec_length = 100;
  chan_cfg[9].pilot_index = 30 + int'($urandom % 40);
  new_data[9] = 2 + int'($urandom % 8);
  new_pilot[9] = 5 + int'($urandom % 20);
  new_pilot_length[9] = 2;

  foreach (channels[k]) chan_cfg[channels[k]].sat = add_satellite(chan_cfg[channels[k]]);

  boot();
  start_channels(channels);
  wait_rounds(12);

  // SYNC, noting the period count of each channel's SYNC period
  foreach (channels[k]) begin
    int channel = channels[k];
    longint target;
    write_channel_word(channel, WordSync, {
                       7'd0, 1'(chan_cfg[channel].data_polarity), 1'b0,
                       7'(chan_cfg[channel].data_index), 7'd0,
                       1'(chan_cfg[channel].pilot_polarity), 1'b0,
                       7'(chan_cfg[channel].pilot_index)});
    command_ahead(channel, CMD_SYNC, 4, 0, target);
    void'(epoch_from(channel, target * BlockSamples, sync_period[channel]));
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(6);

  // SETTINGS, with the index that each cut component carries into its
  // first integration under the new length
  read_round_block(now);
  foreach (channels[k]) begin
    int channel = channels[k];
    longint target = now + 4 + k;
    for (int component = 0; component < 2; component++) begin
      int old_length = component ? chan_cfg[channel].pilot_sec_length :
                                   chan_cfg[channel].data_sec_length;
      int new_length = component ? new_pilot[channel] : new_data[channel];
      int periods = component ? chan_cfg[channel].pilot_length : chan_cfg[channel].data_length;
      int first_index = component ? chan_cfg[channel].pilot_index : chan_cfg[channel].data_index;
      logic [31:0] period;
      longint start;
      int index;
      if (new_length == old_length || new_length == 0) continue;
      start = integration_from(channel, target * BlockSamples, sync_period[channel], periods,
                               period);
      index = (first_index + int'(period - sync_period[channel])) % old_length;

      // A step that lands on 0 cannot tell a remainder from a restart
      while ((index + 1) % new_length == 0) new_length++;
      if (component) new_pilot[channel] = new_length;
      else new_data[channel] = new_length;
      $display("ch%0d %s: secondary length %0d to %0d from sample %0d, index %0d there, %0d after it",
               channel, component ? "pilot" : "data", old_length, new_length, start, index,
               (index + 1) % new_length);
      require(index >= new_length,
              $sformatf("ch%0d index %0d above the new length %0d", channel, index, new_length));
    end
    chan_cfg[channel].data_sec_length = new_data[channel];
    chan_cfg[channel].pilot_sec_length = new_pilot[channel];
    chan_cfg[channel].pilot_length = new_pilot_length[channel];
    write_integration(channel);
    issue_command(channel, CMD_SETTINGS, target);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) dumps_before[channels[k]] = dumps_per_channel[channels[k]];

  // Two wraps of the 16-chip code on channel 2
  wait_rounds(140);
  foreach (channels[k]) begin
    int channel = channels[k];
    if (last_dump[channel].settings_generation != 2)
      fail($sformatf("ch%0d settings generation %0d after a SYNC and a SETTINGS", channel,
                     last_dump[channel].settings_generation));
    if (dumps_per_channel[channel] - dumps_before[channel] < 12)
      fail($sformatf("ch%0d made %0d dumps under the new lengths", channel,
                     dumps_per_channel[channel] - dumps_before[channel]));
  end
  check_statuses(channels, "secondary_shorten");
  finish_checks(60, 3);
endtask
