// Reference model of the tracking core: replica, correlation, integration
#include "bz_track_model.h"

#include <stdlib.h>
#include <string.h>

#define BLOCK_SAMPLES 64
#define MAX_CODE_LENGTH 16384
#define FRACTION_MASK ((1ull << 40) - 1)
#define CHIP_MASK 0x3FFF
#define NUM_REGS 32
#define NUM_PATTERN_WORDS 8
#define NUM_COMPONENTS 2
#define MAX_RATE_CHANGES 2

// Defined bits of each register word, reserved bits read as 0
static const uint32_t reg_mask[REG_LAST + 1] = {
    0x00033FFFu, 0x1FFF1FFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x007F7F7Fu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0x000000FFu, 0xFFFFFFFFu, 0x00003FFFu,
    0xFFFFFFFFu, 0xFFFF1F1Fu, 0x017F017Fu, 0xFFFFFFFFu, 0x00003F07u,
    0x00000000u, 0xFFFFFFFFu, 0xFFFFFFFFu};

static const int carrier_cos[8] = {3, 1, -1, -3, -3, -1, 1, 3};
static const int carrier_sin[8] = {1, 3, 3, 1, -1, -3, -3, -1};

static const uint32_t noise_seed[4] = {0x1B2C3D4Eu, 0x2C3D4E5Fu, 0x3D4E5F60u,
                                       0x4E5F6071u};

typedef struct {
  uint32_t phase;
  int32_t rate;
  uint32_t cycles;
  int chip;
  uint64_t fraction;
  uint64_t code_rate;
  uint32_t period;
} nco_t;

typedef struct {
  int offset;
  int32_t rate;
  uint64_t code_rate;
} rate_change_t;

typedef struct {
  int length;
  int secondary_length;
} integ_lengths_t;

// One component's integration. Component 0 (data) also carries the noise tap.
typedef struct {
  integ_lengths_t lengths;
  integ_lengths_t pending_lengths;
  int pending;
  uint64_t pending_from;

  int index;
  int polarity;
  int periods;
  int wiped;
  int chip;
  int coasted;
  uint64_t coasted_block;
  int coasted_block_valid;

  uint32_t acc[BZ_TM_NUM_TAPS][2];
  uint32_t period_sum[BZ_TM_NUM_TAPS][2];

  // Rounded prompt of each period and the sum of their squares
  int64_t narrow[2];
  uint64_t wide;
} integ_t;

typedef struct {
  uint64_t block;
  int active, generation, start, stop, coasted, settings, sync;
  int code_epoch, code_epoch_offset;
  uint32_t period;
  int sums[2][BZ_TM_NUM_TAPS][2];
} psum_t;

typedef struct {
  int valid;
  nco_t nco;
} latch_t;

typedef struct {
  uint64_t field[BZ_TM_DUMP_PILOT_WB + 1];
  uint32_t sums[BZ_TM_NUM_TAPS][2];
} dump_t;

typedef struct {
  uint32_t reg[NUM_REGS];
  uint32_t pattern[NUM_PATTERN_WORDS];
  uint32_t *code_ram;

  // Status and the pending command
  int active;
  int generation;
  int pending;
  int last_result;
  int command_op;
  int command_offset;
  uint32_t command_target;

  // Replica context, loaded by START
  nco_t nco;
  int code_length;
  int use_lfsr[NUM_COMPONENTS];
  int base[NUM_COMPONENTS];
  uint32_t subcarrier[NUM_COMPONENTS];
  uint8_t code[NUM_COMPONENTS][MAX_CODE_LENGTH + 4];
  int spacing_data_el, spacing_pilot_el, spacing_pilot_wide;
  uint32_t last_period;

  // Loop update waiting for its block
  int update_valid;
  int update_generation;
  uint64_t update_index;
  int32_t update_rate;
  uint64_t update_code_rate;

  // Integration
  int integrating;
  int synced;
  int sync_pending;
  uint64_t sync_from;
  uint32_t sync_reg;
  int unsync_pending;
  uint64_t unsync_from;
  int settings_generation;

  // Synchronizer command waiting in the inject stage for its block
  int inject_valid;
  int inject_generation;
  uint32_t inject_target;
  int inject_unsync;
  uint32_t inject_sync_reg;
  integ_t integ[NUM_COMPONENTS];

  psum_t psum;
  latch_t latch;
} chan_t;

typedef struct {
  int num_slices;
  int chans_per_slice;
  int num_chans;
  int code_ram_chips;
  int option_start_epoch;

  chan_t *chan;
  int sample_i[BLOCK_SAMPLES];
  int sample_q[BLOCK_SAMPLES];
  uint32_t events[5];

  // Block of the last round run, for loop updates that come too late
  uint64_t last_block;
  int ran_block;

  dump_t *dumps;
  int *dump_taken;
  int dump_head, dump_size, dump_capacity;
  uint64_t dumps_made;
  dump_t current_dump;
} model_t;

// Helpers

static int lfsr_output(uint32_t a, uint32_t b, int stages_a, int stages_b) {
  return (int)(((a >> (stages_a - 1)) ^ (b >> (stages_b - 1))) & 1u);
}

