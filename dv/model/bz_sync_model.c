// Reference model of the synchronizer: searches, commands, loss and symbols
#include "bz_sync_model.h"

#include <stdlib.h>
#include <string.h>

#define BLOCK_SAMPLES 64
#define NUM_TAPS 9
#define MAX_BIT_PERIODS 20
#define CHANNEL_BASE 0x09000u
#define CHANNEL_BYTES 0x20u
#define GLOBAL_BASE 0x00800u

enum { WORD_CTRL = 0, WORD_ALIGN = 1, WORD_BIT = 2, WORD_STATUS = 3, WORD_SYMBOLS = 4 };

#define CTRL_MASK 0x0F0F7F37u
#define ALIGN_MASK 0x00001F7Fu
#define BIT_MASK 0x00FFFF1Fu
#define ALIGN_RESET 0x00000100u
#define BIT_RESET 0x00080114u

typedef struct {
  int mode, symbols, rotation, tolerance, confirm, loss;
  int data_index, symbol_periods;
  int bit_periods, bit_count, bit_factor;
} settings_t;

typedef struct {
  // Staged registers and the settings of the last start
  uint32_t ctrl, align, bit;
  settings_t set;
  uint32_t pattern[4];
  int secondary_length;
  int generation;

  int state;
  int lost;
  int polarity;
  int bit_offset;
  int metric;
  uint32_t symbols_made;

  // Search
  uint64_t history[2];
  int history_bits;
  int have_period;
  uint32_t last_period;
  int since_match;
  int confirmations;
  int pilot_index;

  int offset;
  int counts[MAX_BIT_PERIODS];
  int search_dumps;
  int have_sign;
  int last_sign;

  // Outcome of an issued command
  uint32_t outcome_period;
  int mismatches;

  // Symbol being summed
  int64_t sum_i, sum_q;
  int sum_periods;
  int sum_coasted;
  uint32_t symbol_count;
} chan_t;

typedef struct {
  uint64_t field[BZ_SM_DUMP_FIELDS];
  int32_t sums[NUM_TAPS][2];
} dump_t;

typedef struct {
  int num_chans;
  chan_t *chan;
  dump_t dump;
  uint64_t cmd[8];
  uint64_t symbol[8];
  int late;
  int option_entry_unused;
} model_t;

static uint32_t apply_strobe(uint32_t old, uint32_t value, int strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++)
    if (strobe & (1 << byte)) mask |= 0xFFu << (8 * byte);
  return (old & ~mask) | (value & mask);
}

static settings_t decode(const chan_t *ch) {
  settings_t s;
  s.mode = (int)(ch->ctrl & 3u);
  if (s.mode == 3) s.mode = BZ_SM_MODE_OFF;
  s.symbols = (int)((ch->ctrl >> 2) & 1u);
  s.rotation = (int)((ch->ctrl >> 4) & 3u);
  s.tolerance = (int)((ch->ctrl >> 8) & 0x7Fu);
  s.confirm = (int)((ch->ctrl >> 16) & 0xFu);
  s.loss = (int)((ch->ctrl >> 24) & 0xFu);
  s.data_index = (int)(ch->align & 0x7Fu);
  s.symbol_periods = (int)((ch->align >> 8) & 0x1Fu);
  s.bit_periods = (int)(ch->bit & 0x1Fu);
  s.bit_count = (int)((ch->bit >> 8) & 0xFFu);
  s.bit_factor = (int)((ch->bit >> 16) & 0xFFu);
  return s;
}

static void clear_search(chan_t *ch) {
  ch->history[0] = ch->history[1] = 0;
  ch->history_bits = 0;
  ch->since_match = 0;
  ch->confirmations = 0;
  ch->offset = 0;
  memset(ch->counts, 0, sizeof(ch->counts));
  ch->search_dumps = 0;
  ch->have_sign = 0;
}

static void clear_symbol(chan_t *ch) {
  ch->sum_i = ch->sum_q = 0;
  ch->sum_periods = 0;
  ch->sum_coasted = 0;
}

