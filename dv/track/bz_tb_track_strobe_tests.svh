// Code RAM and pattern writes with byte strobes, seen through the correlations

// A windowed write with byte strobes, given to the model with the same strobes
task automatic host_write_strobed(logic [31:0] addr, logic [31:0] data, logic [3:0] strb);
  logic [31:0] unused;
  logic        slverr;
  int          channel;
  int          word;
  int          model_error;

  u_apb.access(1'b1, addr, data, strb, unused, slverr);
  if (addr >= PatternBase && addr < PatternBase + 'h20 * NumChannels) begin
    channel = int'((addr - PatternBase) / 'h20);
    word = int'(((addr - PatternBase) % 'h20) / 4);
    model_error = bz_tm_write_pattern(model, channel, word, data, int'(strb));
  end else begin
    channel = int'((addr - CodeBase) / 'h400);
    word = int'(((addr - CodeBase) % 'h400) / 4);
    model_error = bz_tm_write_code(model, channel, word, data, int'(strb));
  end
  if (model_error != int'(slverr))
    fail($sformatf("write 0x%05h = 0x%08h strobes %04b: PSLVERR %0d, model gives %0d", addr, data,
                   strb, slverr, model_error));
  if (slverr)
    fail($sformatf("write 0x%05h = 0x%08h strobes %04b ended with PSLVERR", addr, data, strb));
endtask

// The complement as a full word, then the bytes of `strb` and the others in
// two partial writes whose disabled bytes carry the complement. Only a RAM
// that writes exactly the enabled bytes ends up holding `value`.
task automatic write_word_strobed(logic [31:0] addr, logic [31:0] value, logic [3:0] strb);
  logic [31:0] mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  host_write_strobed(addr, ~value, 4'hF);
  host_write_strobed(addr, (value & mask) | (~value & ~mask), strb);
  host_write_strobed(addr, (value & ~mask) | (~value & mask), ~strb);
endtask

task automatic load_code_ram_strobed(int channel);
  chan_cfg_t cfg = chan_cfg[channel];
  bit image[Cfg.code_ram_chips];
  bit touched[Cfg.code_ram_chips / 32];
  int written = 0;

  for (int component = 0; component < 2; component++) begin
    int base = (component == 0) ? cfg.data_base : cfg.pilot_base;
    bit lfsr = (component == 0) ? cfg.data_lfsr : cfg.pilot_lfsr;
    if (lfsr) continue;
    for (int m = 0; m < cfg.code_length; m++) begin
      int address = (base + m) % Cfg.code_ram_chips;
      image[address] = bz_sg_code_chip(siggen, cfg.sat, component, m) != 0;
      touched[address/32] = 1'b1;
    end
  end

  for (int word = 0; word < Cfg.code_ram_chips / 32; word++) begin
    logic [31:0] value;
    if (!touched[word]) continue;
    for (int j = 0; j < 32; j++) value[j] = image[32*word+j];
    write_word_strobed(CodeBase + 32'('h400 * channel + 4 * word), value, 4'(written));
    written++;
  end
  if (written < 16) fail($sformatf("ch%0d: only %0d code RAM words written", channel, written));
endtask

task automatic load_patterns_strobed(int channel);
  for (int word = 0; word < 8; word++) begin
    logic [31:0] value = (word < 4) ? chan_cfg[channel].data_pattern[32*word+:32] :
                                      chan_cfg[channel].pilot_pattern[32*(word-4)+:32];
    write_word_strobed(PatternBase + 32'('h20 * channel + 4 * word), value, 4'(2 * word + 1));
  end
endtask

// Two E1-like channels loaded through byte strobes, tracked against the model
task automatic test_window_strobes();
  int     channels[$] = '{9, 30};
  longint target;

  setup_channel(9, KindE1);
  setup_channel(30, KindE1);
  boot();
  foreach (channels[k]) begin
    load_code_ram_strobed(channels[k]);
    load_patterns_strobed(channels[k]);
    load_shadows(channels[k]);
    command_ahead(channels[k], CMD_START, 4, 0, target);
  end
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(60);
  foreach (channels[k]) sync_channel(channels[k]);
  foreach (channels[k]) wait_settled(channels[k]);
  wait_rounds(200);
  check_statuses(channels, "window_strobes");
  finish_checks(20, 6);
endtask

// Pattern writes back to back across a STOP, on one channel of each slice.
// A write whose access the window takes before F + 81 + 8 (c / 12), F being
// the first cycle in which ACTIVE reads 0, must end with PSLVERR, and every
// later one must be written. F is the cycle before the channel's job with
// the stop flag, and the window takes an access in its first PENABLE cycle.
// Each channel starts its writes at another offset, so the boundary meets
// the writes in different phases.
longint pattern_take_cycle = -1;
bit     pattern_access_q = 1'b0;
longint stop_job_cycle[NumChannels];
longint last_job_block[NumChannels];

always @(posedge core_clk) begin
  if (apb_req.psel && apb_req.penable && !pattern_access_q) pattern_take_cycle = cycle;
  pattern_access_q <= apb_req.psel && apb_req.penable;
  for (int s = 0; s < NumSlices; s++) begin
    if (job_valid[s] && int'(job[s].channel) < NumChannels) begin
      last_job_block[int'(job[s].channel)] = longint'(job[s].block);
      if (job[s].stop) stop_job_cycle[int'(job[s].channel)] = cycle;
    end
  end
end

task automatic test_pattern_stop();
  int channels[$] = '{8, 21, 33, 45};
  int boundary_refused = 0;
  int boundary_taken = 0;

  foreach (channels[k]) setup_channel(channels[k], KindE5a);
  foreach (channels[k]) last_job_block[channels[k]] = -1;
  boot();
  start_channels(channels);
  wait_rounds(40);

  foreach (channels[k]) begin
    int channel = channels[k];
    longint now;
    longint target;
    longint take_from;
    int refused = 0;
    int taken = 0;
    int near_refused = 0;
    int near_taken = 0;
    int word = 0;
    int held_words[$];
    logic [31:0] held_values[$];

    require(dumps_per_channel[channel] > 0, $sformatf("ch%0d: a dump before the STOP", channel));
    read_round_block(now);
    target = now + 3;
    stop_job_cycle[channel] = -1;
    issue_command(channel, CMD_STOP, target);
    while (last_job_block[channel] < target - 1) @(posedge core_clk);
    repeat (200 + 3 * k) @(posedge core_clk);

    take_from = -1;
    while (take_from < 0 || pattern_take_cycle < take_from + 40) begin
      logic [31:0] value = $urandom;
      logic slverr;
      bit expect_refused;
      u_apb.write(PatternBase + 32'('h20 * channel + 4 * word), value, slverr);
      if (stop_job_cycle[channel] >= 0)
        take_from = stop_job_cycle[channel] - 1 + 81 + 8 * (channel / SlotsPerRound);
      expect_refused = take_from < 0 || pattern_take_cycle < take_from;
      if (slverr !== expect_refused)
        fail($sformatf("ch%0d pattern write taken at cycle %0d: PSLVERR %0d, expected %0d (writes taken from %0d)",
                       channel, pattern_take_cycle, slverr, expect_refused, take_from));
      if (slverr) refused++;
      else taken++;
      if (take_from >= 0 && slverr && pattern_take_cycle >= take_from - 6) near_refused++;
      if (take_from >= 0 && !slverr && pattern_take_cycle < take_from + 6) near_taken++;
      if (take_from >= 0 && slverr && pattern_take_cycle == take_from - 1) boundary_refused++;
      if (take_from >= 0 && !slverr && pattern_take_cycle == take_from) boundary_taken++;
      if (!slverr) begin
        held_words.push_back(word);
        held_values.push_back(value);
      end
      word = (word + 1) % 8;
      if (refused + taken > 2000) begin
        fail($sformatf("ch%0d: no STOP job seen", channel));
        break;
      end
    end
    require(near_refused > 0, $sformatf("ch%0d: a refused write just before writes are taken", channel));
    require(near_taken > 0, $sformatf("ch%0d: a write taken just after writes are taken again", channel));
    $display("INFO: ch%0d pattern writes %0d refused, %0d taken, taken from cycle %0d", channel,
             refused, taken, take_from);

    // The model's own STOP comes with the round of the target block
    wait_fed(target);
    foreach (held_words[n]) begin
      if (bz_tm_write_pattern(model, channel, held_words[n], held_values[n], 'hF) != 0)
        fail($sformatf("ch%0d: the model refuses a pattern write after the STOP", channel));
      sync_pattern(channel, held_words[n], held_values[n]);
    end
  end

  require(boundary_refused > 0, "a write refused in the cycle before writes are taken");
  require(boundary_taken > 0, "a write taken in the first cycle that takes writes");
  wait_rounds(10);
  check_statuses(channels, "pattern_stop");
  finish_checks(channels.size(), 0);
endtask