static uint32_t lfsr_step(uint32_t state, uint32_t taps, int stages) {
  uint32_t mask = (stages >= 32) ? 0xFFFFFFFFu : ((1u << stages) - 1u);
  uint32_t feedback = (uint32_t)__builtin_parity(state & taps & mask);
  return ((state << 1) | feedback) & mask;
}

static int sign_of_bit(int bit) { return bit ? -1 : 1; }

// State words of an LFSR pair after `steps` steps from the initial states
static uint32_t lfsr_advance(uint32_t taps, uint32_t init, uint32_t stages,
                             int steps) {
  int stages_a = (int)(stages & 0xFu) + 1;
  int stages_b = (int)((stages >> 4) & 0xFu) + 1;
  uint32_t a = init & 0xFFFFu & ((1u << stages_a) - 1u);
  uint32_t b = (init >> 16) & ((1u << stages_b) - 1u);
  for (int step = 0; step < steps; step++) {
    a = lfsr_step(a, taps & 0xFFFFu, stages_a);
    b = lfsr_step(b, taps >> 16, stages_b);
  }
  return (b << 16) | a;
}

static uint64_t code_rate_from_regs(const uint32_t *reg) {
  return (((uint64_t)(reg[REG_CODE_RATE_HI] & 0xFFu) << 32) |
          reg[REG_CODE_RATE_LO]) &
         FRACTION_MASK;
}

static integ_lengths_t lengths_from_reg(uint32_t value, int component) {
  integ_lengths_t lengths;
  if (component == 0) {
    lengths.length = (int)(value & 0x1Fu);
    lengths.secondary_length = (int)((value >> 16) & 0xFFu);
  } else {
    lengths.length = (int)((value >> 8) & 0x1Fu);
    lengths.secondary_length = (int)((value >> 24) & 0xFFu);
  }
  return lengths;
}

static void load_spacing(chan_t *ch) {
  uint32_t value = ch->reg[REG_SPACING];
  ch->spacing_data_el = (int)(value & 0x7Fu);
  ch->spacing_pilot_el = (int)((value >> 8) & 0x7Fu);
  ch->spacing_pilot_wide = (int)((value >> 16) & 0x7Fu);
}

// Tap offsets reach at most two chips either side of the prompt
static int tap_value(const chan_t *ch, int component, int x) {
  int chip = ((x + 64) >> 5) - 2;
  int sub = x - 32 * chip;
  if (chip < 0) chip += ch->code_length;
  if (chip >= ch->code_length) chip -= ch->code_length;
  if (chip < 0 || chip > MAX_CODE_LENGTH) chip = 0;
  int bit = ch->code[component][chip] ^
            (int)((ch->subcarrier[component] >> sub) & 1u);
  return sign_of_bit(bit);
}

static void nco_advance(chan_t *ch) {
  nco_t *n = &ch->nco;
  uint32_t phase = n->phase + (uint32_t)n->rate;
  if (n->rate >= 0 && phase < n->phase) n->cycles++;
  if (n->rate < 0 && phase > n->phase) n->cycles--;
  n->phase = phase;

  uint64_t fraction = n->fraction + n->code_rate;
  int carry = (int)((fraction >> 40) & 1u);
  n->fraction = fraction & FRACTION_MASK;
  int chip = (n->chip + carry) & CHIP_MASK;
  if (chip == ch->code_length) {
    chip = 0;
    n->period++;
  }
  n->chip = chip;
}

// Dump queue

static void push_dump(model_t *m, const dump_t *dump) {
  // Drop the taken records in front of the oldest one still queued
  if (m->dump_head > 0 && m->dump_size == m->dump_capacity) {
    int kept = m->dump_size - m->dump_head;
    memmove(m->dumps, m->dumps + m->dump_head, (size_t)kept * sizeof(dump_t));
    memmove(m->dump_taken, m->dump_taken + m->dump_head,
            (size_t)kept * sizeof(int));
    m->dump_head = 0;
    m->dump_size = kept;
  }
  if (m->dump_size == m->dump_capacity) {
    int capacity = m->dump_capacity ? 2 * m->dump_capacity : 1024;
    m->dumps = (dump_t *)realloc(m->dumps, (size_t)capacity * sizeof(dump_t));
    m->dump_taken =
        (int *)realloc(m->dump_taken, (size_t)capacity * sizeof(int));
    m->dump_capacity = capacity;
  }
  m->dumps[m->dump_size] = *dump;
  m->dump_taken[m->dump_size] = 0;
  m->dump_size++;
  m->dumps_made++;
}

// Integration

static void integ_clear_sums(integ_t *in) {
  memset(in->acc, 0, sizeof(in->acc));
  memset(in->period_sum, 0, sizeof(in->period_sum));
  in->narrow[0] = 0;
  in->narrow[1] = 0;
  in->wide = 0;
}

// A period's prompt share rounded to a step of 4, for the C/N0 powers
static int64_t period_round(uint32_t share) {
  int64_t value = ((int64_t)(int32_t)share + 2) >> 2;
  if (value < -(1 << 17)) return -(1 << 17);
  if (value > (1 << 17) - 1) return (1 << 17) - 1;
  return value;
}

static int secondary_chip(const chan_t *ch, const integ_t *in, int component) {
  if (in->lengths.secondary_length == 0) return 1;
  int bit = (int)((ch->pattern[4 * component + (in->index >> 5)] >>
                   (in->index & 31)) &
                  1u);
  return sign_of_bit(bit ^ in->polarity);
}

