// Channel settings, host mirror and the NCO tracker of the tracking bench

typedef struct {
  int                 code_length;
  bit                 data_lfsr;
  bit                 pilot_lfsr;
  int                 data_base;
  int                 pilot_base;
  logic        [31:0] data_taps;
  logic        [31:0] data_init;
  logic        [31:0] pilot_taps;
  logic        [31:0] pilot_init;
  logic        [15:0] stages;
  logic        [31:0] data_sub;
  logic        [31:0] pilot_sub;
  int                 data_el;
  int                 pilot_el;
  int                 pilot_wide;
  logic signed [31:0] carrier_rate;
  logic        [39:0] code_rate;
  logic        [31:0] carrier_phase;
  int                 code_chip;
  logic        [31:0] code_fraction;
  int                 data_length;
  int                 pilot_length;
  int                 data_sec_length;
  int                 pilot_sec_length;
  int                 pilot_index;
  int                 pilot_polarity;
  int                 data_index;
  int                 data_polarity;
  logic       [127:0] data_pattern;
  logic       [127:0] pilot_pattern;
  int                 sat;
} chan_cfg_t;

chan_cfg_t chan_cfg[NumChannels];

// Host mirror of the channel registers, as accepted by the DUT
logic [31:0] shadow[NumChannels][ChannelWords];

// A command the bench expects the scheduler to hold
typedef struct {
  bit          valid;
  int          opcode;
  logic [31:0] target;
  int          offset;
  logic [31:0] regs[ChannelWords];
  longint      written;
} command_t;

command_t pending[NumChannels];
bit       bench_active[NumChannels];
int       applied_count[NumChannels][8];
int       rejected_count = 0;
int       refused_count[NumChannels];

// NCO state in whole units: carrier = {cycles, phase}, code = chip * 2^40 + fraction
typedef struct {
  logic        [63:0] carrier;
  logic signed [31:0] rate;
  longint unsigned    code;
  logic        [39:0] code_rate;
  logic        [31:0] period;
  int                 code_length;
} nco_state_t;

// Start state of one block and the rate change inside it
typedef struct {
  longint             block;
  nco_state_t         start;
  bit                 change;
  int                 change_offset;
  logic signed [31:0] new_rate;
  logic        [39:0] new_code_rate;
} block_plan_t;

typedef struct {
  bit          active;
  bit          has_previous;
  block_plan_t current;
  block_plan_t previous;
} nco_tracker_t;

nco_tracker_t tracker[NumChannels];

function automatic nco_state_t nco_advance(nco_state_t state, int count);
  longint unsigned period_units;
  nco_state_t next = state;
  if (count <= 0) return state;
  period_units = longint'(state.code_length) << 40;
  next.carrier = state.carrier + 64'(longint'(state.rate) * longint'(count));
  next.code = state.code + longint'(state.code_rate) * longint'(count);
  while (next.code >= period_units) begin
    next.code -= period_units;
    next.period++;
  end
  return next;
endfunction

// State used by sample `offset` of the plan's block (0 to 64)
function automatic nco_state_t plan_state_at(block_plan_t plan, int offset);
  nco_state_t state;
  int first;
  first = (plan.change && plan.change_offset < offset) ? plan.change_offset : offset;
  state = nco_advance(plan.start, first);
  if (plan.change && plan.change_offset < offset) begin
    state.rate = plan.new_rate;
    state.code_rate = plan.new_code_rate;
    state = nco_advance(state, offset - first);
  end else if (plan.change && plan.change_offset == offset) begin
    state.rate = plan.new_rate;
    state.code_rate = plan.new_code_rate;
  end
  return state;
endfunction

