// Reference models of the loop processor: discriminators, filters, locks, C/N0
#include "bz_loop_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define NUM_WORDS 16
#define NORM_BITS 14
#define CORDIC_STEPS 14
#define APPLY_DELAY 128
#define CN0_FLOOR (-32768)
#define CN0_CEILING 32767
#define LOCK_START 0xFFFFFFu
#define CODE_RATE_MAX ((1ll << 39) - 1)
#define COUNTER_MAX 0xFFFFFFFFu
#define COASTED_SATURATED 255u
#define CN0_HEADROOM 5
#define CN0_WINDOWS_MAX 31
#define CN0_DOF_VALID 12
#define POWER_MAX 0x7FFFFFFFll
#define POWER_FIELD_BITS 20
#define POWER_SUM_BITS 18
#define GEN_MASK 0xFu
#define TWO_PI 6.28318530717958647692

// Defined bits of each settings word, reserved bits read as 0
static const uint32_t settings_mask[BZ_LM_NUM_SETTINGS] = {
    0x007FFFFFu, 0x1F01FFFFu, 0x1F01FFFFu, 0x1F01FFFFu,
    0x1F01FFFFu, 0x1F01FFFFu, 0x1F01FFFFu, 0x1F01FFFFu,
    0x0003FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0000FFFFu};