static int tap_component(int tap) {
  return (tap >= BZ_TM_TAP_PILOT_VERY_EARLY && tap <= BZ_TM_TAP_PILOT_VERY_LATE)
             ? 1
             : 0;
}

// A code epoch at internal index `index`: close the period that ended, make
// the dump, then open the period that starts here.
static void code_epoch(model_t *m, chan_t *ch, int channel, uint64_t block,
                       uint64_t index, int coasted_block) {
  int ends[NUM_COMPONENTS] = {0, 0};
  int sync_now = ch->sync_pending && index >= ch->sync_from;
  int unsync_now = ch->unsync_pending && index >= ch->unsync_from;

  if (ch->integrating) {
    for (int c = 0; c < NUM_COMPONENTS; c++) {
      integ_t *in = &ch->integ[c];
      for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++) {
        if (tap_component(tap) != c) continue;
        int chip = (tap == BZ_TM_TAP_NOISE) ? 1 : in->chip;
        for (int iq = 0; iq < 2; iq++)
          in->acc[tap][iq] += (uint32_t)chip * in->period_sum[tap][iq];
      }
      int prompt = c ? BZ_TM_TAP_PILOT_PROMPT : BZ_TM_TAP_DATA_PROMPT;
      for (int iq = 0; iq < 2; iq++) {
        int64_t share =
            period_round((uint32_t)in->chip * in->period_sum[prompt][iq]);
        in->narrow[iq] += share;
        in->wide += (uint64_t)(share * share);
      }
      memset(in->period_sum, 0, sizeof(in->period_sum));
      in->periods++;
      if (ch->synced && in->lengths.secondary_length != 0)
        in->index = (in->index + 1) % in->lengths.secondary_length;
      int length = ch->synced ? in->lengths.length : 1;
      ends[c] = (in->periods == length) ||
                ((sync_now || unsync_now) && in->periods > 0);
    }

    if (ends[0] || ends[1]) {
      dump_t dump;
      memset(&dump, 0, sizeof(dump));
      dump.field[BZ_TM_DUMP_CHANNEL] = (uint64_t)channel;
      dump.field[BZ_TM_DUMP_GENERATION] = (uint64_t)ch->generation;
      dump.field[BZ_TM_DUMP_SETTINGS_GENERATION] =
          (uint64_t)(ch->settings_generation & 0xFF);
      dump.field[BZ_TM_DUMP_DATA_END] = (uint64_t)ends[0];
      dump.field[BZ_TM_DUMP_PILOT_END] = (uint64_t)ends[1];
      int coasted = 0;
      for (int c = 0; c < NUM_COMPONENTS; c++) {
        if (!ends[c]) continue;
        integ_t *in = &ch->integ[c];
        dump.field[c ? BZ_TM_DUMP_PILOT_LENGTH : BZ_TM_DUMP_DATA_LENGTH] =
            (uint64_t)in->periods;
        dump.field[c ? BZ_TM_DUMP_PILOT_WIPED : BZ_TM_DUMP_DATA_WIPED] =
            (uint64_t)in->wiped;
        if (in->coasted > coasted) coasted = in->coasted;
        for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
          if (tap_component(tap) == c) {
            dump.sums[tap][0] = in->acc[tap][0];
            dump.sums[tap][1] = in->acc[tap][1];
          }
        dump.field[c ? BZ_TM_DUMP_PILOT_NI : BZ_TM_DUMP_DATA_NI] =
            (uint64_t)in->narrow[0];
        dump.field[c ? BZ_TM_DUMP_PILOT_NQ : BZ_TM_DUMP_DATA_NQ] =
            (uint64_t)in->narrow[1];
        dump.field[c ? BZ_TM_DUMP_PILOT_WB : BZ_TM_DUMP_DATA_WB] =
            in->wide & ((1ull << 40) - 1);
      }
      dump.field[BZ_TM_DUMP_COASTED] = (uint64_t)coasted;
      dump.field[BZ_TM_DUMP_END_COASTED] = (uint64_t)coasted_block;
      dump.field[BZ_TM_DUMP_END_INDEX] =
          coasted_block ? block * BLOCK_SAMPLES : index;
      dump.field[BZ_TM_DUMP_PERIOD] = (uint64_t)ch->last_period;
      dump.field[BZ_TM_DUMP_BLOCK] = block;
      push_dump(m, &dump);
    }
  }

  // Open the new period
  if (!ch->integrating) {
    ch->integrating = 1;
    ends[0] = ends[1] = 1;
    for (int c = 0; c < NUM_COMPONENTS; c++) ch->integ[c].periods = 0;
  }

  if (unsync_now) {
    ch->synced = 0;
    ch->unsync_pending = 0;
  }

  if (sync_now) {
    ch->synced = 1;
    ch->sync_pending = 0;
    ch->integ[0].index = (int)((ch->sync_reg >> 16) & 0x7Fu);
    ch->integ[0].polarity = (int)((ch->sync_reg >> 24) & 1u);
    ch->integ[1].index = (int)(ch->sync_reg & 0x7Fu);
    ch->integ[1].polarity = (int)((ch->sync_reg >> 8) & 1u);
  }

  for (int c = 0; c < NUM_COMPONENTS; c++) {
    integ_t *in = &ch->integ[c];
    if (ends[c]) {
      if (in->pending && index >= in->pending_from) {
        in->lengths = in->pending_lengths;
        in->pending = 0;
      }
      in->periods = 0;
      in->wiped = ch->synced;
      in->coasted = 0;
      in->coasted_block_valid = 0;
      integ_clear_sums(in);
    }
    in->chip = ch->synced ? secondary_chip(ch, in, c) : 1;
  }
}