static void clear_channel(chan_t *ch) {
  clear_search(ch);
  clear_symbol(ch);
  ch->have_period = 0;
  ch->lost = 0;
  ch->polarity = 0;
  ch->bit_offset = 0;
  ch->metric = 0;
  ch->symbols_made = 0;
  ch->symbol_count = 0;
  ch->mismatches = 0;
  ch->pilot_index = 0;
}

// Lifetime

void *bz_sm_new(int num_chans) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  m->num_chans = num_chans;
  m->chan = (chan_t *)calloc((size_t)num_chans, sizeof(chan_t));
  bz_sm_reset(m);
  return m;
}

void bz_sm_set_option(void *handle, int option, int value) {
  model_t *m = (model_t *)handle;
  if (option == BZ_SM_OPT_ENTRY_UNUSED) m->option_entry_unused = value;
}

void bz_sm_free(void *handle) {
  model_t *m = (model_t *)handle;
  if (!m) return;
  free(m->chan);
  free(m);
}

// The pilot copies follow the integration unit's patterns, which a reset
// leaves as they were
void bz_sm_reset(void *handle) {
  model_t *m = (model_t *)handle;
  m->late = 0;
  for (int c = 0; c < m->num_chans; c++) {
    chan_t *ch = &m->chan[c];
    uint32_t pattern[4];
    memcpy(pattern, ch->pattern, sizeof(pattern));
    memset(ch, 0, sizeof(*ch));
    memcpy(ch->pattern, pattern, sizeof(pattern));
    ch->align = ALIGN_RESET;
    ch->bit = BIT_RESET;
    ch->set = decode(ch);
    ch->set.mode = BZ_SM_MODE_OFF;
  }
}

// Registers

static int channel_of(const model_t *m, uint32_t address, int *word) {
  if (address < CHANNEL_BASE || address > 0x09FFFu) return -1;
  uint32_t offset = address - CHANNEL_BASE;
  int channel = (int)(offset / CHANNEL_BYTES);
  if (channel >= m->num_chans) return -1;
  *word = (int)((offset % CHANNEL_BYTES) / 4);
  return channel;
}

int bz_sm_write(void *handle, uint32_t address, uint32_t data, int strobe) {
  model_t *m = (model_t *)handle;
  int word;
  address &= 0xFFFFCu;
  int channel = channel_of(m, address, &word);
  if (channel < 0) return 1;
  chan_t *ch = &m->chan[channel];
  switch (word) {
    case WORD_CTRL:
      ch->ctrl = apply_strobe(ch->ctrl, data, strobe) & CTRL_MASK;
      return 0;
    case WORD_ALIGN: {
      uint32_t value = apply_strobe(ch->align, data, strobe) & ALIGN_MASK;
      int periods = (int)((value >> 8) & 0x1Fu);
      if (periods < 1 || periods > 20) return 1;
      ch->align = value;
      return 0;
    }
    case WORD_BIT: {
      uint32_t value = apply_strobe(ch->bit, data, strobe) & BIT_MASK;
      int periods = (int)(value & 0x1Fu);
      int count = (int)((value >> 8) & 0xFFu);
      if (periods < 2 || periods > 20 || count == 0) return 1;
      ch->bit = value;
      return 0;
    }
    default:
      return 1;
  }
}

static uint32_t status_word(const chan_t *ch) {
  return (uint32_t)(ch->state & 7) | ((uint32_t)ch->lost << 3) |
         ((uint32_t)ch->polarity << 4) | ((uint32_t)(ch->bit_offset & 0x1F) << 8) |
         ((uint32_t)(ch->metric & 0xFF) << 16);
}