static const int cordic_angle[CORDIC_STEPS] = {
    8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

static const int lg_table[32] = {
    0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
    109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
    193, 200, 207, 213, 220, 226, 232, 238, 244, 250};

// Bit helpers

static int64_t asr(int64_t value, int shift) {
  if (value >= 0) {
    return value >> shift;
  }
  return ~((~value) >> shift);
}

static int64_t wrap_signed(int64_t value, int bits) {
  uint64_t mask = (1ull << bits) - 1;
  uint64_t sign = 1ull << (bits - 1);
  uint64_t field = (uint64_t)value & mask;
  return (int64_t)(field ^ sign) - (int64_t)sign;
}

static int64_t shl(int64_t value, int shift) {
  return (int64_t)((uint64_t)value << shift);
}

static int bit_length(uint64_t value) {
  int bits = 0;
  while (value != 0) {
    bits++;
    value >>= 1;
  }
  return bits;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  if (value < low) {
    return low;
  }
  if (value > high) {
    return high;
  }
  return value;
}

static uint64_t magnitude(int64_t value) {
  return value < 0 ? (uint64_t)0 - (uint64_t)value : (uint64_t)value;
}

static uint32_t saturating_add(uint32_t count) {
  return count == COUNTER_MAX ? count : count + 1;
}

// Arithmetic blocks

int bz_lm_norm_shift(unsigned long long largest) {
  int shift = bit_length(largest) - NORM_BITS;
  return shift > 0 ? shift : 0;
}

typedef struct {
  int magnitude;
  int atan;
  int atan2;
} cordic_t;

static cordic_t cordic(int x, int y) {
  cordic_t out;
  int flip = x < 0;
  int64_t cx = flip ? -(int64_t)x : x;
  int64_t cy = flip ? -(int64_t)y : y;
  int64_t z = 0;

  for (int i = 0; i < CORDIC_STEPS; i++) {
    int64_t next_x;
    int64_t next_y;
    if (cy >= 0) {
      next_x = cx + asr(cy, i);
      next_y = cy - asr(cx, i);
      z += cordic_angle[i];
    } else {
      next_x = cx - asr(cy, i);
      next_y = cy + asr(cx, i);
      z -= cordic_angle[i];
    }
    cx = wrap_signed(next_x, 18);
    cy = wrap_signed(next_y, 18);
    z = wrap_signed(z, 16);
  }

  out.magnitude = (int)cx;
  out.atan = (int)z;
  out.atan2 = (int)wrap_signed(flip ? z + 32768 : z, 16);
  return out;
}

int bz_lm_cordic(int x, int y, int what) {
  cordic_t result = cordic(x, y);
  if (what == 0) {
    return result.magnitude;
  }
  return what == 1 ? result.atan : result.atan2;
}

int bz_lm_div(long long numerator, unsigned long long denominator) {
  uint64_t size = magnitude(numerator);
  int64_t quotient;
  if (denominator == 0) {
    return 0;
  }
  if (size >= denominator) {
    quotient = 32767;
  } else {
    quotient = (int64_t)((size << 15) / denominator);
  }
  return (int)(numerator < 0 ? -quotient : quotient);
}

int bz_lm_lg(unsigned long long x) {
  int lead = bit_length(x) - 1;
  int fraction;
  if (x == 0) {
    return 0;
  }
  if (lead >= 5) {
    fraction = (int)((x >> (lead - 5)) & 31);
  } else {
    fraction = (int)((x << (5 - lead)) & 31);
  }
  return 256 * lead + lg_table[fraction];
}

// Settings

typedef struct {
  uint32_t gain;
  int shift;
} gain_t;

typedef struct {
  int enable;
  int pilot;
  int code_disc;
  int pll_third;
  int fll_enable;
  int dll_second;
  int carrier_aiding;
  int lock_k;
  int cn0_k;
  int cn0_m;
  int cn0_bit;
  gain_t pll_k1, pll_k2, pll_k3, fll_k1, fll_k2, dll_k1, dll_k2;
  uint32_t aid_ratio;
  int32_t ext_aiding;
  uint32_t phase_thresh;
  uint32_t freq_thresh;
  int32_t cn0_thresh;
} settings_t;

static gain_t decode_gain(uint32_t word) {
  gain_t gain;
  gain.gain = word & 0x1FFFFu;
  gain.shift = (int)((word >> 24) & 0x1F);
  return gain;
}

static settings_t decode_settings(const uint32_t *words) {
  settings_t set;
  uint32_t ctrl = words[BZ_LM_REG_LOOP_CTRL];
  set.enable = (ctrl & BZ_LM_CTRL_ENABLE) != 0;
  set.pilot = (ctrl & BZ_LM_CTRL_PILOT) != 0;
  set.code_disc = (int)((ctrl >> BZ_LM_CTRL_CODE_DISC_SHIFT) & 3);
  set.pll_third = (ctrl & BZ_LM_CTRL_PLL_THIRD) != 0;
  set.fll_enable = (ctrl & BZ_LM_CTRL_FLL_EN) != 0;
  set.dll_second = (ctrl & BZ_LM_CTRL_DLL_SECOND) != 0;
  set.carrier_aiding = (ctrl & BZ_LM_CTRL_CARRIER_AIDING) != 0;
  set.lock_k = (int)((ctrl >> BZ_LM_CTRL_LOCK_K_SHIFT) & 0xF);
  set.cn0_k = (int)((ctrl >> BZ_LM_CTRL_CN0_K_SHIFT) & 0xF);
  set.cn0_m = (int)((ctrl >> BZ_LM_CTRL_CN0_M_SHIFT) & 3);
  set.cn0_bit = (int)((ctrl >> BZ_LM_CTRL_CN0_BIT_SHIFT) & 0x1F);
  set.pll_k1 = decode_gain(words[BZ_LM_REG_PLL_K1]);
  set.pll_k2 = decode_gain(words[BZ_LM_REG_PLL_K2]);
  set.pll_k3 = decode_gain(words[BZ_LM_REG_PLL_K3]);
  set.fll_k1 = decode_gain(words[BZ_LM_REG_FLL_K1]);
  set.fll_k2 = decode_gain(words[BZ_LM_REG_FLL_K2]);
  set.dll_k1 = decode_gain(words[BZ_LM_REG_DLL_K1]);
  set.dll_k2 = decode_gain(words[BZ_LM_REG_DLL_K2]);
  set.aid_ratio = words[BZ_LM_REG_AID_RATIO] & 0x3FFFFu;
  set.ext_aiding = (int32_t)words[BZ_LM_REG_EXT_AIDING];
  set.phase_thresh = words[BZ_LM_REG_LOCK_THRESH] & 0xFFFFu;
  set.freq_thresh = words[BZ_LM_REG_LOCK_THRESH] >> 16;
  set.cn0_thresh = (int32_t)(int16_t)(words[BZ_LM_REG_CN0_THRESH] & 0xFFFFu);
  return set;
}

static int64_t term(gain_t gain, int64_t error) {
  return shl((int64_t)gain.gain * error, gain.shift);
}

// Dump record as the bench gives it

typedef struct {
  uint64_t field[BZ_LM_NUM_DUMP_FIELDS];
  int32_t sum[BZ_LM_NUM_TAPS][2];
} dump_t;

typedef struct {
  int ended;
  int length;
  int wiped;
} component_t;

// A saturated count hides the coasted share, so it always holds
static int coast_held(const dump_t *dump, uint32_t end_low, uint32_t last_end) {
  uint32_t coasted = (uint32_t)dump->field[BZ_LM_DUMP_COASTED];
  return coasted >= COASTED_SATURATED || 256u * coasted > end_low - last_end;
}

// Position within a data bit, moved by every loop dump, held or not
static void bit_step(int *position, const settings_t *set, component_t comp,
                     int *inside_bit, int *bit_start) {
  *inside_bit = !set->pilot && comp.wiped && comp.length < set->cn0_bit;
  *bit_start = *position == 0;
  if (!set->pilot && comp.wiped && *position + comp.length < set->cn0_bit) {
    *position += comp.length;
  } else {
    *position = 0;
  }
}

static component_t loop_component(const dump_t *dump, int pilot) {
  component_t comp;
  if (pilot) {
    comp.ended = (int)dump->field[BZ_LM_DUMP_PILOT_END];
    comp.length = (int)dump->field[BZ_LM_DUMP_PILOT_LENGTH];
    comp.wiped = (int)dump->field[BZ_LM_DUMP_PILOT_WIPED];
  } else {
    comp.ended = (int)dump->field[BZ_LM_DUMP_DATA_END];
    comp.length = (int)dump->field[BZ_LM_DUMP_DATA_LENGTH];
    comp.wiped = (int)dump->field[BZ_LM_DUMP_DATA_WIPED];
  }
  return comp;
}

// Bit-exact channel state

typedef struct {
  uint32_t staged[BZ_LM_NUM_SETTINGS];
  uint32_t active[BZ_LM_NUM_SETTINGS];

  int64_t f;
  int64_t h;
  int64_t d;
  int32_t w0;
  int64_t r0;
  uint32_t last_end;
  int generation;

  int hist_valid;
  int hist_i, hist_q;
  int hist_length, hist_wiped, hist_generation, hist_pilot;

  uint32_t lp_phase, lp_freq;

  int window_count, window_shift;
  int64_t window_i, window_q, window_narrow, window_power;
  uint32_t filter_a, filter_b;
  int windows;
  int bit_position;

  int cn0, cn0_valid;
  int phase_lock, freq_lock, code_lock;
  uint64_t status_end;
  int started, end_valid;

  int rate_valid;
  uint32_t rate;
  uint64_t code_rate;
  uint32_t code_rate_hold;
} channel_t;

typedef struct {
  int num_chans;
  channel_t *chan;
  uint32_t updates, held, lock_lost;

  dump_t dump;
  uint64_t update[5];
  int64_t disc[7];
  int last_lock_lost;
} model_t;

static void clear_status(channel_t *ch) {
  ch->cn0 = CN0_FLOOR;
  ch->cn0_valid = 0;
  ch->phase_lock = 0;
  ch->freq_lock = 0;
  ch->code_lock = 0;
  ch->end_valid = 0;
}

static void clear_window(channel_t *ch) {
  ch->window_count = 0;
  ch->window_shift = 0;
  ch->window_i = 0;
  ch->window_q = 0;
  ch->window_narrow = 0;
  ch->window_power = 0;
}

void *bz_lm_new(int num_chans) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  m->num_chans = num_chans;
  m->chan = (channel_t *)calloc((size_t)num_chans, sizeof(channel_t));
  bz_lm_reset(m);
  return m;
}

void bz_lm_free(void *handle) {
  model_t *m = (model_t *)handle;
  free(m->chan);
  free(m);
}

void bz_lm_reset(void *handle) {
  model_t *m = (model_t *)handle;
  memset(m->chan, 0, sizeof(channel_t) * (size_t)m->num_chans);
  for (int c = 0; c < m->num_chans; c++) {
    m->chan[c].lp_phase = LOCK_START;
    m->chan[c].lp_freq = LOCK_START;
    clear_status(&m->chan[c]);
  }
  m->updates = 0;
  m->held = 0;
  m->lock_lost = 0;
  memset(&m->dump, 0, sizeof(m->dump));
}

