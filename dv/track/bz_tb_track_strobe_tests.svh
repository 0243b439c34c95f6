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
