// Host accesses of the tracking bench

// Writes reach the model as the DUT takes them, and both must agree on PSLVERR
task automatic host_write(logic [31:0] addr, logic [31:0] data, output logic slverr);
  int channel;
  int word;
  int model_error;
  bit windowed = 1'b1;

  u_apb.write(addr, data, slverr);

  if (addr >= ChannelBase && addr < ChannelBase + 'h80 * NumChannels) begin
    channel = int'((addr - ChannelBase) / 'h80);
    word = int'(((addr - ChannelBase) % 'h80) / 4);
    model_error = bz_tm_write_reg(model, channel, word, data, 'hF);
    if (quiet_model != null && quiet_channel[channel])
      void'(bz_tm_write_reg(quiet_model, channel, word, data, 'hF));
    if (!slverr && word < ChannelWords) begin
      if (word == WordCommand) note_command(channel, data);
      else shadow[channel][word] = data;
    end
  end else if (addr >= PatternBase && addr < PatternBase + 'h20 * NumChannels) begin
    channel = int'((addr - PatternBase) / 'h20);
    word = int'(((addr - PatternBase) % 'h20) / 4);
    model_error = bz_tm_write_pattern(model, channel, word, data, 'hF);
    if (!slverr) sync_pattern(channel, word, data);
    if (quiet_model != null && quiet_channel[channel])
      void'(bz_tm_write_pattern(quiet_model, channel, word, data, 'hF));
  end else if (addr >= CodeBase && addr < CodeBase + 'h400 * NumChannels) begin
    channel = int'((addr - CodeBase) / 'h400);
    word = int'(((addr - CodeBase) % 'h400) / 4);
    model_error = bz_tm_write_code(model, channel, word, data, 'hF);
    if (quiet_model != null && quiet_channel[channel])
      void'(bz_tm_write_code(quiet_model, channel, word, data, 'hF));
  end else begin
    windowed = 1'b0;
  end

  if (windowed && model_error != int'(slverr))
    fail($sformatf("write 0x%05h = 0x%08h: PSLVERR %0d, model gives %0d", addr, data, slverr,
                   model_error));
endtask

task automatic host_read(logic [31:0] addr, output logic [31:0] data, output logic slverr);
  u_apb.read(addr, data, slverr);
endtask

function automatic void note_command(int channel, logic [31:0] data);
  if (pending[channel].valid) begin
    rejected_count++;
    return;
  end
  if (data[2:0] == CMD_NONE || data[2:0] > CMD_SYNC) return;
  pending[channel].valid = 1'b1;
  pending[channel].opcode = int'(data[2:0]);
  pending[channel].target = shadow[channel][WordTarget];
  pending[channel].offset = int'(data[13:8]);
  pending[channel].regs = shadow[channel];
  pending[channel].written = cycle;
endfunction

task automatic expect_write(logic [31:0] addr, logic [31:0] data, logic expected_error,
                            string what);
  logic slverr;
  host_write(addr, data, slverr);
  if (slverr !== expected_error)
    fail($sformatf("%s: write 0x%05h = 0x%08h ended with PSLVERR %0d, expected %0d", what, addr,
                   data, slverr, expected_error));
endtask

task automatic expect_read(logic [31:0] addr, logic [31:0] expected, logic expected_error,
                           string what);
  logic [31:0] data;
  logic slverr;
  host_read(addr, data, slverr);
  if (slverr !== expected_error || data !== expected)
    fail($sformatf("%s: read 0x%05h gave 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d", what,
                   addr, data, slverr, expected, expected_error));
endtask

function automatic logic [31:0] channel_addr(int channel, int word);
  return ChannelBase + 32'('h80 * channel + 4 * word);
endfunction

task automatic read_round_block(output longint block);
  logic [31:0] low;
  logic [31:0] high;
  logic slverr;
  host_read(RegRoundBlockLo, low, slverr);
  if (slverr) fail("ROUND_BLOCK_LO read ended with PSLVERR");
  host_read(RegRoundBlockHi, high, slverr);
  if (slverr) fail("ROUND_BLOCK_HI read ended with PSLVERR");
  block = longint'({high, low});