// Host accesses

static channel_t *decode_channel(model_t *m, unsigned address, int *word) {
  unsigned offset = address & 0xFFFFCu;
  unsigned channel;
  if (offset < BZ_LM_CHAN_BASE || offset >= BZ_LM_CHAN_BASE + 0x1000u) {
    return NULL;
  }
  channel = (offset - BZ_LM_CHAN_BASE) / BZ_LM_CHAN_STRIDE;
  if ((int)channel >= m->num_chans) {
    return NULL;
  }
  *word = (int)((offset % BZ_LM_CHAN_STRIDE) / 4);
  return &m->chan[channel];
}

int bz_lm_write(void *handle, unsigned address, unsigned data, int strobe,
                int pending) {
  model_t *m = (model_t *)handle;
  int word = 0;
  channel_t *ch = decode_channel(m, address, &word);
  uint32_t bytes = 0;
  if (ch == NULL || word >= BZ_LM_NUM_SETTINGS || pending) {
    return 1;
  }
  for (int b = 0; b < 4; b++) {
    if ((strobe >> b) & 1) {
      bytes |= 0xFFu << (8 * b);
    }
  }
  ch->staged[word] = (ch->staged[word] & ~bytes) | (data & bytes);
  ch->staged[word] &= settings_mask[word];
  return 0;
}

int bz_lm_read(void *handle, unsigned address, unsigned *data) {
  model_t *m = (model_t *)handle;
  unsigned offset = address & 0xFFFFCu;
  int word = 0;
  channel_t *ch;
  *data = 0;

  if (offset >= BZ_LM_GLOBAL_BASE && offset < BZ_LM_GLOBAL_BASE + 0x100u) {
    switch (offset - BZ_LM_GLOBAL_BASE) {
      case 0x0:
        *data = m->updates;
        return 0;
      case 0x4:
        *data = m->held;
        return 0;
      case 0x8:
        *data = m->lock_lost;
        return 0;
      default:
        return 1;
    }
  }

  ch = decode_channel(m, address, &word);
  if (ch == NULL) {
    return 1;
  }
  if (word < BZ_LM_NUM_SETTINGS) {
    *data = ch->staged[word];
    return 0;
  }
  switch (word) {
    case BZ_LM_REG_LOOP_STATUS:
      *data = (uint32_t)ch->phase_lock | ((uint32_t)ch->freq_lock << 1) |
              ((uint32_t)ch->code_lock << 2) |
              ((uint32_t)ch->cn0_valid << 3) |
              (((uint32_t)ch->cn0 & 0xFFFFu) << 16);
      break;
    case BZ_LM_REG_LOOP_RATE:
      *data = ch->rate;
      break;
    case BZ_LM_REG_LOOP_CODE_RATE_LO:
      *data = (uint32_t)ch->code_rate;
      ch->code_rate_hold = (uint32_t)(ch->code_rate >> 32) & 0xFFu;
      break;
    default:
      *data = ch->code_rate_hold;
      break;
  }
  return 0;
}

// Jobs

void bz_lm_job(void *handle, int channel, int start, int stop, int settings,
               int generation, unsigned rate, unsigned long long code_rate,
               unsigned long long block) {
  model_t *m = (model_t *)handle;
  channel_t *ch = &m->chan[channel];

  if (start || settings) {
    memcpy(ch->active, ch->staged, sizeof(ch->active));
  }

  if (start) {
    ch->w0 = (int32_t)rate;
    ch->r0 = (int64_t)(code_rate & ((1ull << 40) - 1));
    ch->f = shl(ch->w0, 32);
    ch->h = 0;
    ch->d = 0;
    ch->last_end = (uint32_t)(block * 64);
    ch->generation = generation;
    ch->hist_valid = 0;
    ch->lp_phase = LOCK_START;
    ch->lp_freq = LOCK_START;
    clear_window(ch);
    ch->filter_a = 0;
    ch->filter_b = 0;
    ch->windows = 0;
    ch->bit_position = 0;
    clear_status(ch);
    ch->started = 1;
    ch->rate_valid = 0;
  }

  if (stop) {
    clear_status(ch);
  }

  if (start || stop) {
    ch->status_end = block * 64;
    ch->end_valid = 1;
  }
}

void bz_lm_rates(void *handle, int channel, unsigned rate,
                 unsigned long long code_rate) {
  model_t *m = (model_t *)handle;
  channel_t *ch = &m->chan[channel];

  ch->w0 = (int32_t)rate;
  ch->r0 = (int64_t)(code_rate & ((1ull << 40) - 1));
  ch->f = shl(ch->w0, 32);
  ch->h = 0;
  ch->d = 0;
  ch->hist_valid = 0;
}

// Dumps

void bz_lm_dump_field(void *handle, int field, unsigned long long value) {
  model_t *m = (model_t *)handle;
  m->dump.field[field] = value;
}

void bz_lm_dump_sum(void *handle, int tap, int iq, unsigned value) {
  model_t *m = (model_t *)handle;
  m->dump.sum[tap][iq] = (int32_t)value;
}

typedef struct {
  int shift;
  int e_code;
  int e_phase;
  int freq_valid;
  int e_freq;
  int prompt_i, prompt_q;
  int inside_bit, bit_start;
} disc_t;

// Normalized taps: very early, early, prompt, late, very late
enum { VE = 0, E = 1, P = 2, LT = 3, VL = 4 };