// Add the sums of the samples since the last flush to the open period
static void flush_period(chan_t *ch, int since_flush[BZ_TM_NUM_TAPS][2]) {
  if (ch->integrating)
    for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++) {
      integ_t *in = &ch->integ[tap_component(tap)];
      in->period_sum[tap][0] += (uint32_t)since_flush[tap][0];
      in->period_sum[tap][1] += (uint32_t)since_flush[tap][1];
    }
  memset(since_flush, 0, sizeof(int) * BZ_TM_NUM_TAPS * 2);
}

// Commands

static void load_start(model_t *m, chan_t *ch) {
  const uint32_t *reg = ch->reg;
  ch->active = 1;
  ch->generation = (ch->generation + 1) & 0xF;

  ch->nco.phase = reg[REG_CARRIER_PHASE];
  ch->nco.rate = (int32_t)reg[REG_CARRIER_RATE];
  ch->nco.cycles = 0;
  ch->nco.chip = (int)(reg[REG_CODE_CHIP] & CHIP_MASK);
  ch->nco.fraction = ((uint64_t)reg[REG_CODE_FRACTION] << 8) & FRACTION_MASK;
  ch->nco.code_rate = code_rate_from_regs(reg);
  ch->nco.period = 0;

  ch->code_length = (int)(reg[REG_CODE] & CHIP_MASK);
  ch->use_lfsr[0] = (int)((reg[REG_CODE] >> 16) & 1u);
  ch->use_lfsr[1] = (int)((reg[REG_CODE] >> 17) & 1u);
  ch->base[0] = (int)(reg[REG_RAM_BASE] & 0x1FFFu);
  ch->base[1] = (int)((reg[REG_RAM_BASE] >> 16) & 0x1FFFu);
  ch->subcarrier[0] = reg[REG_DATA_SUBCARRIER];
  ch->subcarrier[1] = reg[REG_PILOT_SUBCARRIER];
  load_spacing(ch);

  // One period of each code. RAM writes fail while the channel is active
  // or a START is pending, so a copy taken here stays exact.
  memset(ch->code, 0, sizeof(ch->code));
  for (int c = 0; c < NUM_COMPONENTS; c++) {
    if (!ch->use_lfsr[c]) {
      for (int chip = 0; chip < ch->code_length && chip < MAX_CODE_LENGTH;
           chip++) {
        int address = (ch->base[c] + chip) % m->code_ram_chips;
        ch->code[c][chip] =
            (uint8_t)((ch->code_ram[address >> 5] >> (address & 31)) & 1u);
      }
      continue;
    }
    uint32_t taps = reg[c ? REG_PILOT_LFSR_TAPS : REG_DATA_LFSR_TAPS];
    uint32_t init = reg[c ? REG_PILOT_LFSR_INIT : REG_DATA_LFSR_INIT];
    uint32_t stages = (reg[REG_LFSR_STAGES] >> (8 * c)) & 0xFFu;
    int stages_a = (int)(stages & 0xFu) + 1;
    int stages_b = (int)(stages >> 4) + 1;
    uint32_t a = init & 0xFFFFu & ((1u << stages_a) - 1u);
    uint32_t b = (init >> 16) & ((1u << stages_b) - 1u);
    for (int chip = 0; chip < ch->code_length && chip < MAX_CODE_LENGTH;
         chip++) {
      ch->code[c][chip] = (uint8_t)lfsr_output(a, b, stages_a, stages_b);
      a = lfsr_step(a, taps & 0xFFFFu, stages_a);
      b = lfsr_step(b, taps >> 16, stages_b);
    }
  }

  ch->last_period = 0;
  if (m->option_start_epoch && ch->nco.chip == 0 && ch->nco.fraction == 0)
    ch->last_period = (uint32_t)-1;

  ch->integrating = 0;
  ch->synced = 0;
  ch->sync_pending = 0;
  ch->unsync_pending = 0;
  ch->settings_generation = 0;
  ch->update_valid = 0;
  for (int c = 0; c < NUM_COMPONENTS; c++) {
    integ_t *in = &ch->integ[c];
    memset(in, 0, sizeof(*in));
    in->lengths = lengths_from_reg(reg[REG_INTEGRATION], c);
    in->chip = 1;
  }
}

static void stop_channel(chan_t *ch) {
  ch->active = 0;
  ch->integrating = 0;
  ch->update_valid = 0;
}

// Model lifetime

void *bz_tm_new(int num_slices, int chans_per_slice, int code_ram_chips) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  m->num_slices = num_slices;
  m->chans_per_slice = chans_per_slice;
  m->num_chans = num_slices * chans_per_slice;
  m->code_ram_chips = code_ram_chips;
  m->chan = (chan_t *)calloc((size_t)m->num_chans, sizeof(chan_t));
  for (int c = 0; c < m->num_chans; c++)
    m->chan[c].code_ram =
        (uint32_t *)calloc((size_t)code_ram_chips / 32, sizeof(uint32_t));
  return m;
}