// State used by internal sample `index`, from the current or previous block
function automatic bit tracker_state_at(int channel, longint index, output nco_state_t state);
  nco_tracker_t track = tracker[channel];
  longint block = index / BlockSamples;
  int offset = int'(index % BlockSamples);
  if (block == track.current.block) begin
    state = plan_state_at(track.current, offset);
    return 1'b1;
  end
  if (track.has_previous && block == track.previous.block) begin
    state = plan_state_at(track.previous, offset);
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic bz_nco_t nco_pack(nco_state_t state);
  bz_nco_t nco;
  nco.phase = state.carrier[31:0];
  nco.rate = state.rate;
  nco.cycles = state.carrier[63:32];
  nco.chip = CodeChipBits'(state.code >> 40);
  nco.fraction = state.code[39:0];
  nco.code_rate = state.code_rate;
  nco.period = state.period;
  return nco;
endfunction

// Shadow words of a channel configuration
function automatic void cfg_words(chan_cfg_t cfg, output logic [31:0] words[ChannelWords]);
  foreach (words[w]) words[w] = '0;
  words[WordCode] = {14'd0, cfg.pilot_lfsr, cfg.data_lfsr, 2'd0, 14'(cfg.code_length)};
  words[WordRamBase] = {3'd0, 13'(cfg.pilot_base), 3'd0, 13'(cfg.data_base)};
  words[WordDataTaps] = cfg.data_taps;
  words[WordDataInit] = cfg.data_init;
  words[WordPilotTaps] = cfg.pilot_taps;
  words[WordPilotInit] = cfg.pilot_init;
  words[WordStages] = {16'd0, cfg.stages};
  words[WordDataSub] = cfg.data_sub;
  words[WordPilotSub] = cfg.pilot_sub;
  words[WordSpacing] = {9'd0, 7'(cfg.pilot_wide), 1'b0, 7'(cfg.pilot_el), 1'b0, 7'(cfg.data_el)};
  words[WordCarrierRate] = cfg.carrier_rate;
  words[WordCodeRateLo] = cfg.code_rate[31:0];
  words[WordCodeRateHi] = {24'd0, cfg.code_rate[39:32]};
  words[WordCarrierPhase] = cfg.carrier_phase;
  words[WordCodeChip] = 32'(cfg.code_chip);
  words[WordCodeFraction] = cfg.code_fraction;
  words[WordIntegration] = {
    8'(cfg.pilot_sec_length), 8'(cfg.data_sec_length), 3'd0, 5'(cfg.pilot_length), 3'd0,
    5'(cfg.data_length)
  };
  words[WordSync] = {
    7'd0, 1'(cfg.data_polarity), 1'b0, 7'(cfg.data_index), 7'd0, 1'(cfg.pilot_polarity), 1'b0,
    7'(cfg.pilot_index)
  };
  words[WordDataState] = cfg.data_lfsr ?
      bz_sg_lfsr_state(cfg.data_taps, cfg.data_init, 32'(cfg.stages[7:0]), cfg.code_chip,
                       cfg.code_length) : 32'd0;
  words[WordPilotState] = cfg.pilot_lfsr ?
      bz_sg_lfsr_state(cfg.pilot_taps, cfg.pilot_init, 32'(cfg.stages[15:8]), cfg.code_chip,
                       cfg.code_length) : 32'd0;
endfunction

// Start state from the registers a START loads, with the cycle and period
// counts at 0
function automatic nco_state_t start_state(logic [31:0] regs[ChannelWords]);
  nco_state_t state;
  state.code_length = int'(regs[WordCode][13:0]);
  state.carrier = {32'd0, regs[WordCarrierPhase]};
  state.rate = regs[WordCarrierRate];
  state.code = (longint'(regs[WordCodeChip][13:0]) << 40) |
               (longint'(regs[WordCodeFraction]) << 8);
  state.code_rate = {regs[WordCodeRateHi][7:0], regs[WordCodeRateLo]};
  state.period = '0;
  return state;
endfunction

// Replica state as the start values plus the sum of the rates over every
// sample since the START. This runs beside the block tracker and shares
// nothing with it but the command bookkeeping.
typedef struct {
  bit                 active;
  longint             start_index;
  logic        [63:0] carrier;
  logic        [95:0] code;
  int                 code_length;
  logic signed [31:0] rate;
  logic        [39:0] code_rate;
} rate_sum_t;

rate_sum_t          rate_sum         [NumChannels];
longint             rate_change_index[NumChannels][$];
logic signed [31:0] rate_change_rate [NumChannels][$];
logic        [39:0] rate_change_code [NumChannels][$];
longint             sum_job_checks = 0;
longint             sum_latch_checks = 0;
longint             sum_dump_checks = 0;

function automatic void sum_start(int channel, longint block, logic [31:0] regs[ChannelWords]);
  rate_sum[channel].active = 1'b1;
  rate_sum[channel].start_index = block * BlockSamples;
  rate_sum[channel].carrier = {32'd0, regs[WordCarrierPhase]};
  rate_sum[channel].code = (96'(regs[WordCodeChip][13:0]) << 40) | (96'(regs[WordCodeFraction]) << 8);
  rate_sum[channel].code_length = int'(regs[WordCode][13:0]);
  rate_sum[channel].rate = regs[WordCarrierRate];
  rate_sum[channel].code_rate = {regs[WordCodeRateHi][7:0], regs[WordCodeRateLo]};
  rate_change_index[channel].delete();
  rate_change_rate[channel].delete();
  rate_change_code[channel].delete();
endfunction

function automatic void sum_change(int channel, longint index, logic signed [31:0] rate,
                                   logic [39:0] code_rate);
  rate_change_index[channel].push_back(index);
  rate_change_rate[channel].push_back(rate);
  rate_change_code[channel].push_back(code_rate);
endfunction

// State used by sample `index`. The rate fields take a change at `index`
// itself only when new_rates is set (a capture does, a job context does not).
function automatic bz_nco_t sum_state(int channel, longint index, bit new_rates);
  rate_sum_t          sum = rate_sum[channel];
  logic        [63:0] carrier = sum.carrier;
  logic        [95:0] code = sum.code;
  logic signed [31:0] rate = sum.rate;
  logic        [39:0] code_rate = sum.code_rate;
  longint             at = sum.start_index;
  logic        [95:0] chips;
  bz_nco_t            nco;

  for (int k = 0; k < rate_change_index[channel].size(); k++) begin
    longint change = rate_change_index[channel][k];
    if (change > index || (change == index && !new_rates)) break;
    carrier += 64'(longint'(rate) * (change - at));
    code += 96'(code_rate) * 96'(change - at);
    at = change;
    rate = rate_change_rate[channel][k];
    code_rate = rate_change_code[channel][k];
  end
  carrier += 64'(longint'(rate) * (index - at));
  code += 96'(code_rate) * 96'(index - at);

  chips = code >> 40;
  nco.phase = carrier[31:0];
  nco.cycles = carrier[63:32];
  nco.rate = rate;
  nco.code_rate = code_rate;
  nco.fraction = code[39:0];
  nco.chip = CodeChipBits'(chips % 96'(sum.code_length));
  nco.period = 32'(chips / 96'(sum.code_length));
  return nco;
endfunction

// First block at or after `from` whose samples hold a code epoch, with its
// offset, when the rates stay as they are
function automatic void predict_epoch(int channel, longint from, output longint block,
                                      output int offset);
  nco_state_t state;
  nco_state_t next;
  longint b;
  state = plan_state_at(tracker[channel].current, BlockSamples);
  b = tracker[channel].current.block + 1;
  while (b < from) begin
    state = nco_advance(state, BlockSamples);
    b++;
  end
  forever begin
    for (int k = 0; k < BlockSamples; k++) begin
      next = nco_advance(state, 1);
      if (next.period != state.period) begin
        block = (k == BlockSamples - 1) ? b + 1 : b;
        offset = (k + 1) % BlockSamples;
        return;
      end
      state = next;
    end
    b++;
  end
endfunction