int bz_sm_read(void *handle, uint32_t address, uint32_t *data) {
  model_t *m = (model_t *)handle;
  int word;
  *data = 0;
  address &= 0xFFFFCu;
  if (address >= GLOBAL_BASE && address < GLOBAL_BASE + 0x100u) {
    uint32_t value = 0;
    int first = (address == GLOBAL_BASE) ? 0 : 32;
    if (address == GLOBAL_BASE + 8u) {
      *data = (uint32_t)m->late;
      return 0;
    }
    if (address != GLOBAL_BASE && address != GLOBAL_BASE + 4u) return 1;
    for (int bit = 0; bit < 32 && first + bit < m->num_chans; bit++)
      if (m->chan[first + bit].state == BZ_SM_SYNCED) value |= 1u << bit;
    *data = value;
    return 0;
  }
  int channel = channel_of(m, address, &word);
  if (channel < 0) return 1;
  const chan_t *ch = &m->chan[channel];
  switch (word) {
    case WORD_CTRL: *data = ch->ctrl; return 0;
    case WORD_ALIGN: *data = ch->align; return 0;
    case WORD_BIT: *data = ch->bit; return 0;
    case WORD_STATUS: *data = status_word(ch); return 0;
    case WORD_SYMBOLS: *data = ch->symbols_made; return 0;
    default: return 1;
  }
}

void bz_sm_late(void *handle) { ((model_t *)handle)->late = 1; }

void bz_sm_pattern_write(void *handle, int channel, int word, uint32_t data,
                         int strobe) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans || word < 4 || word > 7) return;
  chan_t *ch = &m->chan[channel];
  ch->pattern[word - 4] = apply_strobe(ch->pattern[word - 4], data, strobe);
}

// Jobs

void bz_sm_job(void *handle, int channel, int start, int stop, int settings,
               int generation, int pilot_secondary_length) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return;
  chan_t *ch = &m->chan[channel];
  if (start) {
    clear_channel(ch);
    ch->set = decode(ch);
    ch->generation = generation & 0xF;
    ch->secondary_length = pilot_secondary_length & 0xFF;
    ch->state = (ch->set.mode == BZ_SM_MODE_OFF) ? BZ_SM_IDLE : BZ_SM_SEARCH;
  } else if (settings && (pilot_secondary_length & 0xFF) != ch->secondary_length) {
    // A new L restarts the search as a start would, keeping the active
    // settings, LOST and the symbol counts
    int lost = ch->lost;
    uint32_t symbols_made = ch->symbols_made;
    uint32_t symbol_count = ch->symbol_count;
    clear_channel(ch);
    ch->lost = lost;
    ch->symbols_made = symbols_made;
    ch->symbol_count = symbol_count;
    ch->secondary_length = pilot_secondary_length & 0xFF;
    if (ch->state != BZ_SM_IDLE) ch->state = BZ_SM_SEARCH;
  }
  if (stop) {
    clear_channel(ch);
    ch->state = BZ_SM_IDLE;
  }
}

// Dumps

void bz_sm_dump_field(void *handle, int field, uint64_t value) {
  model_t *m = (model_t *)handle;
  if (field >= 0 && field < BZ_SM_DUMP_FIELDS) m->dump.field[field] = value;
}

void bz_sm_dump_sum(void *handle, int tap, int iq, uint32_t value) {
  model_t *m = (model_t *)handle;
  if (tap >= 0 && tap < NUM_TAPS) m->dump.sums[tap][iq & 1] = (int32_t)value;
}

static int pattern_bit(const chan_t *ch, int k) {
  return (int)((ch->pattern[k >> 5] >> (k & 31)) & 1u);
}

static int history_bit(const chan_t *ch, int i) {
  return (int)((ch->history[i >> 6] >> (i & 63)) & 1u);
}

static void shift_history(chan_t *ch, int sign) {
  ch->history[1] = (ch->history[1] << 1) | (ch->history[0] >> 63);
  ch->history[0] = (ch->history[0] << 1) | (uint64_t)sign;
  if (ch->history_bits < 128) ch->history_bits++;
}