void bz_tm_free(void *handle) {
  model_t *m = (model_t *)handle;
  if (!m) return;
  for (int c = 0; c < m->num_chans; c++) free(m->chan[c].code_ram);
  free(m->chan);
  free(m->dumps);
  free(m->dump_taken);
  free(m);
}

void bz_tm_set_option(void *handle, int option, int value) {
  model_t *m = (model_t *)handle;
  if (option == BZ_TM_OPT_START_EPOCH) m->option_start_epoch = value;
}

void bz_tm_reset(void *handle) {
  model_t *m = (model_t *)handle;
  for (int c = 0; c < m->num_chans; c++) {
    uint32_t *ram = m->chan[c].code_ram;
    memset(&m->chan[c], 0, sizeof(chan_t));
    memset(ram, 0, (size_t)m->code_ram_chips / 32 * sizeof(uint32_t));
    m->chan[c].code_ram = ram;
  }
  memset(m->events, 0, sizeof(m->events));
  m->ran_block = 0;
  m->dump_head = 0;
  m->dump_size = 0;
}

// Host accesses

static uint32_t apply_strobe(uint32_t old, uint32_t value, int strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++)
    if (strobe & (1 << byte)) mask |= 0xFFu << (8 * byte);
  return (old & ~mask) | (value & mask);
}

int bz_tm_write_reg(void *handle, int channel, int word, uint32_t value,
                    int strobe) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return 1;
  chan_t *ch = &m->chan[channel];
  if (word < 0 || word > REG_LAST || word == REG_STATUS) return 1;

  if (word == REG_COMMAND) {
    uint32_t command = apply_strobe(0, value, strobe);
    int op = (int)(command & 7u);
    if (op < BZ_TM_CMD_START || op > BZ_TM_CMD_SYNC) return 0;
    if (ch->pending) {
      ch->last_result = BZ_TM_RESULT_BUSY;
      m->events[BZ_TM_EV_CMD_REJECTED]++;
      return 0;
    }
    ch->pending = 1;
    ch->command_op = op;
    ch->command_offset = (int)((command >> 8) & 0x3Fu);
    ch->command_target = ch->reg[REG_TARGET_BLOCK];
    return 0;
  }

  if (ch->pending) return 1;
  ch->reg[word] = apply_strobe(ch->reg[word], value, strobe) & reg_mask[word];
  return 0;
}

uint32_t bz_tm_read_reg(void *handle, int channel, int word, int *error) {
  model_t *m = (model_t *)handle;
  *error = 0;
  if (channel < 0 || channel >= m->num_chans || word < 0 || word > REG_LAST) {
    *error = 1;
    return 0;
  }
  if (word == REG_COMMAND) return 0;
  if (word == REG_STATUS) return bz_tm_status(handle, channel);
  return m->chan[channel].reg[word];
}

int bz_tm_write_pattern(void *handle, int channel, int word, uint32_t value,
                        int strobe) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return 1;
  chan_t *ch = &m->chan[channel];
  if (ch->active || word < 0 || word >= NUM_PATTERN_WORDS) return 1;
  ch->pattern[word] = apply_strobe(ch->pattern[word], value, strobe);
  return 0;
}

int bz_tm_write_code(void *handle, int channel, int word, uint32_t value,
                     int strobe) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return 1;
  chan_t *ch = &m->chan[channel];
  if (ch->active || (ch->pending && ch->command_op == BZ_TM_CMD_START))
    return 1;
  if (word < 0 || word >= m->code_ram_chips / 32) return 1;
  ch->code_ram[word] = apply_strobe(ch->code_ram[word], value, strobe);
  return 0;
}

void bz_tm_sample(void *handle, int offset, int i, int q) {
  model_t *m = (model_t *)handle;
  if (offset < 0 || offset >= BLOCK_SAMPLES) return;
  m->sample_i[offset] = i;
  m->sample_q[offset] = q;
}

void bz_tm_rate_update(void *handle, int channel, int generation,
                       uint64_t apply_index, uint32_t rate,
                       uint64_t code_rate) {
  model_t *m = (model_t *)handle;
  chan_t *ch = &m->chan[channel];

  // The round of its block has already prefetched the channel
  if (m->ran_block && apply_index / BLOCK_SAMPLES <= m->last_block) {
    m->events[BZ_TM_EV_LATE_UPDATE]++;
    return;
  }
  ch->update_valid = 1;
  ch->update_generation = generation & 0xF;
  ch->update_index = apply_index;
  ch->update_rate = (int32_t)rate;
  ch->update_code_rate = code_rate & FRACTION_MASK;
}

// One round

static void add_rate_change(rate_change_t *list, int *count, int offset,
                            int32_t rate, uint64_t code_rate) {
  int at = *count;
  while (at > 0 && list[at - 1].offset > offset) {
    list[at] = list[at - 1];
    at--;
  }
  list[at].offset = offset;
  list[at].rate = rate;
  list[at].code_rate = code_rate;
  (*count)++;
}