static disc_t discriminate(channel_t *ch, const settings_t *set,
                           const dump_t *dump, component_t comp) {
  static const int pilot_taps[5] = {
      BZ_LM_TAP_PILOT_VERY_EARLY, BZ_LM_TAP_PILOT_EARLY,
      BZ_LM_TAP_PILOT_PROMPT, BZ_LM_TAP_PILOT_LATE,
      BZ_LM_TAP_PILOT_VERY_LATE};
  static const int data_taps[5] = {-1, BZ_LM_TAP_DATA_EARLY,
                                   BZ_LM_TAP_DATA_PROMPT, BZ_LM_TAP_DATA_LATE,
                                   -1};
  const int *taps = set->pilot ? pilot_taps : data_taps;
  int norm[5][2];
  int mag[5];
  uint64_t largest = 0;
  int pilot_atan;
  disc_t out;
  memset(&out, 0, sizeof(out));
  memset(norm, 0, sizeof(norm));
  memset(mag, 0, sizeof(mag));

  // Normalization
  for (int t = 0; t < 5; t++) {
    if (taps[t] < 0) {
      continue;
    }
    for (int k = 0; k < 2; k++) {
      uint64_t size = magnitude(dump->sum[taps[t]][k]);
      if (size > largest) {
        largest = size;
      }
    }
  }
  out.shift = bz_lm_norm_shift(largest);
  for (int t = 0; t < 5; t++) {
    if (taps[t] < 0) {
      continue;
    }
    for (int k = 0; k < 2; k++) {
      norm[t][k] = (int)asr(dump->sum[taps[t]][k], out.shift);
    }
    mag[t] = cordic(norm[t][0], norm[t][1]).magnitude;
  }
  out.prompt_i = norm[P][0];
  out.prompt_q = norm[P][1];

  // Code discriminator
  if (set->code_disc == 1 && set->pilot) {
    out.e_code = bz_lm_div(2 * ((int64_t)mag[E] - mag[LT]) -
                               ((int64_t)mag[VE] - mag[VL]),
                           (uint64_t)(2 * (int64_t)mag[P]));
  } else if (set->code_disc == 2) {
    int64_t n = ((int64_t)norm[E][0] - norm[LT][0]) * norm[P][0] +
                ((int64_t)norm[E][1] - norm[LT][1]) * norm[P][1];
    int64_t d = (int64_t)norm[P][0] * norm[P][0] +
                (int64_t)norm[P][1] * norm[P][1];
    out.e_code = bz_lm_div(n, (uint64_t)d);
  } else {
    out.e_code = bz_lm_div((int64_t)mag[E] - mag[LT],
                           (uint64_t)((int64_t)mag[E] + mag[LT]));
  }

  // Phase discriminator
  pilot_atan = set->pilot && comp.wiped;
  {
    cordic_t prompt = cordic(out.prompt_i, out.prompt_q);
    out.e_phase = pilot_atan ? prompt.atan2 : prompt.atan;
  }

  // FLL discriminator and history
  out.freq_valid = ch->hist_valid && ch->hist_length == comp.length &&
                   ch->hist_wiped == comp.wiped &&
                   ch->hist_pilot == set->pilot &&
                   ch->hist_generation ==
                       (int)dump->field[BZ_LM_DUMP_GENERATION];
  if (out.freq_valid) {
    int64_t cross = (int64_t)ch->hist_i * out.prompt_q -
                    (int64_t)ch->hist_q * out.prompt_i;
    int64_t dot = (int64_t)ch->hist_i * out.prompt_i +
                  (int64_t)ch->hist_q * out.prompt_q;
    uint64_t size = magnitude(cross) > magnitude(dot) ? magnitude(cross)
                                                      : magnitude(dot);
    int shift = bz_lm_norm_shift(size);
    cordic_t turn = cordic((int)asr(dot, shift), (int)asr(cross, shift));
    out.e_freq = pilot_atan ? turn.atan2 : turn.atan;
  }
  ch->hist_valid = 1;
  ch->hist_i = out.prompt_i;
  ch->hist_q = out.prompt_q;
  ch->hist_length = comp.length;
  ch->hist_wiped = comp.wiped;
  ch->hist_pilot = set->pilot;
  ch->hist_generation = (int)dump->field[BZ_LM_DUMP_GENERATION];

  bit_step(&ch->bit_position, set, comp, &out.inside_bit, &out.bit_start);
  return out;
}

static uint32_t lock_filter(uint32_t state, int error, int k) {
  int64_t target = (int64_t)magnitude(error) << 8;
  int64_t step = asr(wrap_signed(target - (int64_t)state, 25), k);
  return (uint32_t)(((int64_t)state + step) & 0xFFFFFF);
}

static int64_t cn0_scale(int value, int window_shift, int shift) {
  int64_t scaled;
  if (window_shift > shift) {
    scaled = asr((int64_t)value + ((int64_t)1 << (window_shift - shift - 1)),
                 window_shift - shift);
  } else if (window_shift == shift) {
    scaled = value;
  } else {
    scaled = shl(value, shift - window_shift);
  }
  return clamp64(scaled, -1024, 1023);
}

// Candidate estimate 10 log10(u / v) in 1/256 dB
static int cn0_ratio(int64_t u, int64_t v) {
  if (u <= 0) {
    return CN0_FLOOR;
  }
  if (v <= 0) {
    return CN0_CEILING;
  }
  return (int)asr(((int64_t)bz_lm_lg((uint64_t)u) -
                   bz_lm_lg((uint64_t)v)) * 771, 8);
}

// Window shift of a dump of two or more periods, from its wideband power
static int power_shift(uint64_t wb) {
  int bits = bit_length(wb);
  return bits > POWER_FIELD_BITS ? (bits - (POWER_FIELD_BITS - 1)) >> 1 : 0;
}

static int64_t power_round(int64_t value, int shift) {
  int64_t low = -((int64_t)1 << (POWER_SUM_BITS - 1));
  int64_t high = ((int64_t)1 << (POWER_SUM_BITS - 1)) - 1;
  if (shift > 0) {
    value = asr(value + ((int64_t)1 << (shift - 1)), shift);
  }
  return clamp64(value, low, high);
}

static int64_t power_add(int64_t sum, uint64_t term) {
  uint64_t total = (uint64_t)sum + term;
  return total > (uint64_t)POWER_MAX ? POWER_MAX : (int64_t)total;
}