endtask

task automatic wait_rounds(int count);
  longint goal = rounds_seen + count;
  while (rounds_seen < goal) @(posedge core_clk);
endtask

// Wait until the model has run the round of `block`
task automatic wait_fed(longint block);
  while (fed_block < block) @(posedge core_clk);
endtask

task automatic issue_command(int channel, bz_cmd_op_e opcode, longint target, int offset = 0);
  logic slverr;
  host_write(channel_addr(channel, WordTarget), target[31:0], slverr);
  if (slverr) fail($sformatf("ch%0d TARGET_BLOCK write ended with PSLVERR", channel));
  host_write(channel_addr(channel, WordCommand), {18'd0, 6'(offset), 5'd0, opcode}, slverr);
  if (slverr) fail($sformatf("ch%0d COMMAND write ended with PSLVERR", channel));
endtask

// Command `margin` blocks after the last round started
task automatic command_ahead(int channel, bz_cmd_op_e opcode, int margin, int offset = 0,
                             output longint target);
  longint block;
  read_round_block(block);
  target = block + margin;
  issue_command(channel, opcode, target, offset);
endtask

task automatic wait_applied(int channel, longint target);
  wait_fed(target);
  if (pending[channel].valid)
    fail($sformatf("ch%0d: command for block %0d still pending after its round", channel, target));
endtask

task automatic write_channel_word(int channel, int word, logic [31:0] value);
  logic slverr;
  host_write(channel_addr(channel, word), value, slverr);
  if (slverr)
    fail($sformatf("ch%0d word %0d write ended with PSLVERR", channel, word));
endtask

// Code RAM image of the channel's RAM components, written word by word
task automatic load_code_ram(int channel);
  chan_cfg_t cfg = chan_cfg[channel];
  bit image[Cfg.code_ram_chips];
  bit touched[Cfg.code_ram_chips / 32];
  logic slverr;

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
    host_write(CodeBase + 32'('h400 * channel + 4 * word), value, slverr);
    if (slverr) fail($sformatf("ch%0d code RAM word %0d write ended with PSLVERR", channel, word));
  end
endtask

task automatic load_patterns(int channel);
  logic slverr;
  for (int word = 0; word < 8; word++) begin
    logic [31:0] value = (word < 4) ? chan_cfg[channel].data_pattern[32*word+:32] :
                                      chan_cfg[channel].pilot_pattern[32*(word-4)+:32];
    host_write(PatternBase + 32'('h20 * channel + 4 * word), value, slverr);
    if (slverr) fail($sformatf("ch%0d pattern word %0d write ended with PSLVERR", channel, word));
  end
endtask

task automatic load_shadows(int channel);
  logic [31:0] words[ChannelWords];
  cfg_words(chan_cfg[channel], words);
  for (int word = 0; word < ChannelWords; word++) begin
    if (word == WordTarget || word == WordCommand || word == WordStatus) continue;
    write_channel_word(channel, word, words[word]);
  end
endtask

// Program everything a START loads, then the START itself
task automatic start_channel(int channel, int margin, output longint target);
  load_code_ram(channel);
  load_patterns(channel);
  load_shadows(channel);
  command_ahead(channel, CMD_START, margin, 0, target);
endtask