// The inject stage on the record of `block`: a command for this block applies
// to an active record without start, stop or sync of its own generation, and
// is dropped otherwise. One for an earlier block is dropped as late, and a
// record with a host start, stop or sync drops it whatever its block.
static void inject(model_t *m, chan_t *ch, const psum_t *ps, uint64_t block) {
  if (!ch->inject_valid) return;

  // A host START, STOP or SYNC was written later, so it cancels the command
  if (ps->start || ps->stop || ps->sync) {
    ch->inject_valid = 0;
    return;
  }
  int32_t distance = (int32_t)(ch->inject_target - (uint32_t)block);
  if (distance > 0) return;
  ch->inject_valid = 0;
  if (distance < 0) {
    m->events[BZ_TM_EV_SYNC_LATE]++;
    return;
  }
  if (!ps->active || ps->start || ps->stop || ps->sync ||
      ps->generation != ch->inject_generation)
    return;
  if (ch->inject_unsync) {
    ch->sync_pending = 0;
    ch->unsync_pending = 1;
    ch->unsync_from = block * BLOCK_SAMPLES;
  } else {
    ch->unsync_pending = 0;
    ch->sync_pending = 1;
    ch->sync_from = block * BLOCK_SAMPLES;
    ch->sync_reg = ch->inject_sync_reg;
  }
  ch->settings_generation++;
  m->events[BZ_TM_EV_SYNC_APPLIED]++;
}