static void cn0_add_periods(channel_t *ch, const dump_t *dump, int pilot) {
  int64_t sum_i = wrap_signed(
      (int64_t)dump->field[pilot ? BZ_LM_DUMP_PILOT_NI : BZ_LM_DUMP_DATA_NI],
      23);
  int64_t sum_q = wrap_signed(
      (int64_t)dump->field[pilot ? BZ_LM_DUMP_PILOT_NQ : BZ_LM_DUMP_DATA_NQ],
      23);
  uint64_t wb =
      dump->field[pilot ? BZ_LM_DUMP_PILOT_WB : BZ_LM_DUMP_DATA_WB] &
      ((1ull << 40) - 1);
  int shift;
  int64_t ni, nq;
  uint64_t w;

  if (ch->window_count == 0) {
    ch->window_shift = power_shift(wb);
  }
  shift = ch->window_shift;
  ni = power_round(sum_i, shift);
  nq = power_round(sum_q, shift);
  w = shift > 0 ? (wb + (1ull << (2 * shift - 1))) >> (2 * shift) : wb;
  ch->window_narrow = power_add(ch->window_narrow, (uint64_t)(ni * ni));
  ch->window_narrow = power_add(ch->window_narrow, (uint64_t)(nq * nq));
  ch->window_power = power_add(ch->window_power, w);
}

static void cn0_add_prompt(channel_t *ch, const settings_t *set,
                           const disc_t *disc, component_t comp) {
  int64_t qi, qq, sign;
  if (ch->window_count == 0) {
    ch->window_shift = disc->shift + CN0_HEADROOM;
  }
  qi = cn0_scale(disc->prompt_i, ch->window_shift, disc->shift);
  qq = cn0_scale(disc->prompt_q, ch->window_shift, disc->shift);

  // Neither a wiped pilot nor a dump inside a data bit has sign flips
  if ((set->pilot && comp.wiped) || disc->inside_bit) {
    sign = 1;
  } else {
    sign = qi < 0 ? -1 : 1;
  }
  ch->window_i = wrap_signed(ch->window_i + sign * qi, 18);
  ch->window_q = wrap_signed(ch->window_q + sign * qq, 18);
  ch->window_power = (int64_t)(uint32_t)(ch->window_power + qi * qi + qq * qq);
}

static void cn0_step(channel_t *ch, const settings_t *set, const disc_t *disc,
                     component_t comp, const dump_t *dump) {
  int window = 1 << (set->cn0_m + 1);
  int periods = comp.length >= 2;

  if (!disc->freq_valid) {
    clear_window(ch);
    ch->filter_a = 0;
    ch->filter_b = 0;
    ch->windows = 0;
    ch->cn0_valid = 0;
  }
  if (!periods && disc->inside_bit && disc->bit_start) {
    clear_window(ch);
  }

  // A coasted block would read as a fade
  if (dump->field[BZ_LM_DUMP_COASTED] != 0) {
    return;
  }

  if (periods) {
    cn0_add_periods(ch, dump, set->pilot);
  } else {
    cn0_add_prompt(ch, set, disc, comp);
  }
  ch->window_count++;

  if (ch->window_count >= window) {
    int64_t nbp = periods ? ch->window_narrow
                          : ch->window_i * ch->window_i +
                                ch->window_q * ch->window_q;
    int64_t a = (int64_t)ch->filter_a + asr(nbp - (int64_t)ch->filter_a,
                                            set->cn0_k);
    int64_t b = (int64_t)ch->filter_b +
                asr(ch->window_power - (int64_t)ch->filter_b, set->cn0_k);
    int64_t factor = periods ? comp.length : window;
    int candidate;
    ch->filter_a = (uint32_t)a;
    ch->filter_b = (uint32_t)b;
    candidate = cn0_ratio((int64_t)ch->filter_a - (int64_t)ch->filter_b,
                          factor * ch->filter_b - (int64_t)ch->filter_a);
    if (ch->windows < CN0_WINDOWS_MAX) {
      ch->windows++;
    }
    if (periods) {
      int64_t reach = ((int64_t)1 << (set->cn0_k + 1)) - 1;
      int64_t held = ch->windows < reach ? ch->windows : reach;
      if ((int64_t)(comp.length - 1) * window * held >= CN0_DOF_VALID) {
        ch->cn0_valid = 1;
      }
      if (ch->cn0_valid) {
        ch->cn0 = candidate;
      }
    } else {
      ch->cn0 = candidate;
      ch->cn0_valid = 1;
    }
    clear_window(ch);
  }
}