// Polarity of a match of the last L signs, or -1
static int compare(chan_t *ch) {
  int length = ch->secondary_length;
  int mismatches = 0;
  for (int i = 0; i < length; i++)
    mismatches += history_bit(ch, i) != pattern_bit(ch, length - 1 - i);
  ch->metric = mismatches;
  if (mismatches <= ch->set.tolerance) return 0;
  if (length - mismatches <= ch->set.tolerance) return 1;
  return -1;
}

static void issue(model_t *m, int channel, uint64_t end_index, int unsync) {
  chan_t *ch = &m->chan[channel];
  int pilot = ch->set.mode == BZ_SM_MODE_PILOT;
  memset(m->cmd, 0, sizeof(m->cmd));
  m->cmd[BZ_SM_CMD_CHANNEL] = (uint64_t)channel;
  m->cmd[BZ_SM_CMD_GENERATION] = (uint64_t)ch->generation;
  m->cmd[BZ_SM_CMD_TARGET] = (uint32_t)(end_index / BLOCK_SAMPLES + 2);
  m->cmd[BZ_SM_CMD_UNSYNC] = (uint64_t)unsync;
  if (!unsync && pilot) {
    m->cmd[BZ_SM_CMD_PILOT_POLARITY] = (uint64_t)ch->polarity;
    m->cmd[BZ_SM_CMD_DATA_INDEX] = (uint64_t)ch->set.data_index;
    m->cmd[BZ_SM_CMD_DATA_POLARITY] = (uint64_t)ch->polarity;
  }
}

static int32_t saturate(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return (int32_t)value;
}

static int32_t negate(int32_t value) {
  return value == INT32_MIN ? INT32_MAX : -value;
}

// Returns 1 when the dump completed a symbol
static int add_symbol(model_t *m, int channel, const dump_t *d) {
  chan_t *ch = &m->chan[channel];
  if (!ch->set.symbols || !d->field[BZ_SM_DUMP_DATA_END] ||
      !d->field[BZ_SM_DUMP_DATA_WIPED])
    return 0;
  ch->sum_i += d->sums[1][0];
  ch->sum_q += d->sums[1][1];
  ch->sum_periods += (int)d->field[BZ_SM_DUMP_DATA_LENGTH];
  if (d->field[BZ_SM_DUMP_COASTED]) ch->sum_coasted = 1;
  if (ch->sum_periods < ch->set.symbol_periods) return 0;

  int32_t i = saturate(ch->sum_i);
  int32_t q = saturate(ch->sum_q);
  int32_t out_i = i, out_q = q;
  switch (ch->set.rotation) {
    case 1: out_i = negate(q); out_q = i; break;
    case 2: out_i = negate(i); out_q = negate(q); break;
    case 3: out_i = q; out_q = negate(i); break;
    default: break;
  }
  memset(m->symbol, 0, sizeof(m->symbol));
  m->symbol[BZ_SM_SYM_CHANNEL] = (uint64_t)channel;
  m->symbol[BZ_SM_SYM_GENERATION] = (uint64_t)ch->generation;
  m->symbol[BZ_SM_SYM_POLARITY] = (uint64_t)ch->polarity;
  m->symbol[BZ_SM_SYM_COASTED] = (uint64_t)ch->sum_coasted;
  m->symbol[BZ_SM_SYM_COUNT] = ch->symbol_count & 0xFFFFu;
  m->symbol[BZ_SM_SYM_END_INDEX] = d->field[BZ_SM_DUMP_END_INDEX];
  m->symbol[BZ_SM_SYM_I] = (uint32_t)out_i;
  m->symbol[BZ_SM_SYM_Q] = (uint32_t)out_q;
  ch->symbol_count++;
  if (ch->symbols_made != UINT32_MAX) ch->symbols_made++;
  clear_symbol(ch);
  return 1;
}

static void enter_synced(chan_t *ch) {
  ch->state = BZ_SM_SYNCED;
  ch->mismatches = 0;
  clear_symbol(ch);
}