static void run_channel(model_t *m, int channel, uint64_t block, int mode,
                        int epoch, int epoch_offset, int time_lost,
                        int run_index) {
  chan_t *ch = &m->chan[channel];
  psum_t *ps = &ch->psum;
  rate_change_t changes[MAX_RATE_CHANGES];
  int num_changes = 0;

  memset(ps, 0, sizeof(*ps));
  ps->block = block;
  ch->latch.valid = 0;

  // A START still waiting for a later block when time is lost would apply
  // with a stale code phase, so the run's first block refuses it
  int refused = 0;
  if (time_lost && run_index == 0 && ch->pending &&
      ch->command_op == BZ_TM_CMD_START &&
      (int32_t)(ch->command_target - (uint32_t)block) > 0) {
    ch->pending = 0;
    ch->last_result = BZ_TM_RESULT_START_LOST;
    m->events[BZ_TM_EV_CMD_REJECTED]++;
    refused = 1;
  }

  // Pending command at the prefetch
  if (ch->pending) {
    int32_t distance = (int32_t)(ch->command_target - (uint32_t)block);
    if (distance < 0) {
      ch->pending = 0;
      ch->last_result = BZ_TM_RESULT_LATE;
      m->events[BZ_TM_EV_CMD_REJECTED]++;
    } else if (distance == 0) {
      ch->pending = 0;
      if (ch->command_op != BZ_TM_CMD_START && !ch->active) {
        ch->last_result = BZ_TM_RESULT_INACTIVE;
        m->events[BZ_TM_EV_CMD_REJECTED]++;
      } else {
        ch->last_result = BZ_TM_RESULT_APPLIED;
        switch (ch->command_op) {
          case BZ_TM_CMD_START:
            load_start(m, ch);
            ps->start = 1;
            break;
          case BZ_TM_CMD_STOP:
            stop_channel(ch);
            ps->stop = 1;
            break;
          case BZ_TM_CMD_SETTINGS:
            load_spacing(ch);
            for (int c = 0; c < NUM_COMPONENTS; c++) {
              ch->integ[c].pending_lengths =
                  lengths_from_reg(ch->reg[REG_INTEGRATION], c);
              ch->integ[c].pending = 1;
              ch->integ[c].pending_from = block * BLOCK_SAMPLES;
            }
            ch->settings_generation++;
            ps->settings = 1;
            break;
          case BZ_TM_CMD_RATES:
            add_rate_change(changes, &num_changes, ch->command_offset,
                            (int32_t)ch->reg[REG_CARRIER_RATE],
                            code_rate_from_regs(ch->reg));
            ch->update_valid = 0;
            break;
          case BZ_TM_CMD_SYNC:
            ch->unsync_pending = 0;
            ch->sync_pending = 1;
            ch->sync_from = block * BLOCK_SAMPLES;
            ch->sync_reg = ch->reg[REG_SYNC];
            ch->settings_generation++;
            ps->sync = 1;
            break;
          default:
            break;
        }
      }
    }
  }

  // A descriptor with time_lost stops every active channel at the first
  // block of its run. A START written after that block and applying later
  // in the run stands.
  if (time_lost && run_index == 0 && ch->active) {
    stop_channel(ch);
    ch->last_result = refused ? BZ_TM_RESULT_START_LOST : BZ_TM_RESULT_TIME_LOST;
    m->events[BZ_TM_EV_CHANNEL_STOPPED]++;
    ps->stop = 1;
  }

  ps->generation = ch->generation;
  ps->period = ch->nco.period;
  if (!ch->active) {
    inject(m, ch, ps, block);
    return;
  }

  // Loop update for this block. One rate change per block, and a RATES
  // command has already dropped any update made before it.
  if (ch->update_valid && ch->update_generation == ch->generation) {
    uint64_t update_block = ch->update_index / BLOCK_SAMPLES;
    if (update_block < block) {
      ch->update_valid = 0;
      m->events[BZ_TM_EV_LATE_UPDATE]++;
    } else if (update_block == block) {
      if (num_changes == 0)
        add_rate_change(changes, &num_changes,
                        (int)(ch->update_index % BLOCK_SAMPLES),
                        ch->update_rate, ch->update_code_rate);
      ch->update_valid = 0;
    }
  } else {
    ch->update_valid = 0;
  }

  ps->active = 1;
  ps->coasted = (mode == BZ_TM_MODE_COAST);
  inject(m, ch, ps, block);
  int coasted_block = ps->coasted;

  int slice = channel / m->chans_per_slice;
  uint32_t noise = ((uint32_t)block ^ noise_seed[slice & 3]) & 0x7FFFFFFFu;
  if (noise == 0) noise = 1;

  int offsets[BZ_TM_NUM_TAPS - 1];
  offsets[BZ_TM_TAP_DATA_EARLY] = ch->spacing_data_el;
  offsets[BZ_TM_TAP_DATA_PROMPT] = 0;
  offsets[BZ_TM_TAP_DATA_LATE] = -ch->spacing_data_el;
  offsets[BZ_TM_TAP_PILOT_VERY_EARLY] = ch->spacing_pilot_wide;
  offsets[BZ_TM_TAP_PILOT_EARLY] = ch->spacing_pilot_el;
  offsets[BZ_TM_TAP_PILOT_PROMPT] = 0;
  offsets[BZ_TM_TAP_PILOT_LATE] = -ch->spacing_pilot_el;
  offsets[BZ_TM_TAP_PILOT_VERY_LATE] = -ch->spacing_pilot_wide;

  int sums[2][BZ_TM_NUM_TAPS][2];
  int since_flush[BZ_TM_NUM_TAPS][2];
  memset(sums, 0, sizeof(sums));
  memset(since_flush, 0, sizeof(since_flush));

  int next_change = 0;
  uint32_t block_period = ch->nco.period;

  for (int k = 0; k < BLOCK_SAMPLES; k++) {
    uint64_t index = block * BLOCK_SAMPLES + (uint64_t)k;

    while (next_change < num_changes && changes[next_change].offset == k) {
      ch->nco.rate = changes[next_change].rate;
      ch->nco.code_rate = changes[next_change].code_rate;
      next_change++;
    }

    if (epoch && epoch_offset == k) {
      ch->latch.valid = 1;
      ch->latch.nco = ch->nco;
    }

    if (ch->nco.period != ch->last_period) {
      flush_period(ch, since_flush);
      code_epoch(m, ch, channel, block, index, coasted_block);
    }
    ch->last_period = ch->nco.period;

    int set = (ch->nco.period != block_period);
    if (set && !ps->code_epoch) {
      ps->code_epoch = 1;
      ps->code_epoch_offset = k;
    }

    // Coasted blocks holding samples of an integration
    if (coasted_block && ch->integrating) {
      for (int c = 0; c < NUM_COMPONENTS; c++) {
        integ_t *in = &ch->integ[c];
        if (in->coasted_block_valid && in->coasted_block == block) continue;
        in->coasted_block_valid = 1;
        in->coasted_block = block;
        if (in->coasted < 255) in->coasted++;
      }
    }

    // Wipe-off and taps. A coasted sample is zero, so it adds nothing.
    if (!coasted_block) {
      int i = m->sample_i[k];
      int q = m->sample_q[k];
      int sector = (int)(ch->nco.phase >> 29);
      int iw = i * carrier_cos[sector] + q * carrier_sin[sector];
      int qw = q * carrier_cos[sector] - i * carrier_sin[sector];
      int position = 32 * ch->nco.chip + (int)(ch->nco.fraction >> 35);

      for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++) {
        int v;
        if (tap == BZ_TM_TAP_NOISE)
          v = sign_of_bit((int)((noise >> 30) & 1u));
        else
          v = tap_value(ch, tap_component(tap), position + offsets[tap]);
        sums[set][tap][0] += v * iw;
        sums[set][tap][1] += v * qw;
        since_flush[tap][0] += v * iw;
        since_flush[tap][1] += v * qw;
      }
    }

    noise = ((noise << 1) | (((noise >> 30) ^ (noise >> 27)) & 1u)) &
            0x7FFFFFFFu;
    nco_advance(ch);
  }
  flush_period(ch, since_flush);

  // The sums are 16-bit fields in the record
  for (int set = 0; set < 2; set++)
    for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
      for (int iq = 0; iq < 2; iq++)
        ps->sums[set][tap][iq] = (int16_t)sums[set][tap][iq];
}

int bz_tm_block(void *handle, uint64_t block, int mode, int epoch,
                int epoch_offset, int time_lost, int run_index) {
  model_t *m = (model_t *)handle;
  uint64_t before = m->dumps_made;

  // Slot order, the four slices side by side
  for (int slot = 0; slot < m->chans_per_slice; slot++)
    for (int slice = 0; slice < m->num_slices; slice++)
      run_channel(m, slice * m->chans_per_slice + slot, block, mode, epoch,
                  epoch_offset, time_lost, run_index);
  m->last_block = block;
  m->ran_block = 1;

  return (int)(m->dumps_made - before);
}

// Results

