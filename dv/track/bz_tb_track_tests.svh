// Tests of the tracking bench

typedef enum int {
  KindE1,
  KindE5a,
  KindCa,
  KindMixed
} chan_kind_e;

localparam logic [31:0] SubBpsk = 32'h0000_0000;
localparam logic [31:0] SubBoc = 32'hFFFF_0000;

int unsigned min_dumps;
int unsigned min_latches;

function automatic logic [127:0] random_pattern();
  return {$urandom, $urandom, $urandom, $urandom};
endfunction

// Chips per sample in [low, high) as a 40-bit code rate
function automatic logic [39:0] code_rate_of(real low, real high);
  real chips = low + (high - low) * real'($urandom % 10000) / 10000.0;
  return 40'(longint'(chips * 1099511627776.0));
endfunction

function automatic logic signed [31:0] random_carrier_rate();
  return 32'(signed'(int'($urandom % (1 << 26))) - (1 << 25));
endfunction

function automatic logic [15:0] random_taps();
  return 16'($urandom) | 16'h2001;
endfunction

function automatic chan_cfg_t make_cfg(chan_kind_e kind);
  chan_cfg_t cfg;
  cfg = '{default: '0};
  cfg.carrier_rate = random_carrier_rate();
  cfg.carrier_phase = $urandom;
  cfg.code_fraction = $urandom;
  cfg.data_pattern = random_pattern();
  cfg.pilot_pattern = random_pattern();
  cfg.data_base = int'($urandom % 8192);
  case (kind)
    KindE1: begin
      cfg.code_length = 250 + int'($urandom % 40);
      cfg.data_sub = SubBoc;
      cfg.pilot_sub = SubBoc;
      cfg.data_el = 3;
      cfg.pilot_el = 3;
      cfg.pilot_wide = 16;
      cfg.code_rate = code_rate_of(0.35, 0.45);
      cfg.data_length = 1;
      cfg.pilot_length = 4;
      cfg.pilot_sec_length = 25;
      cfg.pilot_index = int'($urandom % 25);
    end
    KindE5a: begin
      cfg.code_length = 280 + int'($urandom % 40);
      cfg.data_lfsr = 1'b1;
      cfg.pilot_lfsr = 1'b1;
      cfg.data_taps = {random_taps(), random_taps()};
      cfg.data_init = {16'($urandom) | 16'h1, 16'($urandom) | 16'h1};
      cfg.pilot_taps = {random_taps(), random_taps()};
      cfg.pilot_init = {16'($urandom) | 16'h1, 16'($urandom) | 16'h1};
      cfg.stages = 16'hDDDD;
      cfg.data_sub = SubBpsk;
      cfg.pilot_sub = SubBpsk;
      cfg.data_el = 16;
      cfg.pilot_el = 16;
      cfg.pilot_wide = 32;
      cfg.code_rate = code_rate_of(0.40, 0.48);
      cfg.data_length = 2;
      cfg.pilot_length = 4;
      cfg.data_sec_length = 10;
      cfg.pilot_sec_length = 20;
      cfg.data_index = int'($urandom % 10);
      cfg.pilot_index = int'($urandom % 20);
    end
    KindCa: begin
      cfg.code_length = 128 + int'($urandom % 80);
      cfg.data_sub = SubBpsk;
      cfg.pilot_sub = SubBpsk;
      cfg.data_el = 16;
      cfg.pilot_el = 8;
      cfg.pilot_wide = 64;
      cfg.code_rate = code_rate_of(0.20, 0.30);
      cfg.data_length = 1;
      cfg.pilot_length = 1;
    end
    default: begin
      cfg.code_length = 300 + int'($urandom % 100);
      cfg.pilot_lfsr = 1'b1;
      cfg.pilot_taps = {random_taps(), random_taps()};
      cfg.pilot_init = {16'($urandom) | 16'h1, 16'($urandom) | 16'h1};
      cfg.stages = {4'(8 + $urandom % 8), 4'(8 + $urandom % 8), 8'h0};
      cfg.data_sub = SubBoc;
      cfg.pilot_sub = SubBpsk;
      cfg.data_el = int'($urandom % 65);
      cfg.pilot_el = int'($urandom % 65);
      cfg.pilot_wide = int'($urandom % 65);
      cfg.code_rate = code_rate_of(0.35, 0.49);
      cfg.data_length = 3;
      cfg.pilot_length = 5;
      cfg.data_sec_length = 4;
      cfg.pilot_sec_length = 128;
      cfg.data_index = int'($urandom % 4);
      cfg.data_polarity = 1;
      cfg.pilot_index = int'($urandom % 128);
      cfg.pilot_polarity = 1;
    end
  endcase
  cfg.pilot_base = (cfg.data_base + cfg.code_length + int'($urandom % 64)) % 8192;
  cfg.code_chip = int'($urandom % cfg.code_length);
  return cfg;
endfunction

// Satellite that the channel's replica matches, apart from the code phase
function automatic int add_satellite(chan_cfg_t cfg);
  int sat = bz_sg_add_sat(siggen, cfg.code_length);
  if (cfg.data_lfsr)
    bz_sg_lfsr_code(siggen, sat, 0, cfg.data_taps, cfg.data_init, 32'(cfg.stages[7:0]));
  else bz_sg_random_code(siggen, sat, 0);
  if (cfg.pilot_lfsr)
    bz_sg_lfsr_code(siggen, sat, 1, cfg.pilot_taps, cfg.pilot_init, 32'(cfg.stages[15:8]));
  else bz_sg_random_code(siggen, sat, 1);
  bz_sg_set_subcarrier(siggen, sat, 0, cfg.data_sub);
  bz_sg_set_subcarrier(siggen, sat, 1, cfg.pilot_sub);
  bz_sg_set_power(siggen, sat, 50.0 + real'($urandom % 6), 0.5, 1);
  bz_sg_set_motion(siggen, sat, real'($urandom % 1000) / 1000.0,
                   real'(cfg.carrier_rate) / 4294967296.0 + 1.0e-6,
                   real'($urandom % 100),
                   real'(cfg.code_rate) / 1099511627776.0);
  bz_sg_set_secondary(siggen, sat, 0, cfg.data_sec_length, 0);
  bz_sg_set_secondary(siggen, sat, 1, cfg.pilot_sec_length, 0);
  for (int k = 0; k < cfg.data_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 0, k, int'(cfg.data_pattern[k]));
  for (int k = 0; k < cfg.pilot_sec_length; k++)
    bz_sg_set_secondary_chip(siggen, sat, 1, k, int'(cfg.pilot_pattern[k]));
  bz_sg_set_data(siggen, sat, 4);
  return sat;
endfunction

function automatic void setup_channel(int channel, chan_kind_e kind);
  chan_cfg[channel] = make_cfg(kind);
  chan_cfg[channel].sat = add_satellite(chan_cfg[channel]);
endfunction

// Wait until the DUT and the model agree that nothing is pending
task automatic wait_settled(int channel);
  while (pending[channel].valid) @(posedge core_clk);
  wait_fed(longint'(pending[channel].target));
endtask

task automatic start_channels(int channels[$]);
  longint target;
  foreach (channels[k]) start_channel(channels[k], 4, target);
  foreach (channels[k]) wait_settled(channels[k]);
endtask

task automatic sync_channel(int channel);
  longint target;
  write_channel_word(channel, WordSync, {
                     7'd0, 1'(chan_cfg[channel].data_polarity), 1'b0,
                     7'(chan_cfg[channel].data_index), 7'd0,
                     1'(chan_cfg[channel].pilot_polarity), 1'b0,
                     7'(chan_cfg[channel].pilot_index)});
  command_ahead(channel, CMD_SYNC, 4, 0, target);
endtask

task automatic check_statuses(int channels[$], string what);
  wait_rounds(2);
  foreach (channels[k]) check_status(channels[k], what);
endtask

task automatic expect_status(int channel, logic [31:0] expected, string what);
  expect_read(channel_addr(channel, WordStatus), expected, 1'b0, what);
endtask

// Fields the specification fixes, and the model's value of the whole word
task automatic expect_status_fields(int channel, int active, int is_pending, int last_result,
                                    int generation, string what);
  logic [31:0] data;
  logic slverr;
  int model_error;
  logic [31:0] model_value;
  host_read(channel_addr(channel, WordStatus), data, slverr);
  model_value = bz_tm_read_reg(model, channel, WordStatus, model_error);
  if (slverr || data[0] !== 1'(active) || data[1] !== 1'(is_pending) ||
      (last_result >= 0 && data[6:4] !== 3'(last_result)) || data[11:8] !== 4'(generation))
    fail($sformatf("%s: ch%0d STATUS 0x%08h PSLVERR %0d, expected active %0d pending %0d result %0d generation %0d",
                   what, channel, data, slverr, active, is_pending, last_result, generation));
  if (data !== model_value)
    fail($sformatf("%s: ch%0d STATUS 0x%08h, model gives 0x%08h", what, channel, data,
                   model_value));
endtask

task automatic expect_irq(int bit_index, bit expected, string what);
  logic [31:0] data;
  logic slverr;
  host_read(RegIrqStatus, data, slverr);
  if (data[bit_index] !== expected)
    fail($sformatf("%s: IRQ_STATUS bit %0d is %0d", what, bit_index, data[bit_index]));
endtask

task automatic clear_irq(int bit_index);
  logic slverr;
  u_apb.write(RegIrqStatus, 32'(1) << bit_index, slverr);
endtask

function automatic void require(bit condition, string what);
  if (!condition) fail({"test did not reach its case: ", what});
endfunction

// One E1-like SinBOC(1,1) data and pilot channel from RAM codes
task automatic test_one_channel();
  int channels[$] = '{5};
  setup_channel(5, KindE1);
  boot();
  start_channels(channels);
  wait_rounds(60);
  sync_channel(5);
  wait_settled(5);
  wait_rounds(200);
  check_statuses(channels, "one_channel");
  finish_checks(10, 3);
endtask

// E5a-like BPSK channel with LFSR codes on both components. Channel 17 is in
// slice 1 of the full top, and channel 5 on the one-slice build.
task automatic test_lfsr_channel();
  int channel = 17 % NumChannels;
  int channels[$] = '{channel};
  setup_channel(channel, KindE5a);
  boot();
  start_channels(channels);
  wait_rounds(50);
  sync_channel(channel);
  wait_settled(channel);
  wait_rounds(200);
  check_statuses(channels, "lfsr_channel");
  finish_checks(8, 3);
endtask

// Every channel active with mixed settings, rates written as it runs
task automatic test_mixed48();
  int channels[$];
  for (int c = 0; c < NumChannels; c++) begin
    setup_channel(c, chan_kind_e'(c % 4));
    channels.push_back(c);
  end
  boot();
  start_channels(channels);

  for (int step = 0; step < 24; step++) begin
    int channel = int'($urandom % NumChannels);
    longint target;
    wait_rounds(8);
    wait_settled(channel);
    if (step % 6 == 5) begin
      sync_channel(channel);
    end else begin
      read_round_block(target);
      rates_at(channel, chan_cfg[channel].carrier_rate + 32'(signed'(int'($urandom % 4001)) - 2000),
               chan_cfg[channel].code_rate + 40'($urandom % 100000), target + 4,
               int'($urandom % BlockSamples));
    end
  end
  wait_rounds(60);
  check_statuses(channels, "mixed48");
  for (int c = 0; c < NumChannels; c++)
    if (dumps_per_channel[c] < 2) fail($sformatf("ch%0d made %0d dumps", c, dumps_per_channel[c]));
  finish_checks(200, 40);
endtask

// RATES commands landing in a block that also holds a code epoch and a dump
task automatic test_rate_rollover();
  int channels[$] = '{1, 14, 27, 40};
  int hits;
  foreach (channels[k]) setup_channel(channels[k], KindCa);
  boot();
  start_channels(channels);
  wait_rounds(20);

  for (int step = 0; step < 16; step++) begin
    int channel = channels[step % 4];
    longint now;
    longint epoch_block;
    int epoch_offset;
    int offset;
    wait_settled(channel);
    read_round_block(now);
    predict_epoch(channel, now + 4, epoch_block, epoch_offset);
    case (step % 4)
      0: offset = epoch_offset;
      1: offset = (epoch_offset > 0) ? epoch_offset - 1 : 0;
      2: offset = (epoch_offset < BlockSamples - 1) ? epoch_offset + 1 : epoch_offset;
      default: offset = int'($urandom % BlockSamples);
    endcase
    rates_at(channel, chan_cfg[channel].carrier_rate - 32'(step * 997),
             chan_cfg[channel].code_rate + 40'(step * 12345), epoch_block, offset);
    wait_settled(channel);
    wait_rounds(2);
    if (exp_dump_blocks[channel].exists(epoch_block)) hits++;
  end
  $display("RATES landed with a dump and a code epoch in %0d of 16 blocks", hits);
  require(hits >= 8, "RATES in the block of a dump");
  wait_rounds(20);
  check_statuses(channels, "rate_rollover");
  finish_checks(30, 3);
endtask

// Multi-period integrations across the wrap of the secondary code
task automatic test_secondary_straddle();
  int channels[$] = '{2, 15, 28};
  setup_channel(2, KindE1);
  chan_cfg[2].pilot_index = 23;
  setup_channel(15, KindE5a);
  chan_cfg[15].data_length = 4;
  chan_cfg[15].data_index = 8;
  chan_cfg[15].pilot_length = 3;
  chan_cfg[15].pilot_index = 19;
  setup_channel(28, KindMixed);
  chan_cfg[28].data_index = 2;
  chan_cfg[28].pilot_index = 126;
  boot();
  start_channels(channels);
  wait_rounds(30);
  foreach (channels[k]) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(320);
  foreach (channels[k]) begin
    int channel = channels[k];
    if (wiped_dumps[channel] < 3)
      fail($sformatf("ch%0d made %0d multi-period wiped dumps", channel, wiped_dumps[channel]));
  end
  check_statuses(channels, "secondary_straddle");
  finish_checks(30, 3);
endtask

// Hitless start and stop, and a restart on another satellite near a dump
task automatic test_start_stop();
  int quiet[$] = '{0, 13, 26, 39, 4, 17, 30, 43};
  int restart_channel = 8;
  int late_channel = 20;
  int stop_channel = 33;
  int first[$];
  chan_cfg_t second;
  longint now;
  longint epoch_block;
  int epoch_offset;
  longint target;

  foreach (quiet[k]) begin
    setup_channel(quiet[k], chan_kind_e'(k % 4));
    quiet_channel[quiet[k]] = 1'b1;
  end
  setup_channel(restart_channel, KindCa);
  setup_channel(late_channel, KindE1);
  setup_channel(stop_channel, KindE5a);
  second = make_cfg(KindCa);
  second.data_base = (chan_cfg[restart_channel].data_base + 4096) % 8192 / 32 * 32;
  second.pilot_base = (second.data_base + 1024) % 8192;
  second.sat = add_satellite(second);
  quiet_model = bz_tm_new(NumSlices, SlotsPerRound, Cfg.code_ram_chips);

  boot();
  first = quiet;
  first.push_back(restart_channel);
  first.push_back(stop_channel);
  begin
    chan_cfg_t original = chan_cfg[restart_channel];
    chan_cfg[restart_channel] = second;
    load_code_ram(restart_channel);
    chan_cfg[restart_channel] = original;
  end
  start_channels(first);
  wait_rounds(40);

  // Shadows of the next satellite only matter at the next START
  chan_cfg[restart_channel] = second;
  load_shadows(restart_channel);
  read_round_block(now);
  predict_epoch(restart_channel, now + 5, epoch_block, epoch_offset);
  issue_command(restart_channel, CMD_STOP, epoch_block + 1);
  issue_command(stop_channel, CMD_STOP, epoch_block + 2);
  load_code_ram(late_channel);
  load_patterns(late_channel);
  load_shadows(late_channel);
  issue_command(late_channel, CMD_START, epoch_block + 2);
  wait_settled(restart_channel);
  issue_command(restart_channel, CMD_START, epoch_block + 3);
  wait_settled(restart_channel);
  wait_settled(late_channel);
  wait_settled(stop_channel);
  require(exp_dump_blocks[restart_channel].exists(epoch_block), "dump before the stop");

  wait_rounds(150);
  first.push_back(late_channel);
  check_statuses(first, "start_stop");
  foreach (quiet[k])
    if (dumps_per_channel[quiet[k]] < 3) fail($sformatf("ch%0d made too few dumps", quiet[k]));
  if (dumps_per_channel[late_channel] < 3) fail("the late channel made too few dumps");
  require(quiet_matched >= 20, "dumps compared with the undisturbed run");
  finish_checks(40, 3);
endtask

// SETTINGS landing inside an integration
task automatic test_settings_mid();
  int channels[$] = '{7, 31};
  setup_channel(7, KindE5a);
  setup_channel(31, KindMixed);
  boot();
  start_channels(channels);
  wait_rounds(30);
  foreach (channels[k]) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(40);

  for (int step = 0; step < 3; step++) begin
    foreach (channels[k]) begin
      int channel = channels[k];
      longint now;
      longint epoch_block;
      int epoch_offset;
      chan_cfg[channel].data_length = 1 + int'($urandom % 5);
      chan_cfg[channel].pilot_length = 2 + int'($urandom % 4);
      chan_cfg[channel].data_el = int'($urandom % 65);
      chan_cfg[channel].pilot_el = int'($urandom % 65);
      chan_cfg[channel].pilot_wide = int'($urandom % 65);
      write_channel_word(channel, WordSpacing, {
                         9'd0, 7'(chan_cfg[channel].pilot_wide), 1'b0,
                         7'(chan_cfg[channel].pilot_el), 1'b0, 7'(chan_cfg[channel].data_el)});
      write_channel_word(channel, WordIntegration, {
                         8'(chan_cfg[channel].pilot_sec_length),
                         8'(chan_cfg[channel].data_sec_length), 3'd0,
                         5'(chan_cfg[channel].pilot_length), 3'd0,
                         5'(chan_cfg[channel].data_length)});
      read_round_block(now);
      predict_epoch(channel, now + 4, epoch_block, epoch_offset);
      issue_command(channel, CMD_SETTINGS, epoch_block + 3);
    end
    foreach (channels[k]) wait_settled(channels[k]);
    wait_rounds(120);
  end

  foreach (channels[k]) begin
    int channel = channels[k];
    if (last_dump[channel].settings_generation < 4)
      fail($sformatf("ch%0d settings generation %0d after a SYNC and three SETTINGS", channel,
                     last_dump[channel].settings_generation));
    if (last_dump[channel].data_end && last_dump[channel].data_length !=
        5'(chan_cfg[channel].data_length))
      fail($sformatf("ch%0d data length %0d, last SETTINGS gave %0d", channel,
                     last_dump[channel].data_length, chan_cfg[channel].data_length));
  end
  check_statuses(channels, "settings_mid");
  finish_checks(20, 3);
endtask

// Synced records whose index sits at or above its component's length, seen
// in the integration unit's state as each record is written back
int unsigned above_length[NumChannels][2];

always @(posedge core_clk) begin
  if (core_rst_n && u_dut.u_integ.u_chan.valid_q && u_dut.u_integ.phase_q == 3'd7) begin
    automatic int channel = int'(u_dut.u_integ.u_chan.record_q.channel);
    automatic int data_length = int'(u_dut.u_integ.u_chan.next_state_q.cfg.data_secondary_length);
    automatic int pilot_length = int'(u_dut.u_integ.u_chan.next_state_q.cfg.pilot_secondary_length);
    if (u_dut.u_integ.u_chan.next_state_q.synced) begin
      if (data_length != 0 && int'(u_dut.u_integ.u_chan.next_state_q.data_index) >= data_length)
        above_length[channel][0]++;
      if (pilot_length != 0 && int'(u_dut.u_integ.u_chan.next_state_q.pilot_index) >= pilot_length)
        above_length[channel][1]++;
    end
  end
end

// Secondary lengths shortened below the synced indices. Channel 5 has codes
// of 128 chips at 128/260 chips per sample and one-period dumps, channel 2
// integrates several periods, so its new lengths wait for the next
// integration. Both indices sit far above the new lengths when SETTINGS
// applies, and every dump after it is compared with the model.
task automatic test_secondary_shorten();
  int channels[$] = '{5, 2};
  int shortened = 0;
  longint earlier[$];

  chan_cfg[5] = make_cfg(KindCa);
  chan_cfg[5].code_length = 128;
  chan_cfg[5].code_chip = int'($urandom % 128);
  chan_cfg[5].code_rate = 40'((longint'(128) << 40) / 260);
  chan_cfg[5].data_sec_length = 100;
  chan_cfg[5].data_index = 80 + int'($urandom % 5);
  chan_cfg[5].pilot_sec_length = 127;
  chan_cfg[5].pilot_index = 100;
  chan_cfg[5].sat = add_satellite(chan_cfg[5]);
  setup_channel(2, KindMixed);
  chan_cfg[2].data_sec_length = 90;
  chan_cfg[2].data_index = 70 + int'($urandom % 10);
  chan_cfg[2].pilot_index = 110 + int'($urandom % 10);
  boot();
  start_channels(channels);
  wait_rounds(10);
  foreach (channels[k]) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(12);

  chan_cfg[5].data_sec_length = 7;
  chan_cfg[5].pilot_sec_length = 16;
  chan_cfg[2].data_sec_length = 3;
  chan_cfg[2].pilot_sec_length = 11;
  foreach (channels[k]) begin
    int channel = channels[k];
    longint target;
    write_channel_word(channel, WordIntegration, {
                       8'(chan_cfg[channel].pilot_sec_length),
                       8'(chan_cfg[channel].data_sec_length), 3'd0,
                       5'(chan_cfg[channel].pilot_length), 3'd0,
                       5'(chan_cfg[channel].data_length)});
    command_ahead(channel, CMD_SETTINGS, 4, 0, target);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  foreach (channels[k]) earlier.push_back(dumps_per_channel[channels[k]]);
  wait_rounds(150);
  foreach (channels[k]) shortened += int'(dumps_per_channel[channels[k]] - earlier[k]);
  $display("secondary_shorten: %0d dumps after the shorter lengths", shortened);
  require(shortened >= 30, "dumps after the shorter lengths");
  foreach (channels[k])
    require(above_length[channels[k]][0] > 0 && above_length[channels[k]][1] > 0,
            $sformatf("ch%0d: an index above a shortened length", channels[k]));
  check_statuses(channels, "secondary_shorten");
  finish_checks(40, 3);
endtask

// Sample clock above spec: rounds fall behind, blocks are coasted and lost
task automatic test_lost_blocks();
  int channels[$] = '{0, 5, 13, 22, 27, 34, 40, 47};
  logic [31:0] lost;
  logic [31:0] coasted;
  logic slverr;
  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  boot();
  start_channels(channels);
  wait_rounds(20);

  sample_half_ps = 4600;
  repeat (130 * 384) @(posedge core_clk);
  sample_half_ps = 6667;
  wait_rounds(200);

  host_read(RegLostBlocks, lost, slverr);
  host_read(RegCoastRounds, coasted, slverr);
  $display("lost blocks %0d, coasted rounds %0d (%0d seen), coasted dumps %0d", lost, coasted,
           coast_rounds_seen, coasted_dumps);
  require(lost > 0, "lost blocks");
  require(coast_rounds_seen > 0, "coasted rounds");
  require(coasted_dumps > 0, "dumps over coasted blocks");
  check_statuses(channels, "lost_blocks");
  finish_checks(20, 3);
endtask

// Late, busy and inactive commands, and the PSLVERR rules of the windows
task automatic test_cmd_reject();
  int active_a = 3;
  int active_b = 16;
  int idle_c = 29;
  int idle_d = 42;
  int channels[$] = '{3, 16};
  longint now;
  longint target;
  logic [31:0] data;
  logic slverr;

  setup_channel(active_a, KindE1);
  setup_channel(active_b, KindCa);
  setup_channel(idle_c, KindCa);
  setup_channel(idle_d, KindE5a);
  boot();
  start_channels(channels);
  wait_rounds(10);

  // Late
  read_round_block(now);
  issue_command(active_a, CMD_SETTINGS, now - 2);
  wait_settled(active_a);
  wait_rounds(1);
  expect_status(active_a, status_word(1, 0, RESULT_LATE, 1), "late SETTINGS");
  expect_irq(IrqCmdRejected, 1'b1, "late SETTINGS");
  clear_irq(IrqCmdRejected);
  expect_irq(IrqCmdRejected, 1'b0, "CMD_REJECTED cleared");

  // Busy, with the pending command kept
  read_round_block(now);
  target = now + 12;
  rates_at(active_b, chan_cfg[active_b].carrier_rate + 32'sd777,
           chan_cfg[active_b].code_rate + 40'd5000, target, 9);
  expect_status_fields(active_b, 1, 1, -1, 1, "RATES pending");
  host_write(channel_addr(active_b, WordCommand), {24'd0, 5'd0, CMD_SETTINGS}, slverr);
  expect_status(active_b, status_word(1, 1, RESULT_BUSY, 1), "busy SETTINGS");
  expect_irq(IrqCmdRejected, 1'b1, "busy SETTINGS");
  expect_write(channel_addr(active_b, WordCarrierRate), 32'h1234_5678, 1'b1,
               "shadow write while pending");
  expect_write(channel_addr(active_b, WordTarget), 32'(now), 1'b1,
               "TARGET_BLOCK write while pending");
  expect_read(channel_addr(active_b, WordCarrierRate), chan_cfg[active_b].carrier_rate, 1'b0,
              "shadow after a refused write");
  wait_settled(active_b);
  wait_rounds(1);
  expect_status(active_b, status_word(1, 0, RESULT_APPLIED, 1), "kept RATES applied");
  clear_irq(IrqCmdRejected);

  // Inactive
  read_round_block(now);
  issue_command(idle_c, CMD_STOP, now + 4);
  issue_command(idle_d, CMD_SETTINGS, now + 5);
  wait_settled(idle_c);
  wait_settled(idle_d);
  wait_rounds(1);
  expect_status(idle_c, status_word(0, 0, RESULT_INACTIVE, 0), "STOP to an inactive channel");
  expect_status(idle_d, status_word(0, 0, RESULT_INACTIVE, 0), "SETTINGS to an inactive channel");
  expect_irq(IrqCmdRejected, 1'b1, "inactive commands");
  clear_irq(IrqCmdRejected);

  // Late START leaves the channel inactive
  load_shadows(idle_d);
  read_round_block(now);
  issue_command(idle_d, CMD_START, now - 1);
  wait_settled(idle_d);
  wait_rounds(1);
  expect_status(idle_d, status_word(0, 0, RESULT_LATE, 0), "late START");
  expect_irq(IrqCmdRejected, 1'b1, "late START");
  clear_irq(IrqCmdRejected);

  // Window rules
  expect_write(PatternBase + 32'('h20 * active_a), 32'hA5A5_A5A5, 1'b1,
               "pattern write to an active channel");
  expect_write(PatternBase + 32'('h20 * idle_c + 4), 32'h5A5A_5A5A, 1'b0,
               "pattern write to an inactive channel");
  expect_write(CodeBase + 32'('h400 * active_a + 8), 32'hFFFF_0000, 1'b1,
               "code RAM write to an active channel");
  expect_read(CodeBase + 32'('h400 * idle_c + 8), 32'd0, 1'b0, "code RAM read");
  expect_write(CodeBase + 32'('h400 * idle_c + 8), 32'h0F0F_0F0F, 1'b0,
               "code RAM write to an idle channel");
  expect_write(channel_addr(idle_c, WordStatus), 32'h1, 1'b1, "STATUS write");
  expect_write(channel_addr(idle_c, 23), 32'h1, 1'b1, "write past the channel registers");
  expect_read(channel_addr(idle_c, 31), 32'h0, 1'b1, "read past the channel registers");
  expect_write(RegRounds, 32'h0, 1'b1, "ROUNDS write");
  expect_write(RegSchedStatus, 32'h1, 1'b1, "SCHED_STATUS write");
  expect_read(channel_addr(idle_c, WordCommand), 32'h0, 1'b0, "COMMAND read");

  // Pending START closes the code RAM and the shadows
  read_round_block(now);
  issue_command(idle_d, CMD_START, now + 40);
  expect_write(CodeBase + 32'('h400 * idle_d), 32'h1111_1111, 1'b1,
               "code RAM write with a pending START");
  expect_write(channel_addr(idle_d, WordSpacing), 32'h0, 1'b1,
               "shadow write with a pending START");
  expect_status_fields(idle_d, 0, 1, -1, 0, "START pending");
  wait_settled(idle_d);
  wait_rounds(1);
  expect_status(idle_d, status_word(1, 0, RESULT_APPLIED, 1), "START applied");
  expect_irq(IrqCmdRejected, 1'b0, "no rejection since the last clear");

  wait_rounds(40);
  channels.push_back(idle_c);
  channels.push_back(idle_d);
  check_statuses(channels, "cmd_reject");
  finish_checks(5, 1);
endtask

// Core reset while tracking, then an access in the first cycle after it
task automatic test_reset_tracking();
  int channels[$] = '{1, 14, 27, 40};
  int restarted[$] = '{14, 40};
  logic [31:0] data;
  logic slverr;

  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  boot();
  start_channels(channels);
  wait_rounds(40);

  // Reset in the middle of a round
  while (!(job_valid[0] && job[0].channel == 5)) @(posedge core_clk);
  core_rst_n = 1'b0;
  repeat (6) @(posedge core_clk);
  @(negedge core_clk);
  core_rst_n = 1'b1;
  clear_records(1'b1);
  rounds_seen = 0;
  coast_rounds_seen = 0;
  track_rounds_seen = 0;
  max_round_cycles = 0;
  bz_tm_reset(model);

  u_apb.strict_timing = 1'b0;
  host_read(RegId, data, slverr);
  u_apb.strict_timing = 1'b1;
  if (slverr || data !== 32'h425A_4753)
    fail($sformatf("ID read right after the reset gave 0x%08h PSLVERR %0d", data, slverr));

  foreach (channels[k]) expect_status(channels[k], 32'h0, "STATUS after the core reset");
  expect_read(RegRounds, 32'h0, 1'b0, "ROUNDS after the core reset");
  do host_read(RegStatus, data, slverr); while (!data[0]);
  wait_rounds(5);

  start_channels(restarted);
  wait_rounds(150);
  foreach (restarted[k])
    if (dumps_per_channel[restarted[k]] < 3)
      fail($sformatf("ch%0d made too few dumps after the reset", restarted[k]));
  check_statuses(channels, "reset_tracking");
  finish_checks(10, 2);
endtask

// Rates written many times: every job, capture and dump against the start
// values plus the sum of the rates over the samples
task automatic test_nco_sum();
  int channels[$] = '{2, 9, 19, 30, 36, 47};
  int back_to_back = 47;
  int rates_written = 0;
  longint now;
  longint target;
  longint epoch_block;
  int epoch_offset;
  int offset;

  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  boot();
  start_channels(channels);
  wait_rounds(12);

  for (int step = 0; step < 30; step++) begin
    int channel = channels[step % channels.size()];
    logic signed [31:0] carrier_rate;
    logic [39:0] code_rate;

    wait_settled(channel);
    read_round_block(now);
    predict_epoch(channel, now + 4, epoch_block, epoch_offset);
    target = now + 4;
    case (step % 5)
      0: begin
        target = epoch_block;
        offset = epoch_offset;
      end
      1: offset = 0;
      2: offset = BlockSamples - 1;
      3: begin
        // On the epoch strobe, so the capture sees the change
        longint strobe = last_epoch_index;
        if (strobe < 0) strobe = (now + 4) * BlockSamples + 5;
        while (strobe / BlockSamples < now + 4) strobe += longint'(epoch_period);
        target = strobe / BlockSamples;
        offset = int'(strobe % BlockSamples);
      end
      default: offset = int'($urandom % BlockSamples);
    endcase
    carrier_rate = (step % 3 == 2) ? -chan_cfg[channel].carrier_rate :
                                     chan_cfg[channel].carrier_rate + 32'(signed'(int'($urandom % 200001)) - 100000);
    code_rate = code_rate_of(0.10, 0.49);
    rates_at(channel, carrier_rate, code_rate, target, offset);
    rates_written++;
  end

  // Changes in consecutive blocks of a channel in the last slot, each written
  // once the model has run the block before
  wait_settled(back_to_back);
  read_round_block(now);
  target = now + 4;
  for (int step = 0; step < 4; step++) begin
    rates_at(back_to_back, chan_cfg[back_to_back].carrier_rate + 32'sd5000,
             code_rate_of(0.20, 0.45), target + step, 7 * step);
    rates_written++;
    wait_fed(target + step);
    if (pending[back_to_back].valid) fail("back-to-back RATES still pending");
  end
  wait_rounds(60);

  foreach (channels[k]) check_status(channels[k], "nco_sum");
  begin
    int applied = 0;
    foreach (channels[k]) applied += applied_count[channels[k]][CMD_RATES];
    $display("RATES applied %0d of %0d written", applied, rates_written);
    if (applied != rates_written) fail($sformatf("%0d RATES applied, %0d written", applied, rates_written));
  end
  require(sum_latch_checks >= 20, "captures checked against the sum of the rates");
  require(sum_dump_checks >= 40, "dumps checked against the sum of the rates");
  finish_checks(40, 20);
endtask

// Stop and restart channels on other satellites within three blocks of a dump
typedef enum int {
  RestartStopNextStartAfter,
  RestartStopNextStartLater,
  RestartDirectNext,
  RestartDirectLater,
  RestartStopLaterStartAfter,
  RestartDirectSame
} restart_kind_e;

task automatic test_restart_other();
  int channels[$] = '{11, 23, 35, 5, 16, 40, 0, 29};
  restart_kind_e kinds[$] = '{RestartStopNextStartAfter, RestartStopNextStartLater,
                              RestartDirectNext, RestartStopLaterStartAfter, RestartDirectLater,
                              RestartDirectSame};
  chan_cfg_t second[NumChannels];
  int restarted[$];

  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  for (int k = 0; k < kinds.size(); k++) begin
    int channel = channels[k];
    second[channel] = make_cfg(chan_kind_e'((k + 2) % 4));
    second[channel].data_base = (chan_cfg[channel].data_base + 4096) % 8192;
    second[channel].pilot_base = (second[channel].data_base + 1024) % 8192;
    second[channel].sat = add_satellite(second[channel]);
    restarted.push_back(channel);
  end
  boot();

  // The next satellite's codes go in while the RAM is still writable
  foreach (restarted[k]) begin
    chan_cfg_t original = chan_cfg[restarted[k]];
    chan_cfg[restarted[k]] = second[restarted[k]];
    load_code_ram(restarted[k]);
    chan_cfg[restarted[k]] = original;
  end
  start_channels(channels);
  wait_rounds(30);

  foreach (restarted[k]) begin
    int channel = restarted[k];
    restart_kind_e kind = kinds[k];
    longint now;
    longint dump_block;
    int epoch_offset;
    logic [3:0] old_generation = expected_generation[channel];

    // Shadows only matter at the next START
    chan_cfg[channel] = second[channel];
    load_shadows(channel);
    read_round_block(now);
    predict_epoch(channel, now + 6, dump_block, epoch_offset);

    case (kind)
      RestartStopNextStartAfter: begin
        issue_command(channel, CMD_STOP, dump_block + 1);
        wait_fed(dump_block + 1);
        issue_command(channel, CMD_START, dump_block + 2);
      end
      RestartStopNextStartLater: begin
        issue_command(channel, CMD_STOP, dump_block + 1);
        wait_fed(dump_block + 1);
        issue_command(channel, CMD_START, dump_block + 3);
      end
      RestartDirectNext: issue_command(channel, CMD_START, dump_block + 1);
      RestartStopLaterStartAfter: begin
        issue_command(channel, CMD_STOP, dump_block + 2);
        wait_fed(dump_block + 2);
        issue_command(channel, CMD_START, dump_block + 3);
      end
      RestartDirectLater: issue_command(channel, CMD_START, dump_block + 3);
      default: issue_command(channel, CMD_START, dump_block);
    endcase
    wait_settled(channel);
    if (expected_generation[channel] != old_generation + 4'd1)
      fail($sformatf("ch%0d restart did not apply", channel));
    if (kind != RestartDirectSame)
      require(exp_dump_blocks[channel].exists(dump_block),
              $sformatf("ch%0d dump of the old generation just before the restart", channel));
    wait_rounds(2);
  end

  wait_rounds(150);
  foreach (restarted[k]) begin
    int channel = restarted[k];
    int generation = int'(expected_generation[channel]);
    if (dumps_by_generation[channel][generation] < 3)
      fail($sformatf("ch%0d made %0d dumps in generation %0d", channel,
                     dumps_by_generation[channel][generation], generation));
  end
  check_statuses(channels, "restart_other");
  finish_checks(60, 10);
endtask

// One FIFO gap of about `blocks` blocks, then the time until rounds start
// again with at most one newer block waiting
task automatic gap_catch_up(int blocks);
  longint gap_start = newest_block;
  longint coast_before = coast_rounds_seen;
  longint dumps_before;
  logic [31:0] data;
  logic slverr;

  gap_last_block = -1;
  catchup_cycle = -1;
  max_queue_after_catchup = 0;
  overflow_fifo(blocks * BlockSamples + 16);
  gap_end_cycle = cycle;
  gap_end_round = rounds_seen;
  dumps_before = dumps_matched;

  // The last block the gap touches is pushed once it completes
  repeat (4 * BlockSamples * 8) @(posedge core_clk);
  gap_last_block = last_erased_block;
  require(gap_last_block > gap_start, "erased blocks from the gap");
  $display("gap of %0d blocks: erased blocks %0d to %0d", blocks, gap_start + 1, gap_last_block);

  while (catchup_cycle < 0 && cycle - gap_end_cycle < 2_000_000) @(posedge core_clk);
  if (catchup_cycle < 0) begin
    fail("scheduler still behind 2,000,000 cycles after the gap");
    return;
  end
  $display("catch-up after %0d erased blocks: %0d blocks after the last erased one, %0d rounds, %0d cycles from the end of the gap",
           gap_last_block - gap_start, catchup_block - gap_last_block, catchup_rounds,
           catchup_cycle - gap_end_cycle);

  wait_rounds(100);
  for (int k = 0; k < 8; k++) begin
    host_read(RegSchedStatus, data, slverr);
    if (data[7:4] > 1) fail($sformatf("SCHED_STATUS shows %0d descriptors queued after catch-up", data[7:4]));
    repeat (97) @(posedge core_clk);
  end
  if (max_queue_after_catchup > 1)
    fail($sformatf("%0d blocks queued at a round start after catch-up", max_queue_after_catchup));
  host_read(RegLostBlocks, data, slverr);
  $display("coasted rounds %0d, lost blocks %0d in total, dumps since the gap %0d",
           coast_rounds_seen - coast_before, data, dumps_matched - dumps_before);
  require(coast_rounds_seen - coast_before >= blocks, "coasted rounds over the gap");
  require(dumps_matched - dumps_before >= 40, "dumps after the gap");
endtask

// Gaps of many blocks with LFSR channels: coasting, bit-exact dumps after
// them and the time the scheduler takes to catch up, for a long gap and then
// a short one
task automatic test_long_gap();
  int channels[$] = '{3, 8, 17, 22, 29, 38, 41, 46};
  chan_kind_e kinds[$] = '{KindE5a, KindE5a, KindMixed, KindE5a, KindE1, KindE5a, KindMixed, KindCa};

  foreach (channels[k]) setup_channel(channels[k], kinds[k]);
  boot();
  start_channels(channels);
  wait_rounds(20);
  foreach (channels[k]) if (k % 2 == 0) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(30);
  check_windows = 1'b1;

  gap_catch_up(40);
  gap_catch_up(10);
  check_statuses(channels, "long_gap");
  finish_checks(60, 5);
endtask

// Every channel active, erased single blocks and runs, and a coasted block
// that holds the code epochs of every channel
task automatic test_coast48();
  int channels[$];
  longint now;
  longint start_block;
  longint epoch_block = -1;
  int singles = 0;
  int longest_run = 0;
  int coasted_ends = 0;
  int model_ends = 0;

  // Periods of exactly 1024 samples, with every epoch in the same block
  for (int c = 0; c < NumChannels; c++) begin
    int first_epoch = 1 + (c * 5) % 63;
    logic [63:0] position;
    chan_cfg[c] = make_cfg(chan_kind_e'(c % 4));
    chan_cfg[c].code_rate = 40'(longint'(chan_cfg[c].code_length) << 30);
    position = 64'(longint'(chan_cfg[c].code_length) * longint'(first_epoch)) << 30;
    chan_cfg[c].code_chip = int'(position >> 40);
    chan_cfg[c].code_fraction = 32'(position[39:8]);
    chan_cfg[c].sat = add_satellite(chan_cfg[c]);
    channels.push_back(c);
  end
  boot();
  foreach (channels[k]) begin
    load_code_ram(channels[k]);
    load_patterns(channels[k]);
    load_shadows(channels[k]);
  end
  read_round_block(now);
  start_block = now + 24;
  foreach (channels[k]) issue_command(channels[k], CMD_START, start_block);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(20);
  foreach (channels[k]) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(20);
  check_windows = 1'b1;

  // Single erased blocks away from the epoch blocks
  for (int k = 0; k < 4; k++) begin
    longint block = newest_block + 3;
    if ((block - start_block + 1) % 16 == 0) block++;
    wait_beat(block * BlockSamples - 8);
    overflow_fifo(16 + 12);
    wait_rounds(12);
  end

  // A run of erased blocks
  wait_beat((newest_block + 2) * BlockSamples);
  overflow_fifo(16 + 5 * BlockSamples);
  wait_rounds(40);

  // The block of every channel's epoch
  for (int attempt = 0; attempt < 3 && epoch_block < 0; attempt++) begin
    longint candidate = start_block - 1 + 16 * ((newest_block + 4 - start_block) / 16 + 1);
    wait_beat(candidate * BlockSamples - 40);
    overflow_fifo(16 + 100);
    wait_rounds(24);
    if (block_info.exists(candidate) && block_info[candidate].erased) epoch_block = candidate;
  end
  wait_rounds(80);

  // Erased runs from the descriptors
  begin
    longint run = 0;
    for (longint b = 0; b <= newest_block + 1; b++) begin
      if (block_info.exists(b) && block_info[b].erased) begin
        run++;
      end else begin
        if (run == 1) singles++;
        if (run > longest_run) longest_run = int'(run);
        run = 0;
      end
    end
  end
  $display("single erased blocks %0d, longest erased run %0d, epoch block %0d coasted %0d",
           singles, longest_run, epoch_block, epoch_block >= 0);
  require(singles >= 1, "a single erased block");
  require(longest_run >= 3, "a run of erased blocks");
  require(epoch_block >= 0, "the block of every channel's epoch erased");

  if (epoch_block >= 0) begin
    foreach (channels[k]) begin
      int channel = channels[k];
      if (exp_dump_blocks[channel].exists(epoch_block)) begin
        model_ends++;
        if (dut_coasted_end[channel].exists(epoch_block)) coasted_ends++;
        else fail($sformatf("ch%0d: no coasted dump in block %0d", channel, epoch_block));
      end
    end
    $display("dumps ending in the coasted epoch block: model %0d, DUT %0d", model_ends, coasted_ends);
    require(model_ends >= 24, "dumps ending in the coasted epoch block");
  end
  require(coasted_dumps >= 48, "dumps over coasted blocks");
  check_statuses(channels, "coast48");
  finish_checks(400, 40);
endtask

// Time lost, from a saturated gap and from a sample-domain reset, stops every
// active channel once the commands of its block have applied
task automatic test_time_lost();
  int channels[$] = '{1, 12, 21, 26, 39, 44};
  int rates_channel = 1;
  int settings_channel = 12;
  int sync_channel_id = 26;
  int idle_first = 33;
  int idle_second = 34;
  int all[$];
  longint block;
  logic [31:0] data;
  logic slverr;

  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  setup_channel(idle_first, KindCa);
  setup_channel(idle_second, KindE5a);
  boot();
  start_channels(channels);
  wait_rounds(60);
  load_code_ram(idle_first);
  load_patterns(idle_first);
  load_shadows(idle_first);
  clear_irq(IrqChannelStopped);
  expect_irq(IrqChannelStopped, 1'b0, "before the saturated gap");

  // Commands for the block that the gap will start in
  wait_beat(newest_block * BlockSamples + 70);
  block = newest_block + 3;
  write_channel_word(rates_channel, WordCarrierRate, chan_cfg[rates_channel].carrier_rate + 32'sd321);
  issue_command(rates_channel, CMD_RATES, block, 21);
  write_channel_word(settings_channel, WordIntegration, 32'h0000_0302);
  issue_command(settings_channel, CMD_SETTINGS, block);
  issue_command(sync_channel_id, CMD_SYNC, block);
  issue_command(idle_first, CMD_START, block);
  require(last_round_block < block, "commands written before the round of the gap block");
  wait_beat(block * BlockSamples + 4);
  overflow_fifo(65535 + 256);

  // Let the stream finish the gap, then hold it while the rounds coast
  repeat (4096) @(posedge core_clk);
  sample_run = 1'b0;
  require(block_info.exists(block) && block_info[block].time_lost, "time_lost on the gap block");
  require(!(block_info.exists(block - 1) && block_info[block - 1].time_lost),
          "block before the gap without time_lost");
  while (last_round_block < newest_block) @(posedge core_clk);
  sample_run = 1'b1;
  wait_rounds(10);

  all = channels;
  all.push_back(idle_first);
  foreach (all[k]) expect_status_fields(all[k], 0, 0, RESULT_TIME_LOST, 1, "saturated gap");
  expect_irq(IrqChannelStopped, 1'b1, "saturated gap");
  require(applied_count[rates_channel][CMD_RATES] == 1, "RATES in the gap block");
  require(applied_count[settings_channel][CMD_SETTINGS] == 1, "SETTINGS in the gap block");
  require(applied_count[sync_channel_id][CMD_SYNC] == 1, "SYNC in the gap block");
  require(applied_count[idle_first][CMD_START] == 1, "START in the gap block");
  if (bz_tm_events(model, 1) == 0) fail("model stopped no channel for time lost");

  // Same again from a sample-domain reset alone
  start_channels(channels);
  wait_rounds(60);
  load_code_ram(idle_second);
  load_patterns(idle_second);
  load_shadows(idle_second);
  clear_irq(IrqChannelStopped);
  expect_irq(IrqChannelStopped, 1'b0, "before the sample-domain reset");
  wait_beat(newest_block * BlockSamples + 70);
  block = newest_block + 3;
  issue_command(idle_second, CMD_START, block);
  write_channel_word(rates_channel, WordCarrierRate, chan_cfg[rates_channel].carrier_rate - 32'sd99);
  issue_command(rates_channel, CMD_RATES, block, 40);
  require(last_round_block < block, "commands written before the round of the reset block");
  wait_beat(block * BlockSamples + 4);
  sample_rst_n = 1'b0;
  repeat (8) @(posedge sample_clk);
  sample_rst_n = 1'b1;
  wait_fed(block + 4);
  require(block_info.exists(block) && block_info[block].time_lost && block_info[block].erased,
          "erased block with time_lost after the sample-domain reset");
  wait_rounds(4);

  all = channels;
  all.push_back(idle_second);
  foreach (all[k])
    expect_status_fields(all[k], 0, 0, RESULT_TIME_LOST, int'(expected_generation[all[k]]),
                         "sample-domain reset");
  expect_irq(IrqChannelStopped, 1'b1, "sample-domain reset");
  require(applied_count[rates_channel][CMD_RATES] == 2, "RATES in the reset block");
  require(applied_count[idle_second][CMD_START] == 1, "START in the reset block");
  $display("channels stopped for time lost: %0d", time_lost_stops);
  require(time_lost_stops == 2 * channels.size() + 2, "every active channel stopped twice");
  all.push_back(idle_first);
  check_statuses(all, "time_lost");
  finish_checks(20, 3);
endtask

// A START that applies inside a time_lost run, after its first block,
// stands when it was written after the run's first block, and is refused
// there when it was written before. Only the run's first block stops the
// active channels.
task automatic test_time_lost_run();
  int channels[$] = '{2, 15, 28, 41};
  int first_start = 7;
  int second_start = 19;
  int inside_start = 32;
  int in_run[$] = '{19, 32};
  int run_starts[$] = '{12, 20};
  int all[$];
  int expected_stops;
  longint block;
  longint after_run;
  bit stop_after_run;

  foreach (channels[k]) setup_channel(channels[k], chan_kind_e'(k % 4));
  setup_channel(first_start, KindCa);
  setup_channel(second_start, KindE1);
  setup_channel(inside_start, KindE5a);
  boot();
  start_channels(channels);
  wait_rounds(40);
  all = '{first_start, second_start, inside_start};
  foreach (all[k]) begin
    load_code_ram(all[k]);
    load_patterns(all[k]);
    load_shadows(all[k]);
  end
  clear_irq(IrqChannelStopped);

  // STARTs for the run's first, second and tenth block, the last two
  // refused at the first. Once its round is done, STARTs for two later
  // blocks of the run.
  wait_beat(newest_block * BlockSamples + 70);
  block = newest_block + 3;
  issue_command(first_start, CMD_START, block);
  issue_command(second_start, CMD_START, block + 1);
  issue_command(inside_start, CMD_START, block + 9);
  require(last_round_block < block, "commands written before the round of the gap block");
  wait_beat(block * BlockSamples + 4);
  overflow_fifo(65535 + 256);
  wait_fed(block);
  foreach (in_run[k]) begin
    require(refused_count[in_run[k]] == 1, $sformatf("ch%0d START not refused", in_run[k]));
    expect_status_fields(in_run[k], 0, 0, ResultStartLost, 0, "START for a later block of the run");
    issue_command(in_run[k], CMD_START, block + run_starts[k]);
  end

  repeat (4096) @(posedge core_clk);
  sample_run = 1'b0;
  require(block_info.exists(block) && block_info[block].time_lost &&
          block_info[block].run_index == 0, "time_lost run from the gap block");
  require(block_info.exists(block + 9) && block_info[block + 9].time_lost &&
          block_info[block + 9].run_index == 9, "run of at least ten blocks");
  while (last_round_block < newest_block) @(posedge core_clk);
  sample_run = 1'b1;
  wait_rounds(10);

  // The block after the run has a descriptor of its own, which carries
  // time_lost when the gap ended inside it
  after_run = block + 1;
  while (block_info.exists(after_run) && block_info[after_run].run_index > 0) after_run++;
  require(block_info.exists(after_run), "descriptor after the run");
  stop_after_run = block_info[after_run].time_lost;
  $display("time_lost run of %0d blocks from block %0d, next block time_lost %0d",
           after_run - block, block, stop_after_run);

  foreach (channels[k]) expect_status_fields(channels[k], 0, 0, RESULT_TIME_LOST, 1, "active at the run");
  expect_status_fields(first_start, 0, 0, RESULT_TIME_LOST, 1, "START at the run's first block");
  foreach (in_run[k])
    expect_status_fields(in_run[k], int'(!stop_after_run), 0,
                         stop_after_run ? RESULT_TIME_LOST : RESULT_APPLIED, 1,
                         "START inside the run");
  expect_irq(IrqChannelStopped, 1'b1, "time_lost run");
  foreach (all[k]) require(applied_count[all[k]][CMD_START] == 1, "START applied");

  // The started channels coast through the rest of the run
  foreach (in_run[k]) begin
    $display("ch%0d: %0d coasted records matched", in_run[k], coasted_psums_matched[in_run[k]]);
    require(coasted_psums_matched[in_run[k]] >= after_run - block - run_starts[k],
            "coasted records of a channel started inside the run");
  end
  expected_stops = channels.size() + 1 + (stop_after_run ? in_run.size() : 0);
  $display("channels stopped for time lost: %0d", time_lost_stops);
  if (time_lost_stops != expected_stops)
    fail($sformatf("%0d time_lost stops, %0d expected", time_lost_stops, expected_stops));
  all = channels;
  foreach (in_run[k]) all.push_back(in_run[k]);
  all.push_back(first_start);
  check_statuses(all, "time_lost_run");
endtask

// Round length with every channel active at 75 Msps and 600 MHz
task automatic test_round_time();
  int channels[$];
  logic [31:0] data;
  logic slverr;
  longint coast_before;

  for (int c = 0; c < NumChannels; c++) begin
    setup_channel(c, chan_kind_e'(c % 4));
    channels.push_back(c);
  end
  boot();
  start_channels(channels);
  wait_rounds(4);
  coast_before = coast_rounds_seen;
  max_round_queue = 0;
  max_round_cycles = 0;
  wait_rounds(150);

  host_read(RegRoundCyclesMax, data, slverr);
  $display("48 channels: ROUND_CYCLES_MAX %0d, bench %0d cycles (block %0d) over 150 rounds, limit 420",
           data, max_round_cycles, worst_round_block);
  if (slverr) fail("ROUND_CYCLES_MAX read ended with PSLVERR");
  if (data > 420) fail($sformatf("ROUND_CYCLES_MAX %0d above 420", data));
  if (longint'(data) < max_round_cycles)
    fail($sformatf("ROUND_CYCLES_MAX %0d below the %0d cycles the bench measured", data,
                   max_round_cycles));
  if (coast_rounds_seen != coast_before)
    fail($sformatf("%0d rounds coasted at the nominal sample rate", coast_rounds_seen - coast_before));
  if (max_round_queue > 1)
    fail($sformatf("%0d blocks queued at a round start at the nominal sample rate", max_round_queue));
  check_statuses(channels, "round_time");
  finish_checks(200, 40);
endtask

task automatic finish_checks(int unsigned dumps, int unsigned latches);
  if (dumps_matched < dumps)
    fail($sformatf("%0d dumps compared, at least %0d expected", dumps_matched, dumps));
  if (latches_matched < latches)
    fail($sformatf("%0d latches compared, at least %0d expected", latches_matched, latches));
endtask

// Pattern writes after a STOP. The window refuses them until cycle
// F + 81 + 8 (c / 12), where F is the cycle before the channel's job in the
// round of the stop block, and takes them from then on. One write per STOP,
// its PENABLE swept over every cycle from F + 4 to three cycles past the
// end of the hold in slice 3, and around the end in slice 0. Near the end of
// the hold the channel is synced first, so its dumps use the pattern, and
// every dump matches the model.
logic   stop_watch_on = 1'b0;
int     stop_watch_channel = -1;
longint stop_watch_block = -1;
longint stop_watch_job_cycle = -1;
longint stop_watch_take_cycle = -1;

always @(posedge core_clk) begin
  if (core_rst_n && stop_watch_on) begin
    if (job_valid[stop_watch_channel / SlotsPerRound] &&
        int'(job[stop_watch_channel / SlotsPerRound].channel) == stop_watch_channel &&
        job[stop_watch_channel / SlotsPerRound].stop)
      stop_watch_job_cycle = cycle;
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && stop_watch_take_cycle < 0 &&
        apb_req.paddr[19:0] >= 20'(PatternBase) && apb_req.paddr[19:0] < 20'(PatternBase + 'h600))
      stop_watch_take_cycle = cycle;
  end
end

task automatic test_stop_pattern();
  int channels[2] = '{45, 9};
  int first_delay[2] = '{4, 79};
  int runs = 0;
  int taken = 0;
  int wiped = 0;
  longint target;

  foreach (channels[k]) begin
    setup_channel(channels[k], KindE5a);
    chan_cfg[channels[k]].data_length = 1;
    chan_cfg[channels[k]].pilot_length = 1;
  end
  boot();
  foreach (channels[k]) begin
    int channel = channels[k];
    int slice = channel / SlotsPerRound;
    int hold_end = 81 + 8 * slice;
    load_code_ram(channel);
    load_patterns(channel);
    load_shadows(channel);
    for (int delay = first_delay[k]; delay <= hold_end + 3; delay++) begin
      logic [31:0] value = $urandom;
      logic slverr;
      int word = int'($urandom % 8);
      bit expected;
      longint stop_block;
      longint last;
      longint limit;

      // Start, and near the end of the hold sync and wait for a wiped dump,
      // then the STOP
      command_ahead(channel, CMD_START, 4, 0, target);
      wait_settled(channel);
      if (delay >= hold_end - 4) begin
        sync_channel(channel);
        wait_settled(channel);
        do begin
          last = dumps_per_channel[channel];
          while (dumps_per_channel[channel] == last) @(posedge core_clk);
        end while (!last_dump[channel].pilot_wiped);
        wiped++;
      end
      stop_watch_channel = channel;
      stop_watch_job_cycle = -1;
      stop_watch_take_cycle = -1;
      stop_watch_on = 1'b1;
      command_ahead(channel, CMD_STOP, 3, 0, stop_block);
      limit = cycle + 20000;
      while (stop_watch_job_cycle < 0 && cycle < limit) @(posedge core_clk);
      if (stop_watch_job_cycle < 0) begin
        fail($sformatf("ch%0d: no job with the stop flag for block %0d", channel, stop_block));
        break;
      end

      // The write's PENABLE in cycle F + delay, F = stop_watch_job_cycle - 1
      repeat (delay - 4) @(posedge core_clk);
      u_apb.write(PatternBase + 32'('h20 * channel + 4 * word), value, slverr);
      stop_watch_on = 1'b0;
      expected = stop_watch_take_cycle >= stop_watch_job_cycle - 1 + hold_end;
      if (slverr !== !expected)
        fail($sformatf("ch%0d pattern write taken at F + %0d after the STOP: PSLVERR %0d, expected %0d",
                       channel, stop_watch_take_cycle - stop_watch_job_cycle + 1, slverr, !expected));
      runs++;

      // A write the window took goes to the model once it has stopped the channel
      if (!slverr) begin
        wait_fed(stop_block);
        if (bz_tm_write_pattern(model, channel, word, value, 'hF) != 0)
          fail("the model refused a pattern write to a stopped channel");
        sync_pattern(channel, word, value);
        if (word < 4) chan_cfg[channel].data_pattern[32*word+:32] = value;
        else chan_cfg[channel].pilot_pattern[32*(word-4)+:32] = value;
        taken++;
      end
      wait_settled(channel);
    end
  end
  $display("stop_pattern: %0d writes after a STOP, %0d taken, %0d STOPs after a wiped dump", runs,
           taken, wiped);
  require(taken >= 6, "too few writes taken after the hold");
  require(runs - taken >= 80, "too few writes refused in the hold");
  require(wiped >= 14, "too few STOPs after a wiped dump");
  finish_checks(20, 0);
endtask