// Dumps before the outcome period are not yet the outcome
static int before_outcome(const chan_t *ch, uint32_t period) {
  return (int32_t)(period - ch->outcome_period) < 0;
}

static void pilot_search(chan_t *ch, int sign) {
  shift_history(ch, sign);
  ch->pilot_index = (ch->pilot_index + 1 >= ch->secondary_length)
                        ? 0
                        : ch->pilot_index + 1;
  if (ch->state == BZ_SM_SEARCH) {
    if (ch->secondary_length == 0 || ch->history_bits < ch->secondary_length)
      return;
    int polarity = compare(ch);
    if (polarity < 0) return;
    ch->polarity = polarity;
    ch->pilot_index = ch->secondary_length - 1;
    ch->since_match = 0;
    ch->confirmations = 0;
    ch->state = (ch->set.confirm == 0) ? BZ_SM_ALIGN : BZ_SM_CONFIRM;
    return;
  }
  // CONFIRM: one compare a pattern period
  if (++ch->since_match < ch->secondary_length) return;
  ch->since_match = 0;
  if (compare(ch) != ch->polarity) {
    ch->state = BZ_SM_SEARCH;
    return;
  }
  if (++ch->confirmations >= ch->set.confirm) ch->state = BZ_SM_ALIGN;
}

static void bit_search(chan_t *ch, int sign) {
  int offset = ch->offset;
  if (ch->have_sign && sign != ch->last_sign && ch->counts[offset] < 255)
    ch->counts[offset]++;
  ch->have_sign = 1;
  ch->last_sign = sign;
  ch->offset = (offset + 1 >= ch->set.bit_periods) ? 0 : offset + 1;
  if (++ch->search_dumps < ch->set.bit_count * ch->set.bit_periods) return;

  int best = 0, best_offset = 0, runner_up = 0;
  for (int k = 0; k < ch->set.bit_periods; k++)
    if (ch->counts[k] > best) {
      best = ch->counts[k];
      best_offset = k;
    }
  for (int k = 0; k < ch->set.bit_periods; k++)
    if (k != best_offset && ch->counts[k] > runner_up) runner_up = ch->counts[k];
  ch->bit_offset = best_offset;
  ch->metric = best;
  ch->search_dumps = 0;
  memset(ch->counts, 0, sizeof(ch->counts));
  if (best > 0 && 4 * best > ch->set.bit_factor * runner_up) ch->state = BZ_SM_ALIGN;
}

static int synced_dump(model_t *m, int channel, const dump_t *d) {
  chan_t *ch = &m->chan[channel];
  int out = add_symbol(m, channel, d) ? BZ_SM_OUT_SYMBOL : 0;
  if (ch->set.mode != BZ_SM_MODE_PILOT || ch->set.loss == 0) return out;
  if (!d->field[BZ_SM_DUMP_PILOT_END] || !d->field[BZ_SM_DUMP_PILOT_WIPED] ||
      d->field[BZ_SM_DUMP_COASTED])
    return out;
  if (d->sums[5][0] >= 0) {
    ch->mismatches = 0;
    return out;
  }
  if (++ch->mismatches < ch->set.loss) return out;
  issue(m, channel, d->field[BZ_SM_DUMP_END_INDEX], 1);
  ch->outcome_period = (uint32_t)d->field[BZ_SM_DUMP_PERIOD] + 2u;
  ch->state = BZ_SM_LOSING;
  ch->lost = 1;
  return out | BZ_SM_OUT_CMD | BZ_SM_OUT_LOST;
}