// Change the rates in the shadows and command them from sample `offset`
task automatic rates_at(int channel, logic signed [31:0] carrier_rate, logic [39:0] code_rate,
                        longint target, int offset);
  chan_cfg[channel].carrier_rate = carrier_rate;
  chan_cfg[channel].code_rate = code_rate;
  write_channel_word(channel, WordCarrierRate, carrier_rate);
  write_channel_word(channel, WordCodeRateLo, code_rate[31:0]);
  write_channel_word(channel, WordCodeRateHi, {24'd0, code_rate[39:32]});
  issue_command(channel, CMD_RATES, target, offset);
endtask

// Channel STATUS as the DUT and the model give it, once the rounds have settled
task automatic check_status(int channel, string what);
  logic [31:0] data;
  logic slverr;
  int model_error;
  logic [31:0] expected;
  host_read(channel_addr(channel, WordStatus), data, slverr);
  expected = bz_tm_read_reg(model, channel, WordStatus, model_error);
  if (sync_model != null) begin
    expected[12] = bz_sm_status(sync_model, channel, SmStState) == SmSynced;
    expected[13] = 1'(bz_sm_status(sync_model, channel, SmStLost));
  end
  if (slverr !== 1'(model_error) || data !== expected)
    fail($sformatf("%s: ch%0d STATUS 0x%08h PSLVERR %0d, model gives 0x%08h PSLVERR %0d", what,
                   channel, data, slverr, expected, model_error));
endtask

function automatic logic [31:0] status_word(bit active, bit is_pending, int last_result,
                                            int generation);
  return {20'd0, 4'(generation), 1'b0, 3'(last_result), 2'd0, is_pending, active};
endfunction

// Wait for the core to pass internal index `index`
task automatic wait_beat(longint index);
  do @(posedge core_clk); while (!(beat_valid && longint'(beat.index) >= index));
endtask

// Hold the core clock for `edges` sample clocks, so the FIFO fills and drops
task automatic overflow_fifo(int edges);
  core_hold = 1'b1;
  repeat (edges) @(posedge sample_clk);
  core_hold = 1'b0;
  @(posedge core_clk);
endtask

// Reset and start the sample stream
task automatic boot();
  logic [31:0] data;
  logic slverr;
  core_rst_n = 1'b0;
  sample_rst_n = 1'b0;
  repeat (20) @(posedge core_clk);
  core_rst_n = 1'b1;
  sample_rst_n = 1'b1;
  repeat (10) @(posedge core_clk);
  do begin
    host_read(RegStatus, data, slverr);
  end while (!data[0]);
  sample_run = 1'b1;
  wait_rounds(3);
endtask

// Stop the samples, let the core go idle and check the records and counters
task automatic finish_test();
  logic [31:0] data;
  logic slverr;
  longint idle_since;

  sample_run = 1'b0;
  idle_since = cycle;
  while (cycle - idle_since < 3000) begin
    @(posedge core_clk);
    if (dump_valid || psum_valid[0] || job_valid[0]) idle_since = cycle;
  end
  check_drained();

  host_read(RegRoundCyclesMax, data, slverr);
  $display("worst round: block %0d, %0d cycles from the first job to the last record, ROUND_CYCLES_MAX %0d",
           worst_round_block, max_round_cycles, data);
  if (slverr) fail("ROUND_CYCLES_MAX read ended with PSLVERR");
  if (data > 420) fail($sformatf("ROUND_CYCLES_MAX %0d above 420", data));
  if (rounds_seen > 0 && longint'(data) < max_round_cycles)
    fail($sformatf("ROUND_CYCLES_MAX %0d below the %0d cycles seen from a first job", data,
                   max_round_cycles));
  host_read(RegRounds, data, slverr);
  if (longint'(data) != rounds_seen)
    fail($sformatf("ROUNDS %0d, %0d rounds seen", data, rounds_seen));
  host_read(RegCoastRounds, data, slverr);
  if (longint'(data) < coast_rounds_seen || longint'(data) > rounds_seen)
    fail($sformatf("COAST_ROUNDS %0d, %0d coasted rounds seen of %0d", data, coast_rounds_seen,
                   rounds_seen));
  if (u_apb.errors != 0) fail($sformatf("%0d APB timing errors", u_apb.errors));

  $display("rounds %0d (%0d coasted), psums %0d, latches %0d, dumps %0d, quiet dumps %0d",
           rounds_seen, coast_rounds_seen, psums_matched, latches_matched, dumps_matched,
           quiet_matched);
  $display("rate sums checked at %0d jobs, %0d latches, %0d dumps; %0d code window checks, %0d failed",
           sum_job_checks, sum_latch_checks, sum_dump_checks, window_checks, window_failures);
  if (errors != 0) $fatal(1, "%0d errors in test %s", errors, test_name);
  $display("TEST PASSED track %s seed=%0d", test_name, seed);
  $finish;
endtask