int bz_lm_dump(void *handle) {
  model_t *m = (model_t *)handle;
  const dump_t *dump = &m->dump;
  int channel = (int)dump->field[BZ_LM_DUMP_CHANNEL];
  channel_t *ch = &m->chan[channel];
  settings_t set = decode_settings(ch->active);
  component_t comp = loop_component(dump, set.pilot);
  uint32_t end_low = (uint32_t)dump->field[BZ_LM_DUMP_END_INDEX];
  disc_t disc;
  int f_on;
  int64_t h_next, f_next, d_next, rl, aid, r;
  int32_t w;
  int was_locked;

  m->last_lock_lost = 0;
  memset(m->update, 0, sizeof(m->update));
  memset(m->disc, 0, sizeof(m->disc));
  if (!set.enable || !comp.ended) {
    return BZ_LM_IGNORED;
  }
  if (((uint32_t)dump->field[BZ_LM_DUMP_GENERATION] & GEN_MASK) !=
      ((uint32_t)ch->generation & GEN_MASK)) {
    return BZ_LM_IGNORED;
  }

  disc = discriminate(ch, &set, dump, comp);
  m->disc[BZ_LM_DISC_SHIFT] = disc.shift;
  m->disc[BZ_LM_DISC_CODE] = disc.e_code;
  m->disc[BZ_LM_DISC_PHASE] = disc.e_phase;
  m->disc[BZ_LM_DISC_FREQ_VALID] = disc.freq_valid;
  m->disc[BZ_LM_DISC_FREQ] = disc.e_freq;
  m->disc[BZ_LM_DISC_PROMPT_I] = disc.prompt_i;
  m->disc[BZ_LM_DISC_PROMPT_Q] = disc.prompt_q;

  // Coasting
  if (coast_held(dump, end_low, ch->last_end)) {
    ch->last_end = end_low;
    ch->hist_valid = 0;
    m->held = saturating_add(m->held);
    return BZ_LM_HELD;
  }

  // Carrier filter
  f_on = set.fll_enable && disc.freq_valid;
  if (set.pll_third) {
    h_next = (int64_t)((uint64_t)ch->h +
                       (uint64_t)comp.length * (uint64_t)term(set.pll_k3, disc.e_phase) +
                       (uint64_t)(f_on * term(set.fll_k2, disc.e_freq)));
  } else {
    h_next = 0;
  }
  f_next = (int64_t)((uint64_t)ch->f +
                     (uint64_t)comp.length * (uint64_t)h_next +
                     (uint64_t)comp.length * (uint64_t)term(set.pll_k2, disc.e_phase) +
                     (uint64_t)(f_on * term(set.fll_k1, disc.e_freq)));
  w = (int32_t)(uint32_t)(
      (uint64_t)asr((int64_t)((uint64_t)f_next +
                              (uint64_t)term(set.pll_k1, disc.e_phase)),
                    32) +
      (uint64_t)(int64_t)set.ext_aiding);
  ch->h = h_next;
  ch->f = f_next;

  // Code filter
  if (set.dll_second) {
    d_next = (int64_t)((uint64_t)ch->d +
                       (uint64_t)comp.length * (uint64_t)term(set.dll_k2, disc.e_code));
  } else {
    d_next = 0;
  }
  rl = asr((int64_t)((uint64_t)d_next + (uint64_t)term(set.dll_k1, disc.e_code)),
           24);
  if (set.carrier_aiding) {
    int32_t offset = (int32_t)((uint32_t)w - (uint32_t)ch->w0);
    aid = asr((int64_t)offset * (int64_t)set.aid_ratio, 15);
  } else {
    aid = 0;
  }
  r = clamp64(ch->r0 + aid + rl, 0, CODE_RATE_MAX);
  ch->d = d_next;

  // Update
  m->update[BZ_LM_UPD_CHANNEL] = (uint64_t)channel;
  m->update[BZ_LM_UPD_GENERATION] = dump->field[BZ_LM_DUMP_GENERATION] & 0xF;
  m->update[BZ_LM_UPD_APPLY_INDEX] =
      dump->field[BZ_LM_DUMP_END_INDEX] + APPLY_DELAY;
  m->update[BZ_LM_UPD_RATE] = (uint32_t)w;
  m->update[BZ_LM_UPD_CODE_RATE] = (uint64_t)r;
  ch->rate = (uint32_t)w;
  ch->code_rate = (uint64_t)r;
  ch->rate_valid = 1;
  ch->last_end = end_low;
  m->updates = saturating_add(m->updates);

  // Lock detectors and C/N0
  ch->lp_phase = lock_filter(ch->lp_phase, disc.e_phase, set.lock_k);
  if (disc.freq_valid) {
    ch->lp_freq = lock_filter(ch->lp_freq, disc.e_freq, set.lock_k);
  }
  cn0_step(ch, &set, &disc, comp, dump);

  was_locked = ch->code_lock;
  ch->phase_lock = (ch->lp_phase >> 8) < set.phase_thresh;
  ch->freq_lock = (ch->lp_freq >> 8) < set.freq_thresh;
  ch->code_lock = ch->cn0 >= set.cn0_thresh;
  ch->status_end = dump->field[BZ_LM_DUMP_END_INDEX];
  ch->end_valid = 1;
  if (was_locked && !ch->code_lock) {
    m->lock_lost = saturating_add(m->lock_lost);
    m->last_lock_lost = 1;
  }
  return BZ_LM_UPDATE;
}

unsigned long long bz_lm_update(void *handle, int field) {
  return ((model_t *)handle)->update[field];
}

unsigned long long bz_lm_disc(void *handle, int field) {
  return (unsigned long long)((model_t *)handle)->disc[field];
}

int bz_lm_lock_lost(void *handle) {
  return ((model_t *)handle)->last_lock_lost;
}

unsigned long long bz_lm_status(void *handle, int channel, int field) {
  channel_t *ch = &((model_t *)handle)->chan[channel];
  switch (field) {
    case BZ_LM_ST_PHASE_LOCK:
      return (unsigned long long)ch->phase_lock;
    case BZ_LM_ST_FREQ_LOCK:
      return (unsigned long long)ch->freq_lock;
    case BZ_LM_ST_CODE_LOCK:
      return (unsigned long long)ch->code_lock;
    case BZ_LM_ST_CN0:
      return (unsigned long long)(int64_t)ch->cn0;
    case BZ_LM_ST_END_INDEX:
      return ch->status_end;
    case BZ_LM_ST_STARTED:
      return (unsigned long long)ch->started;
    case BZ_LM_ST_END_VALID:
      return (unsigned long long)ch->end_valid;
    case BZ_LM_ST_CN0_VALID:
      return (unsigned long long)ch->cn0_valid;
    default:
      return (unsigned long long)ch->rate_valid;
  }
}

unsigned bz_lm_counter(void *handle, int which) {
  model_t *m = (model_t *)handle;
  if (which == BZ_LM_CNT_UPDATES) {
    return m->updates;
  }
  return which == BZ_LM_CNT_HELD ? m->held : m->lock_lost;
}

// Floating-point model

typedef struct {
  uint32_t words[BZ_LM_NUM_SETTINGS];
  double f, h, d, w0, r0;
  uint32_t last_end;
  int generation;
  int hist_valid;
  double hist_i, hist_q;
  int hist_length, hist_wiped, hist_generation, hist_pilot;
  double lp_phase, lp_freq;
  int window_count;
  double window_i, window_q, window_narrow, window_power;
  double filter_a, filter_b;
  int windows;
  int bit_position;
  double cn0;
  int cn0_valid;
  int phase_lock, freq_lock, code_lock;
  double rate, code_rate, apply_index;
  double e_code, e_phase, e_freq;
  int freq_valid;
} fchannel_t;

typedef struct {
  int num_chans;
  fchannel_t *chan;
  dump_t dump;
  double sum[BZ_LM_NUM_TAPS][2];
  double period_i, period_q, period_power;
  int last_channel;
} fmodel_t;

void *bz_lf_new(int num_chans) {
  fmodel_t *m = (fmodel_t *)calloc(1, sizeof(fmodel_t));
  m->num_chans = num_chans;
  m->chan = (fchannel_t *)calloc((size_t)num_chans, sizeof(fchannel_t));
  for (int c = 0; c < num_chans; c++) {
    m->chan[c].lp_phase = (double)LOCK_START;
    m->chan[c].lp_freq = (double)LOCK_START;
    m->chan[c].cn0 = CN0_FLOOR;
    m->chan[c].generation = -1;
  }
  return m;
}