uint64_t bz_tm_psum(void *handle, int channel, int field) {
  model_t *m = (model_t *)handle;
  const psum_t *ps = &m->chan[channel].psum;
  switch (field) {
    case BZ_TM_PSUM_ACTIVE: return (uint64_t)ps->active;
    case BZ_TM_PSUM_GENERATION: return (uint64_t)ps->generation;
    case BZ_TM_PSUM_START: return (uint64_t)ps->start;
    case BZ_TM_PSUM_STOP: return (uint64_t)ps->stop;
    case BZ_TM_PSUM_COASTED: return (uint64_t)ps->coasted;
    case BZ_TM_PSUM_SETTINGS: return (uint64_t)ps->settings;
    case BZ_TM_PSUM_SYNC: return (uint64_t)ps->sync;
    case BZ_TM_PSUM_CODE_EPOCH: return (uint64_t)ps->code_epoch;
    case BZ_TM_PSUM_CODE_EPOCH_OFFSET: return (uint64_t)ps->code_epoch_offset;
    case BZ_TM_PSUM_PERIOD: return (uint64_t)ps->period;
    case BZ_TM_PSUM_BLOCK: return ps->block;
    default: return 0;
  }
}

int bz_tm_psum_sum(void *handle, int channel, int set, int tap, int iq) {
  model_t *m = (model_t *)handle;
  return m->chan[channel].psum.sums[set & 1][tap][iq & 1];
}

static uint64_t nco_field(const nco_t *n, int field) {
  switch (field) {
    case BZ_TM_NCO_PHASE: return n->phase;
    case BZ_TM_NCO_RATE: return (uint32_t)n->rate;
    case BZ_TM_NCO_CYCLES: return n->cycles;
    case BZ_TM_NCO_CHIP: return (uint64_t)n->chip;
    case BZ_TM_NCO_FRACTION: return n->fraction;
    case BZ_TM_NCO_CODE_RATE: return n->code_rate;
    case BZ_TM_NCO_PERIOD: return n->period;
    default: return 0;
  }
}

int bz_tm_latch_valid(void *handle, int channel) {
  return ((model_t *)handle)->chan[channel].latch.valid;
}

uint64_t bz_tm_latch(void *handle, int channel, int field) {
  return nco_field(&((model_t *)handle)->chan[channel].latch.nco, field);
}

uint64_t bz_tm_nco(void *handle, int channel, int field) {
  return nco_field(&((model_t *)handle)->chan[channel].nco, field);
}

uint32_t bz_tm_status(void *handle, int channel) {
  const chan_t *ch = &((model_t *)handle)->chan[channel];
  return (uint32_t)(ch->active | (ch->pending << 1) |
                    ((ch->last_result & 7) << 4) |
                    ((ch->generation & 0xF) << 8));
}

uint32_t bz_tm_events(void *handle, int which) {
  model_t *m = (model_t *)handle;
  return (which >= 0 && which < 5) ? m->events[which] : 0;
}

int bz_tm_dump_count(void *handle, int channel) {
  model_t *m = (model_t *)handle;
  int count = 0;
  for (int at = m->dump_head; at < m->dump_size; at++)
    if (!m->dump_taken[at] &&
        (channel < 0 ||
         m->dumps[at].field[BZ_TM_DUMP_CHANNEL] == (uint64_t)channel))
      count++;
  return count;
}

int bz_tm_dump_next(void *handle, int channel) {
  model_t *m = (model_t *)handle;
  for (int at = m->dump_head; at < m->dump_size; at++) {
    if (m->dump_taken[at]) continue;
    if (channel >= 0 &&
        m->dumps[at].field[BZ_TM_DUMP_CHANNEL] != (uint64_t)channel)
      continue;
    m->current_dump = m->dumps[at];
    m->dump_taken[at] = 1;
    while (m->dump_head < m->dump_size && m->dump_taken[m->dump_head])
      m->dump_head++;
    return 1;
  }
  return 0;
}

uint64_t bz_tm_dump(void *handle, int field) {
  model_t *m = (model_t *)handle;
  if (field < 0 || field > BZ_TM_DUMP_PILOT_WB) return 0;
  return m->current_dump.field[field];
}

uint32_t bz_tm_dump_sum(void *handle, int tap, int iq) {
  model_t *m = (model_t *)handle;
  return m->current_dump.sums[tap][iq & 1];
}

void bz_tm_sync_cmd(void *handle, int channel, int generation, uint32_t target,
                    int unsync, int pilot_index, int pilot_polarity,
                    int data_index, int data_polarity) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return;
  chan_t *ch = &m->chan[channel];
  ch->inject_valid = 1;
  ch->inject_generation = generation & 0xF;
  ch->inject_target = target;
  ch->inject_unsync = unsync != 0;
  ch->inject_sync_reg = (uint32_t)(pilot_index & 0x7F) |
                        ((uint32_t)(pilot_polarity & 1) << 8) |
                        ((uint32_t)(data_index & 0x7F) << 16) |
                        ((uint32_t)(data_polarity & 1) << 24);
}

uint32_t bz_tm_lfsr_state(uint32_t taps, uint32_t init, uint32_t stages,
                          int code_chip, int code_length) {
  if (code_length <= 0) return 0;
  int chip = ((code_chip - 2) % code_length + code_length) % code_length;
  return lfsr_advance(taps, init, stages, chip);
}