int bz_sm_dump(void *handle) {
  model_t *m = (model_t *)handle;
  const dump_t *d = &m->dump;
  int channel = (int)d->field[BZ_SM_DUMP_CHANNEL];
  if (channel < 0 || channel >= m->num_chans) return 0;
  chan_t *ch = &m->chan[channel];
  if (ch->state == BZ_SM_IDLE || (int)d->field[BZ_SM_DUMP_GENERATION] != ch->generation)
    return 0;

  uint32_t period = (uint32_t)d->field[BZ_SM_DUMP_PERIOD];
  int consecutive = !ch->have_period || period == ch->last_period + 1u;
  int wiped = d->field[BZ_SM_DUMP_DATA_WIPED] || d->field[BZ_SM_DUMP_PILOT_WIPED];
  ch->have_period = 1;
  ch->last_period = period;

  // Outcomes of an issued command, and a host SYNC during a search
  int entering = ch->state != BZ_SM_SYNCED;
  switch (ch->state) {
    // A dump that ends the wait without wipe-off is not used for the search
    case BZ_SM_PENDING:
    case BZ_SM_LOSING:
      if (before_outcome(ch, period)) return 0;
      if (!wiped) {
        clear_search(ch);
        ch->state = BZ_SM_SEARCH;
        return 0;
      }
      enter_synced(ch);
      break;
    // A host SYNC during a search gives polarity 0
    case BZ_SM_SEARCH:
    case BZ_SM_CONFIRM:
    case BZ_SM_ALIGN:
      if (wiped) {
        enter_synced(ch);
        ch->polarity = 0;
      }
      break;
    default:
      break;
  }

  if (ch->state == BZ_SM_SYNCED) {
    if (m->option_entry_unused && entering) return 0;
    return synced_dump(m, channel, d);
  }

  // Searches take single periods in an unbroken row
  if (d->field[BZ_SM_DUMP_COASTED] != 0 || !consecutive) {
    clear_search(ch);
    ch->state = BZ_SM_SEARCH;
    return 0;
  }

  int pilot = ch->set.mode == BZ_SM_MODE_PILOT;
  int sign = pilot ? d->sums[5][0] < 0 : d->sums[1][0] < 0;

  if (ch->state == BZ_SM_ALIGN) {
    int first_of_symbol;
    if (pilot) {
      int length = ch->secondary_length;
      ch->pilot_index = (ch->pilot_index + 1 >= length) ? 0 : ch->pilot_index + 1;
      first_of_symbol = ch->pilot_index == (length >= 2 ? length - 2 : 0);
    } else {
      int periods = ch->set.bit_periods;
      int offset = ch->offset;
      ch->offset = (offset + 1 >= periods) ? 0 : offset + 1;
      first_of_symbol = offset == (ch->bit_offset + periods - 2) % periods;
    }
    if (!first_of_symbol) return 0;
    issue(m, channel, d->field[BZ_SM_DUMP_END_INDEX], 0);
    ch->outcome_period = period + 2u;
    ch->state = BZ_SM_PENDING;
    return BZ_SM_OUT_CMD;
  }

  if (pilot) pilot_search(ch, sign);
  else bit_search(ch, sign);
  return 0;
}

uint64_t bz_sm_cmd(void *handle, int field) {
  model_t *m = (model_t *)handle;
  return (field >= 0 && field < 8) ? m->cmd[field] : 0;
}

uint64_t bz_sm_symbol(void *handle, int field) {
  model_t *m = (model_t *)handle;
  return (field >= 0 && field < 8) ? m->symbol[field] : 0;
}

uint32_t bz_sm_status(void *handle, int channel, int field) {
  model_t *m = (model_t *)handle;
  if (channel < 0 || channel >= m->num_chans) return 0;
  const chan_t *ch = &m->chan[channel];
  switch (field) {
    case BZ_SM_ST_STATE: return (uint32_t)ch->state;
    case BZ_SM_ST_LOST: return (uint32_t)ch->lost;
    case BZ_SM_ST_POLARITY: return (uint32_t)ch->polarity;
    case BZ_SM_ST_BIT_OFFSET: return (uint32_t)ch->bit_offset;
    case BZ_SM_ST_METRIC: return (uint32_t)ch->metric;
    case BZ_SM_ST_SYMBOLS: return ch->symbols_made;
    case BZ_SM_ST_SECONDARY_LENGTH: return (uint32_t)ch->secondary_length;
    default: return 0;
  }
}