void bz_lf_free(void *handle) {
  fmodel_t *m = (fmodel_t *)handle;
  free(m->chan);
  free(m);
}

void bz_lf_settings(void *handle, int channel, int word, unsigned value) {
  fmodel_t *m = (fmodel_t *)handle;
  m->chan[channel].words[word] = value & settings_mask[word];
}

void bz_lf_start(void *handle, int channel, double rate, double code_rate,
                 unsigned long long block) {
  fchannel_t *ch = &((fmodel_t *)handle)->chan[channel];
  ch->w0 = rate;
  ch->r0 = code_rate;
  ch->f = rate * 4294967296.0;
  ch->h = 0;
  ch->d = 0;
  ch->last_end = (uint32_t)(block * 64);
  ch->generation = -1;
  ch->hist_valid = 0;
  ch->lp_phase = (double)LOCK_START;
  ch->lp_freq = (double)LOCK_START;
  ch->window_count = 0;
  ch->window_i = ch->window_q = ch->window_narrow = ch->window_power = 0;
  ch->filter_a = ch->filter_b = 0;
  ch->windows = 0;
  ch->bit_position = 0;
  ch->cn0 = CN0_FLOOR;
  ch->cn0_valid = 0;
  ch->phase_lock = ch->freq_lock = ch->code_lock = 0;
}

void bz_lf_generation(void *handle, int channel, int generation) {
  fchannel_t *ch = &((fmodel_t *)handle)->chan[channel];
  ch->generation = (int)((unsigned)generation & GEN_MASK);
}

void bz_lf_dump_field(void *handle, int field, unsigned long long value) {
  ((fmodel_t *)handle)->dump.field[field] = value;
}

void bz_lf_dump_sum(void *handle, int tap, int iq, double value) {
  ((fmodel_t *)handle)->sum[tap][iq] = value;
}

void bz_lf_dump_power(void *handle, double sum_i, double sum_q, double power) {
  fmodel_t *m = (fmodel_t *)handle;
  m->period_i = sum_i;
  m->period_q = sum_q;
  m->period_power = power;
}

static double ratio_units(double numerator, double denominator) {
  double ratio;
  if (denominator <= 0) {
    return 0;
  }
  ratio = numerator / denominator;
  if (ratio >= 1) {
    return 32767;
  }
  if (ratio <= -1) {
    return -32767;
  }
  return ratio * 32768;
}

static double angle_units(double x, double y, int four_quadrant) {
  double turn;
  if (four_quadrant) {
    turn = atan2(y, x);
  } else {
    turn = x == 0 ? (y >= 0 ? TWO_PI / 4 : -TWO_PI / 4) : atan(y / x);
  }
  return turn / TWO_PI * 65536;
}

static double fterm(gain_t gain, double error) {
  return (double)gain.gain * ldexp(error, gain.shift);
}

