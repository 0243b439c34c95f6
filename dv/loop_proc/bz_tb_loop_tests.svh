// Test scenarios of the loop processor testbench, included in tb_loop_proc

task automatic start_channel(int channel, int unsigned mode, bit wild);
  logic [31:0] words[NumSettings];
  random_settings(words, wild, mode);
  write_settings(channel, words);
  random_start_rates(channel, wild);
  request(channel, CMD_DO_START);
endtask

task automatic start_all(bit wild_half);
  for (int c = 0; c < NumChans; c++) begin
    start_channel(c, pick(128), wild_half && (c % 2 == 1));
  end
  wait_commands();
endtask

// A test that aims at a case fails when the case never came up
function automatic void require_covered(string name);
  if (!coverage.exists(name)) error($sformatf("%s never covered", name));
endfunction

// A SETTINGS command with new staged words
task automatic change_settings(int channel, int unsigned mode, bit wild);
  logic [31:0] words[NumSettings];
  random_settings(words, wild, mode);
  write_settings(channel, words);
  request(channel, CMD_DO_SETTINGS);
endtask

// Few channels, data component, early-minus-late, second-order PLL
task automatic test_basic();
  random_tap_percent = 0;
  length_change_percent = 0;
  wipe_change_percent = 0;
  for (int c = 0; c < 4; c++) start_channel(c * 13, 0, 1'b0);
  wait_commands();
  traffic_on = 1'b1;
  wait_rounds(40);
endtask

// Every channel dumps in every round, one dump every 8 cycles
task automatic test_traffic48();
  start_all(1'b1);
  traffic_on = 1'b1;
  host_percent = 20;
  wait_rounds(50);
endtask

// Every combination of component, code discriminator, PLL order, FLL,
// DLL order and aiding, changed by SETTINGS commands mid-integration
task automatic test_modes();
  for (int c = 0; c < NumChans; c++) start_channel(c, c, 1'b0);
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  for (int pass = 1; pass < 3; pass++) begin
    wait_rounds(15);
    for (int c = 0; c < NumChans; c++) change_settings(c, (c + 48 * pass) % 128, 1'b0);
    count("modes_pass");
  end
  wait_rounds(15);
endtask

// Staged writes while the loops run, taken only at SETTINGS; writes to
// pending channels fail
task automatic test_settings();
  start_all(1'b0);
  traffic_on = 1'b1;
  host_percent = 30;
  host_write_percent = 40;
  for (int k = 0; k < 60; k++) begin
    wait_rounds(1);
    for (int n = 0; n < 4; n++) begin
      int channel = pick(NumChans);
      if (command[channel] == CMD_IDLE) begin
        if (pick(3) == 0) change_settings(channel, pick(128), pick(4) == 0);
        else request(channel, CMD_DO_SETTINGS);
      end
    end
  end
endtask

// Starts, restarts with a new generation and stops
task automatic test_restart();
  start_all(1'b0);
  traffic_on = 1'b1;
  host_percent = 10;
  for (int k = 0; k < 60; k++) begin
    wait_rounds(1);
    for (int n = 0; n < 3; n++) begin
      int channel = pick(NumChans);
      if (command[channel] != CMD_IDLE) continue;
      case (pick(3))
        0: request(channel, CMD_DO_STOP);
        1: start_channel(channel, pick(128), 1'b0);
        default: begin
          random_start_rates(channel, pick(2) == 1);
          request(channel, CMD_DO_START);
        end
      endcase
    end
  end
endtask

// Coasted dumps around the hold limit, and saturated counts
task automatic test_held();
  coast_percent = 50;
  saturate_percent = 5;
  start_all(1'b0);
  traffic_on = 1'b1;
  dump_percent = 70;
  wait_rounds(60);
  require_covered("coasted_saturated");
endtask

// Saturated coasted counts over spans where 255 blocks are under a
// quarter, so only the saturation holds them
task automatic test_saturated();
  saturate_percent = 20;
  random_tap_percent = 0;
  start_all(1'b0);
  traffic_on = 1'b1;
  for (int k = 0; k < 8; k++) begin
    wait_rounds(5);
    // The block count leaps, as over a long stretch without dumps
    block = block + 1100 + pick(100);
  end
  wait_rounds(5);
  require_covered("saturated_long_span");
  require_covered("held");
endtask

// Third-order carrier loops with lengths that change between dumps
task automatic test_third_order();
  random_tap_percent = 0;
  length_change_percent = 30;
  wipe_change_percent = 0;
  for (int c = 0; c < NumChans; c++) start_channel(c, pick(128) | 8, 1'b0);
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  wait_rounds(40);
endtask

// Restarts with dumps of other generations mixed in, some right after the
// START that made them stale
task automatic test_stale();
  stale_percent = 15;
  start_all(1'b0);
  traffic_on = 1'b1;
  host_percent = 10;
  for (int k = 0; k < 40; k++) begin
    wait_rounds(1);
    for (int n = 0; n < 4; n++) begin
      int channel = pick(NumChans);
      if (command[channel] != CMD_IDLE) continue;
      if (pick(2) == 1) start_channel(channel, pick(128), 1'b0);
      else request(channel, CMD_DO_START);
    end
  end
  require_covered("stale_generation");
  require_covered("restart");
endtask

// C/N0 of wiped pilots whose prompt turns through every quadrant, so that
// the in-phase sign changes inside the windows
task automatic test_cn0_pilot();
  logic [31:0] words[NumSettings];
  random_tap_percent = 0;
  length_change_percent = 2;
  wipe_change_percent = 0;
  end_both_percent = 50;
  for (int c = 0; c < NumChans; c++) begin
    pilot_wiped[c] = 1'b1;
    set_signal(c, 2.0 ** real'($urandom_range(22, 8)), 0.0);
    signal[c].noise = signal[c].amplitude / real'($urandom_range(8, 1));
    signal[c].frequency = (real'(pick(1000)) - 500.0) * 1.0e-6;
    random_settings(words, 1'b0, pick(128) | 1);
    words[0][15:12] = 4'(pick(4));
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  wait_rounds(60);
endtask

// Data-only channels after a bit sync with 20-period bits: 1 ms and 20 ms
// dumps at 30, 40 and 50 dB-Hz, windows of 4 and 16. Every CN0 is checked
// against the model on the way, and the mean of each of the 12 groups of
// four channels must come within 1 dB of its level.
task automatic test_cn0_data();
  localparam int unsigned Groups = 12;
  localparam int unsigned SettleRounds = 40;
  localparam int unsigned SampleRounds = 1500;
  logic [31:0] words[NumSettings];
  int unsigned length[Groups];
  int unsigned window[Groups];
  int unsigned level[Groups];
  real sum_db[Groups];
  int unsigned readings[Groups];
  int unsigned limits[Groups];
  random_tap_percent = 0;
  length_change_percent = 0;
  wipe_change_percent = 0;
  for (int g = 0; g < Groups; g++) begin
    length[g] = g >= 6 ? 20 : 1;
    window[g] = (g / 3) % 2 == 1 ? 16 : 4;
    level[g] = 30 + 10 * (g % 3);
    sum_db[g] = 0.0;
    readings[g] = 0;
    limits[g] = 0;
  end

  // Before the sync, unwiped dumps of one period
  for (int c = 0; c < NumChans; c++) begin
    int g = c % Groups;
    real ratio = (10.0 ** ((real'(level[g]) - 30.0) / 10.0)) * real'(length[g]);
    set_signal(c, 2.0 ** 20, 0.0);
    signal[c].noise = signal[c].amplitude / $sqrt(2.0 * ratio);
    signal[c].pilot_share = 0.0;
    signal[c].code_error = 0.0;
    signal[c].frequency = 0.0;

    // A locked Costas loop holds the phase near 0 or half a cycle, which the
    // sign alignment of whole-bit dumps relies on
    signal[c].phase = 0.5 * real'(pick(2)) + (real'(pick(41)) - 20.0) / 1000.0;
    if (signal[c].phase < 0.0) signal[c].phase += 1.0;
    data_only[c] = 1'b1;
    data_bit[c] = 20;
    data_length[c] = 5'd1;
    data_wiped[c] = 1'b0;
    random_settings(words, 1'b0, 0);
    words[0] = ctrl_word(1'b1, 1'b0, 0, 1'b0, 1'b0, 1'b0, 1'b0, 4, 3, window[g] == 16 ? 3 : 1)
             | (32'd20 << 18);
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  wait_rounds(20 + pick(20));

  // Sync: the next dump of each channel starts a bit
  for (int c = 0; c < NumChans; c++) begin
    data_wiped[c] = 1'b1;
    data_length[c] = 5'(length[c%Groups]);
    bit_position[c] = 0;
  end
  wait_rounds(SettleRounds);

  for (int r = 0; r < SampleRounds; r++) begin
    wait_rounds(1);
    for (int c = 0; c < NumChans; c++) begin
      int g = c % Groups;
      int cn0 = int'($signed(status[c].cn0));
      if (cn0 == -32768 || cn0 == 32767) begin
        limits[g]++;
      end else begin
        sum_db[g] += real'(cn0) / 256.0 + 30.0;
        readings[g]++;
      end
    end
  end

  for (int g = 0; g < Groups; g++) begin
    real mean = readings[g] == 0 ? 0.0 : sum_db[g] / real'(readings[g]);
    int unsigned windows = 4 * (length[g] == 1 ? SampleRounds / 20 * (20 / window[g])
                                               : SampleRounds / window[g]);
    $display("INFO: cn0_data: %2d ms dumps, windows of %2d, %0d dB-Hz: mean %.2f dB-Hz over about %0d windows",
             length[g], window[g], level[g], mean, windows);
    if (limits[g] != 0) error($sformatf("cn0_data group %0d: %0d readings at a CN0 limit", g,
                                        limits[g]));
    if (mean > real'(level[g]) + 1.0 || mean < real'(level[g]) - 1.0) begin
      error($sformatf("cn0_data group %0d: mean %.2f dB-Hz, level %0d dB-Hz", g, mean, level[g]));
    end
  end
  require_covered("bit_start");
  require_covered("inside_bit");
endtask

// Bit positions under every disturbance: random CN0_BIT (0 to 31), lengths
// that need not divide it, wipe changes, coasting, stale generations and
// both components, each CN0 against the model
task automatic test_cn0_edges();
  logic [31:0] words[NumSettings];
  random_tap_percent = 5;
  length_change_percent = 3;
  wipe_change_percent = 3;
  coast_percent = 5;
  stale_percent = 2;
  end_both_percent = 70;
  for (int c = 0; c < NumChans; c++) begin
    set_signal(c, 2.0 ** real'($urandom_range(22, 10)), 0.0);
    signal[c].noise = signal[c].amplitude / real'($urandom_range(20, 1));
    data_only[c] = pick(2) == 1;
    data_bit[c] = pick(4) == 0 ? pick(32) : 20;
    data_length[c] = 5'(pick(2) == 1 ? 1 : $urandom_range(20, 1));
    random_settings(words, 1'b0, pick(128) & (pick(4) == 0 ? 7'h7F : 7'h7E));
    words[0][15:12] = 4'(pick(4));
    words[0][22:18] = 5'(data_bit[c]);
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  wait_rounds(400);
  require_covered("bit_start");
  require_covered("inside_bit");
  require_covered("held");
endtask

// C/N0 from the periods inside dumps of 2, 4, 5 and 20 periods, twelve
// channels each, data-only or pilot, at 30 to 50 dB-Hz per period, with
// prompts large enough to clamp the period shares on some channels. Dumps
// with a sign change inside, coasted and held dumps, random period powers,
// and halfway a length change, a RATES or a restart on every channel. Every
// update, CN0 and CN0_VALID against the model.
task automatic test_cn0_periods();
  int unsigned lengths[4] = '{2, 4, 5, 20};
  logic [31:0] words[NumSettings];
  random_tap_percent = 2;
  length_change_percent = 0;
  wipe_change_percent = 0;
  coast_percent = 4;
  straddle_percent = 10;
  end_both_percent = 70;

  // Gaps between a channel's dumps let a coasted block stay under the hold
  // limit
  dump_percent = 30;
  for (int c = 0; c < NumChans; c++) begin
    int unsigned length = lengths[c % 4];
    real ratio = (10.0 ** (real'($urandom_range(20, 0)) / 10.0)) * real'(length);
    set_signal(c, 2.0 ** real'($urandom_range(24, 12)), 0.0);
    signal[c].noise = signal[c].amplitude / $sqrt(2.0 * ratio);
    signal[c].frequency = 0.0;
    data_only[c] = pick(2) == 1;
    data_bit[c] = pick(2) == 1 ? 20 : 0;
    data_length[c] = 5'(length);
    pilot_length[c] = 5'(length);
    data_wiped[c] = 1'b1;
    pilot_wiped[c] = 1'b1;
    random_settings(words, 1'b0, (pick(128) & 7'h7E) | (data_only[c] ? 0 : 1));
    words[0][15:12] = 4'(pick(4));
    words[0][22:18] = 5'(data_bit[c]);
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 5;
  wait_rounds(400);

  // Clears: a new length, a RATES or a restart
  for (int c = 0; c < NumChans; c++) begin
    case (c % 3)
      0: begin
        data_length[c] = 5'(lengths[(c + 1) % 4]);
        pilot_length[c] = 5'(lengths[(c + 1) % 4]);
      end
      1: steer(c);
      default: request(c, CMD_DO_START);
    endcase
  end
  wait_rounds(400);
  foreach (lengths[k]) require_covered($sformatf("cn0_valid_l%0d", lengths[k]));
  require_covered("cn0_valid_cleared");
  require_covered("cn0_invalid_periods");
  require_covered("coasted_periods");
  require_covered("straddle");
  require_covered("held");
endtask

// Gain words and AID_RATIO with bit 17 set
task automatic test_gain_bit17();
  logic [31:0] words[NumSettings];
  random_tap_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    random_settings(words, 1'b0, pick(128) | 64);
    for (int w = 1; w <= 8; w++) words[w][17] = pick(4) != 0;
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 20;
  host_write_percent = 10;
  wait_rounds(30);
  require_covered("gain_bit17");
  require_covered("aid_ratio_bit17");
endtask

// Strong signals lock, then vanish and come back: CODE_LOCK falls
task automatic test_lock();
  logic [31:0] words[NumSettings];
  random_tap_percent = 0;
  length_change_percent = 1;
  wipe_change_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    random_settings(words, 1'b0, pick(128));
    words[0][11:8] = 4'(pick(3));
    words[0][15:12] = 4'(pick(3));
    words[10] = {16'd3000, 16'd2500};
    words[11] = 32'($signed($urandom_range(1500, 0)) - 200);
    random_start_rates(c, 1'b0);
    set_signal(c, 2.0 ** real'($urandom_range(22, 10)), 0.0);
    signal[c].noise = signal[c].amplitude / 50.0;
    signal[c].phase = real'(pick(20)) / 1000.0;
    signal[c].frequency = 0.0;
    // Thresholds at the ends of their ranges, where < and <= differ
    case (c % 8)
      0: begin
        words[11] = 32'h7FFF;
        signal[c].noise = 0.0;
      end
      1: words[11] = 32'h8000;
      2: words[10] = 32'hFFFF_FFFF;
      3: words[10] = 32'h0;
      default: ;
    endcase
    write_settings(c, words);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  for (int k = 0; k < 4; k++) begin
    wait_rounds(15);
    for (int c = 0; c < NumChans; c++) begin
      if (pick(2) == 1) signal[c].present = !signal[c].present;
    end
  end
  wait_rounds(10);
endtask

// Register map: strobes, read-only and unmapped words, pending channels
task automatic test_apb();
  logic [31:0] words[NumSettings];
  host_garbage_percent = 60;
  host_write_percent = 25;

  // Byte strobes, then read back
  for (int c = 0; c < NumChans; c += 5) begin
    for (int w = 0; w < NumSettings; w++) begin
      host_push(1'b1, chan_address(c, w), $urandom, 4'($urandom), c, 1'b1);
      host_push(1'b0, chan_address(c, w), '0, 4'h0, c, 1'b1);
    end
  end
  // Every word of the unmapped channel blocks and the global gap
  for (int c = NumChans; c < 64; c++) begin
    host_push(1'b0, chan_address(c, pick(16)), '0, 4'h0, -2, 1'b1);
    host_push(1'b1, chan_address(c, pick(16)), $urandom, 4'hF, -2, 1'b1);
  end
  for (int w = 3; w < 64; w++) begin
    host_push(1'b0, GlobalBase + 4 * w, '0, 4'h0, -1, 1'b1);
    host_push(1'b1, GlobalBase + 4 * w, $urandom, 4'hF, -1, 1'b1);
  end
  wait_host();

  // Writes to a pending channel fail and change nothing
  random_settings(words, 1'b0, pick(128));
  write_settings(7, words);
  random_start_rates(7, 1'b0);
  request(7, CMD_DO_START);
  while (!chan_pending[7]) @(negedge clk);
  for (int w = 0; w < NumSettings; w++) begin
    host_push(1'b1, chan_address(7, w), $urandom, 4'hF, 7, 1'b1);
    host_push(1'b0, chan_address(7, w), '0, 4'h0, 7, 1'b1);
  end
  wait_commands();
  count("pending_writes");

  start_all(1'b0);
  traffic_on = 1'b1;
  host_percent = 50;
  wait_rounds(30);
endtask

// Reset in mid-traffic, an access in the first cycle after it, and again
task automatic test_reset();
  host_percent = 20;
  host_write_percent = 10;
  for (int n = 0; n < 2; n++) begin
    start_all(1'b0);
    traffic_on = 1'b1;
    wait_rounds(8);
    wait_cycles(pick(RoundCycles));
    reset_cycles = 2 + pick(6);
    access_after_reset = 1'b1;
    reset_request = 1'b1;
    while (reset_request) @(negedge clk);
    wait_host();
    traffic_on = 1'b0;
    wait_rounds(1);
  end
  start_all(1'b0);
  traffic_on = 1'b1;
  wait_rounds(15);
endtask

// Component switch by SETTINGS with the same lengths and wipe state
task automatic test_component_switch();
  logic [31:0] words[NumSettings];
  end_both_percent = 100;
  length_change_percent = 0;
  wipe_change_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    data_length[c] = 5'd4;
    pilot_length[c] = 5'd4;
    data_wiped[c] = 1'b1;
    pilot_wiped[c] = 1'b1;
    start_channel(c, pick(128) & ~1, 1'b0);
  end
  wait_commands();
  traffic_on = 1'b1;
  for (int k = 0; k < 6; k++) begin
    wait_rounds(5);
    for (int c = 0; c < NumChans; c++) begin
      if (pick(2) == 1) begin
        random_settings(words, 1'b0, (pick(64) * 2) | (k % 2));
        write_settings(c, words);
        request(c, CMD_DO_SETTINGS);
        count("pilot_switch");
      end
    end
  end
  wait_rounds(5);
  require_covered("pilot_switch");
  require_covered("fll_valid");
endtask

// Code rates with the DLL gains at zero and no aiding, then one gain at a
// time, so that the code rate path shows alone
task automatic test_code_rate();
  logic [31:0] words[NumSettings];
  random_tap_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    random_settings(words, 1'b0, pick(128) & ~32'h60);
    words[6] = (c % 3 == 1) ? gain_word(1, 8) : 32'h0;
    words[7] = (c % 3 == 2) ? gain_word(1, 8) : 32'h0;
    if (c % 3 == 2) words[0][6] = 1'b1;
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    if (c == 0) start_code_rate[c] = '0;
    if (c == 3) start_code_rate[c] = 40'h7F_FFFF_FFFF;
    if (c == 6) start_code_rate[c] = 40'd1;
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  wait_rounds(10);
endtask

// Everything at once, settings anywhere in their range
task automatic test_random();
  coast_percent = 15;
  gap_percent = 10;
  random_tap_percent = 40;
  length_change_percent = 10;
  dump_percent = 90;
  start_all(1'b1);
  traffic_on = 1'b1;
  host_percent = 25;
  host_write_percent = 20;
  for (int k = 0; k < 50; k++) begin
    wait_rounds(1);
    for (int n = 0; n < 3; n++) begin
      int channel = pick(NumChans);
      if (command[channel] != CMD_IDLE) continue;
      case (pick(4))
        0: request(channel, CMD_DO_STOP);
        1: start_channel(channel, pick(128), pick(2) == 1);
        2: change_settings(channel, pick(128), pick(2) == 1);
        default: request(channel, CMD_DO_SETTINGS);
      endcase
    end
  end
endtask

// Dumps off the 8-cycle grid: some gaps of 9 to 13 cycles between dumps,
// with random settings, coasting and commands
// A RATES command with new rates near the channel's start rates
function automatic void steer(int channel);
  steer_rate[channel] = start_rate[channel] + 32'($signed($urandom_range(200_000, 0)) - 100_000);
  steer_code_rate[channel] = start_code_rate[channel] + 40'($urandom_range(2 ** 16, 0));
  steer_code_rate[channel][CodeFractionBits-1] = 1'b0;
  request(channel, CMD_DO_RATES);
endfunction

// Host RATES on running loops. Channels 5, 16 and 27 have zero gains and no
// external aiding, so after a RATES each of their updates must carry the
// commanded rates exactly. Channel 38 is steered while its loop is off and
// must start from the commanded rates once a SETTINGS turns it on.
task automatic test_rates();
  logic [31:0] words[NumSettings];
  int zero_channels[4] = '{5, 16, 27, 38};
  random_tap_percent = 0;
  start_all(1'b0);
  foreach (zero_channels[k]) begin
    int channel = zero_channels[k];
    random_settings(words, 1'b0, pick(128));
    for (int w = 1; w < 8; w++) words[w] = '0;
    words[9] = '0;
    if (k == 3) words[0][0] = 1'b0;
    write_settings(channel, words);
    request(channel, CMD_DO_SETTINGS);
    zero_gains[channel] = 1'b1;
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 10;
  for (int k = 0; k < 40; k++) begin
    wait_rounds(1);
    if (k == 2) steer(38);
    if (k == 12) begin
      random_settings(words, 1'b0, pick(128));
      for (int w = 1; w < 8; w++) words[w] = '0;
      words[9] = '0;
      write_settings(38, words);
      request(38, CMD_DO_SETTINGS);
    end
    for (int n = 0; n < 3; n++) begin
      int channel = pick(NumChans);
      if (channel == 38 || command[channel] != CMD_IDLE) continue;
      steer(channel);
    end
    if (k % 4 == 0) begin
      int channel = zero_channels[pick(3)];
      if (command[channel] == CMD_IDLE) steer(channel);
    end
  end
  wait_rounds(4);
  require_covered("rates");
  foreach (zero_channels[k]) begin
    if (steer_checks[zero_channels[k]] == 0) begin
      error($sformatf("no update of channel %0d checked after a RATES", zero_channels[k]));
    end
  end
endtask

task automatic test_jitter();
  jitter_percent = 30;
  test_random();
endtask

// Gain words with shifts of 16 to 31, which take bit 28
task automatic test_wide_shift();
  logic [31:0] words[NumSettings];
  random_tap_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    random_settings(words, 1'b0, pick(128) | 64);
    for (int w = 1; w < 8; w++)
      if (pick(2) != 0) words[w] = gain_word(pick(2 ** 17), 16 + pick(16));
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  host_percent = 20;
  host_write_percent = 10;
  wait_rounds(30);
  require_covered("wide_shift");
endtask

// A START that lands while a loop dump of its channel is in flight, at every
// offset from the dump's own cycle through the front's history read and
// write-back to the filter stage. The design drops the dump, and the
// channel's next updates and status must follow the model from the START's
// seed. Data-only channels inside 20-period bits keep a bit position, and
// the FLL keeps a history.
task automatic test_start_in_flight();
  localparam int unsigned NumOffsets = 10;
  int unsigned offsets[NumOffsets] = '{0, 1, 2, 3, 4, 5, 6, 12, 16, 40};
  logic [31:0] words[NumSettings];
  int unsigned channels[5] = '{2, 4, 6, 8, 10};

  random_tap_percent = 0;
  length_change_percent = 0;
  wipe_change_percent = 0;
  foreach (channels[n]) begin
    int c = channels[n];
    set_signal(c, 2.0 ** 18, 0.0);
    signal[c].noise = signal[c].amplitude / 8.0;
    data_only[c] = 1'b1;
    data_bit[c] = 20;
    data_length[c] = 5'd1;
    data_wiped[c] = 1'b1;
    random_settings(words, 1'b0, 0);
    words[0] = ctrl_word(1'b1, 1'b0, 0, 1'b0, 1'b1, 1'b0, 1'b0, 4, 3, 1) | (32'd20 << 18);
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  wait_rounds(12);

  for (int n = 0; n < 3 * NumOffsets; n++) begin
    int channel = channels[n%5];
    int unsigned offset = offsets[n%NumOffsets];
    planned_t plan;

    // Just after the channel's job, plan a dump of this block to be driven
    // the offset ahead of its next job, which applies the START
    while (cycle < round_base || cycle - round_base != SlotCycles * channel + 1) @(negedge clk);
    random_start_rates(channel, 1'b0);
    request(channel, CMD_DO_START);
    plan.cycle = round_base + RoundCycles + SlotCycles * channel - offset;
    plan.channel = channel;
    plan.block = block;
    plan.drain = 1'b0;
    plan.overtaken = 1'b1;
    plan.generation = generation[channel];
    plan_dump(plan);
    wait_rounds(3);
  end
  wait_rounds(8);

  foreach (offsets[k]) require_covered($sformatf("start_in_flight_%0d", offsets[k]));
  if (overtaken_ignored != 3 * NumOffsets) begin
    error($sformatf("%0d overtaken dumps, expected %0d", overtaken_ignored, 3 * NumOffsets));
  end
  require_covered("restart");
  require_covered("inside_bit");
  require_covered("fll_valid");
endtask

// Every channel locked with the widest thresholds, then a STOP or a START
// for each, so that every slot's job clears its channel. The cleared status
// must carry the first sample of the job's block as its end index, above
// the last dump's, and the restarted channels then dump on from there.
task automatic test_status_jobs();
  logic [31:0] words[NumSettings];
  int unsigned locked = 0;

  random_tap_percent = 0;
  length_change_percent = 0;
  wipe_change_percent = 0;
  for (int c = 0; c < NumChans; c++) begin
    random_settings(words, 1'b0, pick(128));
    words[10] = 32'hFFFF_FFFF;
    words[11] = 32'h0000_8000;
    write_settings(c, words);
    random_start_rates(c, 1'b0);
    request(c, CMD_DO_START);
  end
  wait_commands();
  traffic_on = 1'b1;
  wait_rounds(8);
  drain_traffic();

  for (int c = 0; c < NumChans; c++) begin
    if (status[c].code_lock && status[c].phase_lock) locked++;
    if (c % 2 == 0) begin
      request(c, CMD_DO_STOP);
    end else begin
      random_start_rates(c, 1'b0);
      request(c, CMD_DO_START);
    end
  end
  if (locked != NumChans) error($sformatf("%0d of %0d channels locked", locked, NumChans));
  wait_commands();
  wait_cycles(SettleCycles);

  for (int c = 0; c < NumChans; c++) begin
    bz_loop_status_t seen = status[c];
    longint unsigned due = clear_block[c] * SamplesPerBlock;
    if (seen.phase_lock || seen.freq_lock || seen.code_lock || seen.cn0_valid
        || seen.cn0 !== 16'h8000 || seen.end_index !== due) begin
      error($sformatf({"status_o[%0d] after its %0s: locks %b%b%b CN0 %0d valid %b end %0d, ",
                       "due end %0d"}, c, (c % 2 == 0) ? "STOP" : "START", seen.phase_lock,
                      seen.freq_lock, seen.code_lock, $signed(seen.cn0), seen.cn0_valid,
                      seen.end_index, due));
    end else begin
      count("status_cleared");
    end
  end

  traffic_on = 1'b1;
  host_percent = 10;
  wait_rounds(6);
  require_covered("restart");
  require_covered("stop");
endtask

task automatic run_test(string name);
  case (name)
    "basic": test_basic();
    "traffic48": test_traffic48();
    "modes": test_modes();
    "settings": test_settings();
    "restart": test_restart();
    "held": test_held();
    "lock": test_lock();
    "apb": test_apb();
    "reset": test_reset();
    "component_switch": test_component_switch();
    "random": test_random();
    "code_rate": test_code_rate();
    "jitter": test_jitter();
    "saturated": test_saturated();
    "third_order": test_third_order();
    "stale": test_stale();
    "cn0_pilot": test_cn0_pilot();
    "cn0_data": test_cn0_data();
    "cn0_edges": test_cn0_edges();
    "cn0_periods": test_cn0_periods();
    "gain_bit17": test_gain_bit17();
    "rates": test_rates();
    "wide_shift": test_wide_shift();
    "start_in_flight": test_start_in_flight();
    "status_jobs": test_status_jobs();
    default: error($sformatf("unknown test %s", name));
  endcase
endtask