int bz_lf_dump(void *handle) {
  fmodel_t *m = (fmodel_t *)handle;
  const dump_t *dump = &m->dump;
  int channel = (int)dump->field[BZ_LM_DUMP_CHANNEL];
  fchannel_t *ch = &m->chan[channel];
  settings_t set = decode_settings(ch->words);
  component_t comp = loop_component(dump, set.pilot);
  uint32_t end_low = (uint32_t)dump->field[BZ_LM_DUMP_END_INDEX];
  static const int pilot_taps[5] = {3, 4, 5, 6, 7};
  static const int data_taps[5] = {-1, 0, 1, 2, -1};
  const int *taps = set.pilot ? pilot_taps : data_taps;
  double tap[5][2];
  double mag[5];
  int pilot_atan, f_on, window, periods, coasted, inside_bit, bit_start;
  double f_next, h_next, d_next, w, r;

  m->last_channel = channel;
  if (!set.enable || !comp.ended) {
    return BZ_LM_IGNORED;
  }
  if (ch->generation >= 0 &&
      ((uint32_t)dump->field[BZ_LM_DUMP_GENERATION] & GEN_MASK) !=
          (uint32_t)ch->generation) {
    return BZ_LM_IGNORED;
  }
  for (int t = 0; t < 5; t++) {
    tap[t][0] = taps[t] < 0 ? 0 : m->sum[taps[t]][0];
    tap[t][1] = taps[t] < 0 ? 0 : m->sum[taps[t]][1];
    mag[t] = hypot(tap[t][0], tap[t][1]);
  }

  // Discriminators
  if (set.code_disc == 1 && set.pilot) {
    ch->e_code = ratio_units(2 * (mag[E] - mag[LT]) - (mag[VE] - mag[VL]),
                             2 * mag[P]);
  } else if (set.code_disc == 2) {
    ch->e_code = ratio_units((tap[E][0] - tap[LT][0]) * tap[P][0] +
                                 (tap[E][1] - tap[LT][1]) * tap[P][1],
                             tap[P][0] * tap[P][0] + tap[P][1] * tap[P][1]);
  } else {
    ch->e_code = ratio_units(mag[E] - mag[LT], mag[E] + mag[LT]);
  }
  pilot_atan = set.pilot && comp.wiped;
  ch->e_phase = angle_units(tap[P][0], tap[P][1], pilot_atan);
  ch->freq_valid = ch->hist_valid && ch->hist_length == comp.length &&
                   ch->hist_wiped == comp.wiped &&
                   ch->hist_pilot == set.pilot &&
                   ch->hist_generation ==
                       (int)dump->field[BZ_LM_DUMP_GENERATION];
  ch->e_freq = 0;
  if (ch->freq_valid) {
    double cross = ch->hist_i * tap[P][1] - ch->hist_q * tap[P][0];
    double dot = ch->hist_i * tap[P][0] + ch->hist_q * tap[P][1];
    ch->e_freq = angle_units(dot, cross, pilot_atan);
  }
  ch->hist_valid = 1;
  ch->hist_i = tap[P][0];
  ch->hist_q = tap[P][1];
  ch->hist_length = comp.length;
  ch->hist_wiped = comp.wiped;
  ch->hist_pilot = set.pilot;
  ch->hist_generation = (int)dump->field[BZ_LM_DUMP_GENERATION];

  bit_step(&ch->bit_position, &set, comp, &inside_bit, &bit_start);

  // Coasting
  if (coast_held(dump, end_low, ch->last_end)) {
    ch->last_end = end_low;
    ch->hist_valid = 0;
    return BZ_LM_HELD;
  }

  // Filters
  f_on = set.fll_enable && ch->freq_valid;
  h_next = set.pll_third ? ch->h + comp.length * fterm(set.pll_k3, ch->e_phase) +
                               f_on * fterm(set.fll_k2, ch->e_freq)
                         : 0;
  f_next = ch->f + comp.length * h_next +
           comp.length * fterm(set.pll_k2, ch->e_phase) +
           f_on * fterm(set.fll_k1, ch->e_freq);
  w = (f_next + fterm(set.pll_k1, ch->e_phase)) / 4294967296.0 +
      set.ext_aiding;
  ch->h = h_next;
  ch->f = f_next;
  d_next = set.dll_second ? ch->d + comp.length * fterm(set.dll_k2, ch->e_code)
                          : 0;
  r = ch->r0 + (d_next + fterm(set.dll_k1, ch->e_code)) / 16777216.0;
  if (set.carrier_aiding) {
    r += (w - ch->w0) * set.aid_ratio / 32768.0;
  }
  ch->d = d_next;
  if (r < 0) {
    r = 0;
  }
  if (r > (double)CODE_RATE_MAX) {
    r = (double)CODE_RATE_MAX;
  }
  ch->rate = w;
  ch->code_rate = r;
  ch->apply_index = (double)dump->field[BZ_LM_DUMP_END_INDEX] + APPLY_DELAY;
  ch->last_end = end_low;

  // Lock detectors
  ch->lp_phase += (fabs(ch->e_phase) * 256 - ch->lp_phase) /
                  (double)(1 << set.lock_k);
  if (ch->freq_valid) {
    ch->lp_freq += (fabs(ch->e_freq) * 256 - ch->lp_freq) /
                   (double)(1 << set.lock_k);
  }

  // C/N0, narrowband to wideband power ratio
  window = 1 << (set.cn0_m + 1);
  periods = comp.length >= 2;
  if (!ch->freq_valid) {
    ch->window_count = 0;
    ch->window_i = ch->window_q = ch->window_narrow = ch->window_power = 0;
    ch->filter_a = ch->filter_b = 0;
    ch->windows = 0;
    ch->cn0_valid = 0;
  }
  if (!periods && inside_bit && bit_start) {
    ch->window_count = 0;
    ch->window_i = ch->window_q = ch->window_narrow = ch->window_power = 0;
  }
  coasted = dump->field[BZ_LM_DUMP_COASTED] != 0;
  if (coasted) {
    // Nothing from a dump with a coasted block
  } else if (periods) {
    ch->window_narrow +=
        m->period_i * m->period_i + m->period_q * m->period_q;
    ch->window_power += m->period_power;
    ch->window_count++;
  } else {
    double sign = pilot_atan || inside_bit || tap[P][0] >= 0 ? 1 : -1;
    ch->window_i += sign * tap[P][0];
    ch->window_q += sign * tap[P][1];
    ch->window_power += tap[P][0] * tap[P][0] + tap[P][1] * tap[P][1];
    ch->window_count++;
  }
  if (!coasted && ch->window_count >= window) {
    double nbp = periods ? ch->window_narrow
                         : ch->window_i * ch->window_i +
                               ch->window_q * ch->window_q;
    double u, v, candidate;
    int reach = (1 << (set.cn0_k + 1)) - 1;
    ch->filter_a += (nbp - ch->filter_a) / (double)(1 << set.cn0_k);
    ch->filter_b += (ch->window_power - ch->filter_b) / (double)(1 << set.cn0_k);
    u = ch->filter_a - ch->filter_b;
    v = (periods ? comp.length : window) * ch->filter_b - ch->filter_a;
    if (u <= 0) {
      candidate = CN0_FLOOR;
    } else if (v <= 0) {
      candidate = CN0_CEILING;
    } else {
      candidate = 2560 * log10(u / v);
    }
    if (ch->windows < CN0_WINDOWS_MAX) {
      ch->windows++;
    }
    if (!periods ||
        (comp.length - 1) * window * (ch->windows < reach ? ch->windows : reach) >=
            CN0_DOF_VALID) {
      ch->cn0_valid = 1;
    }
    if (ch->cn0_valid) {
      ch->cn0 = candidate;
    }
    ch->window_count = 0;
    ch->window_i = ch->window_q = ch->window_narrow = ch->window_power = 0;
  }
  ch->phase_lock = ch->lp_phase / 256 < set.phase_thresh;
  ch->freq_lock = ch->lp_freq / 256 < set.freq_thresh;
  ch->code_lock = ch->cn0 >= set.cn0_thresh;
  return BZ_LM_UPDATE;
}

double bz_lf_result(void *handle, int channel, int group, int field) {
  fchannel_t *ch = &((fmodel_t *)handle)->chan[channel];
  if (group == BZ_LF_RESULT_UPDATE) {
    switch (field) {
      case BZ_LM_UPD_CHANNEL:
        return channel;
      case BZ_LM_UPD_GENERATION:
        return ch->hist_generation;
      case BZ_LM_UPD_APPLY_INDEX:
        return ch->apply_index;
      case BZ_LM_UPD_RATE:
        return ch->rate;
      default:
        return ch->code_rate;
    }
  }
  if (group == BZ_LF_RESULT_DISC) {
    switch (field) {
      case BZ_LM_DISC_CODE:
        return ch->e_code;
      case BZ_LM_DISC_PHASE:
        return ch->e_phase;
      case BZ_LM_DISC_FREQ_VALID:
        return ch->freq_valid;
      case BZ_LM_DISC_FREQ:
        return ch->e_freq;
      default:
        return 0;
    }
  }
  switch (field) {
    case BZ_LM_ST_PHASE_LOCK:
      return ch->phase_lock;
    case BZ_LM_ST_FREQ_LOCK:
      return ch->freq_lock;
    case BZ_LM_ST_CODE_LOCK:
      return ch->code_lock;
    case BZ_LM_ST_CN0:
      return ch->cn0;
    case BZ_LM_ST_CN0_VALID:
      return ch->cn0_valid;
    default:
      return 0;
  }
}
