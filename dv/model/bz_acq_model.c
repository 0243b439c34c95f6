// Bit-exact model of the FFT acquisition engine
#include "bz_acq_model.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define REG_WORDS 64
#define REG_INDEX(address) (((address) - 0x500u) >> 2)
#define MAX_CAPTURE (BZ_AM_MAX_POINTS * BZ_AM_MAX_PERIODS)

typedef unsigned __int128 u128;
typedef __int128 s128;

typedef struct {
  uint32_t value;
  uint32_t tau;
  uint32_t bin;
} point_t;

typedef struct {
  int count;
  point_t entry[BZ_AM_NUM_PEAKS];
} peak_list_t;

// Besides the spectrum, an entry keeps the code length and rate it was filled
// with, which the handoff of a job that hits uses
typedef struct {
  int valid;
  uint32_t tag;
  uint32_t length;
  uint64_t rate;
  int32_t re[BZ_AM_MAX_POINTS];
  int32_t im[BZ_AM_MAX_POINTS];
} cache_entry_t;

typedef struct {
  uint32_t channel;
  uint64_t target;
  uint32_t carrier;
  uint64_t code_rate;
  uint32_t code_chip;
  uint32_t code_fraction;
} handoff_fields_t;

typedef struct {
  uint32_t points;
  uint32_t bits;
  uint32_t periods;
  uint32_t channels;
  uint32_t code_ram_chips;

  uint32_t reg[REG_WORDS];
  uint32_t code_ram[BZ_AM_CHANNELS][BZ_AM_CODE_RAM_WORDS];

  // Job state
  int busy;
  int phase;
  int result;
  int lost;
  int offered;
  int taken;
  int at_index;
  uint64_t start_index;
  uint64_t first_index;
  uint64_t last_index;
  uint64_t reported_index;
  uint32_t theta;
  uint32_t decimation;
  int32_t sum_i;
  int32_t sum_q;
  uint32_t stored;
  int8_t capture_i[MAX_CAPTURE];
  int8_t capture_q[MAX_CAPTURE];

  // Time base
  uint64_t tb_offset;
  uint64_t tb_prev_offset;
  uint64_t tb_switch;

  // Cache
  cache_entry_t cache[2];
  int last_entry;
  int hit;
  int entry;
  int8_t replica[BZ_AM_MAX_POINTS];

  // Search results
  uint32_t *grid;
  uint64_t sum;
  uint32_t mean;
  peak_list_t peaks;
  uint32_t cycles;

  // Handoff
  uint32_t sent_channel;
  uint64_t sent_target;
  uint32_t sent_carrier;
  uint64_t sent_code_rate;
  uint32_t sent_code_chip;
  uint32_t sent_code_fraction;
  handoff_fields_t offer;
} model_t;

static const int carrier_cos[8] = {3, 1, -1, -3, -3, -1, 1, 3};
static const int carrier_sin[8] = {1, 3, 3, 1, -1, -3, -3, -1};

static int32_t sign_extend(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  return (int32_t)((value ^ sign) - sign);
}

static int64_t round_shift(int64_t value, int shift) {
  if (shift == 0) {
    return value;
  }
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t clamp(int64_t value, int64_t low, int64_t high) {
  return value < low ? low : (value > high ? high : value);
}

static int parity(uint32_t value) {
  value ^= value >> 16;
  value ^= value >> 8;
  value ^= value >> 4;
  value ^= value >> 2;
  value ^= value >> 1;
  return (int)(value & 1u);
}

static uint32_t log2_points(uint32_t points) {
  uint32_t bits = 0;
  while ((1u << bits) < points) {
    bits++;
  }
  return bits;
}

// Transform

static void cmul(int64_t ar, int64_t ai, int64_t br, int64_t bi, int32_t *re, int32_t *im) {
  *re = (int32_t)((ar * br - ai * bi + 32768) >> 16);
  *im = (int32_t)((ar * bi + ai * br + 32768) >> 16);
}

void bz_am_twiddle(uint32_t exponent, uint32_t points, int inverse, int32_t *re, int32_t *im) {
  uint32_t scaled = (exponent * (16384u / points)) & 0x3FFFu;
  uint32_t octant = scaled >> 11;
  uint32_t rest = scaled & 0x7FFu;
  uint32_t folded = (octant & 1u) ? 2048u - rest : rest;
  uint32_t coarse = folded >> 6;
  uint32_t fine = folded & 63u;
  static int64_t table_a[33][2];
  static int64_t table_b[64][2];
  static int tables_ready;
  int64_t ar;
  int64_t ai;
  int64_t br;
  int64_t bi;
  int32_t co;
  int32_t si;
  int32_t cosine;
  int32_t sine;

  if (!tables_ready) {
    const double pi = 3.14159265358979323846;
    for (int a = 0; a <= 32; a++) {
      table_a[a][0] = llround(65536.0 * cos(2.0 * pi * 64.0 * a / 16384.0));
      table_a[a][1] = llround(65536.0 * sin(2.0 * pi * 64.0 * a / 16384.0));
    }
    for (int b = 0; b < 64; b++) {
      table_b[b][0] = llround(65536.0 * cos(2.0 * pi * b / 16384.0));
      table_b[b][1] = llround(65536.0 * sin(2.0 * pi * b / 16384.0));
    }
    tables_ready = 1;
  }
  ar = table_a[coarse][0];
  ai = table_a[coarse][1];
  br = table_b[fine][0];
  bi = table_b[fine][1];
  cmul(ar, ai, br, bi, &co, &si);

  switch (octant) {
    case 0: cosine = co; sine = si; break;
    case 1: cosine = si; sine = co; break;
    case 2: cosine = -si; sine = co; break;
    case 3: cosine = -co; sine = si; break;
    case 4: cosine = -co; sine = -si; break;
    case 5: cosine = -si; sine = -co; break;
    case 6: cosine = si; sine = -co; break;
    default: cosine = co; sine = -si; break;
  }
  *re = cosine;
  *im = inverse ? sine : -sine;
}

void bz_am_fft(uint32_t points, int inverse, int32_t *re, int32_t *im) {
  static int32_t next_re[BZ_AM_MAX_POINTS];
  static int32_t next_im[BZ_AM_MAX_POINTS];
  uint32_t quarter = points / 4;
  uint32_t stride = 1;

  while (stride < points) {
    for (uint32_t d = 0; d < quarter; d++) {
      uint32_t q = d % stride;
      uint32_t p = d / stride;
      int64_t ar[4];
      int64_t ai[4];
      int64_t yr[4];
      int64_t yi[4];
      for (int c = 0; c < 4; c++) {
        ar[c] = re[d + c * quarter];
        ai[c] = im[d + c * quarter];
      }

      int64_t t0r = ar[0] + ar[2];
      int64_t t0i = ai[0] + ai[2];
      int64_t t1r = ar[0] - ar[2];
      int64_t t1i = ai[0] - ai[2];
      int64_t t2r = ar[1] + ar[3];
      int64_t t2i = ai[1] + ai[3];
      int64_t t3r = ar[1] - ar[3];
      int64_t t3i = ai[1] - ai[3];
      int64_t ur = inverse ? -t3i : t3i;
      int64_t ui = inverse ? t3r : -t3r;
      yr[0] = t0r + t2r;
      yi[0] = t0i + t2i;
      yr[1] = t1r + ur;
      yi[1] = t1i + ui;
      yr[2] = t0r - t2r;
      yi[2] = t0i - t2i;
      yr[3] = t1r - ur;
      yi[3] = t1i - ui;

      for (int c = 0; c < 4; c++) {
        int64_t zr = (yr[c] + 2) >> 2;
        int64_t zi = (yi[c] + 2) >> 2;
        int32_t wr;
        int32_t wi;
        uint32_t target = q + stride * (4 * p + (uint32_t)c);
        bz_am_twiddle((uint32_t)c * p * stride, points, inverse, &wr, &wi);
        cmul(zr, zi, wr, wi, &next_re[target], &next_im[target]);
      }
    }
    memcpy(re, next_re, points * sizeof(int32_t));
    memcpy(im, next_im, points * sizeof(int32_t));
    stride *= 4;
  }
}

uint32_t bz_am_lane(uint32_t index, uint32_t points) {
  uint32_t bits = log2_points(points);
  return 2u * ((index >> (bits - 2)) & 3u) + ((index >> (bits - 4)) & 1u);
}

uint32_t bz_am_lane_addr(uint32_t index, uint32_t points) {
  uint32_t bits = log2_points(points);
  uint32_t low = index & ((1u << (bits - 4)) - 1u);
  return (((index >> (bits - 3)) & 1u) << (bits - 4)) | low;
}

static int32_t scratch_re[BZ_AM_MAX_POINTS];
static int32_t scratch_im[BZ_AM_MAX_POINTS];

void bz_am_scratch_set(uint32_t index, int32_t re, int32_t im) {
  scratch_re[index % BZ_AM_MAX_POINTS] = re;
  scratch_im[index % BZ_AM_MAX_POINTS] = im;
}

void bz_am_scratch_fft(uint32_t points, int inverse) {
  bz_am_fft(points, inverse, scratch_re, scratch_im);
}

void bz_am_scratch_get(uint32_t index, int32_t *re, int32_t *im) {
  *re = scratch_re[index % BZ_AM_MAX_POINTS];
  *im = scratch_im[index % BZ_AM_MAX_POINTS];
}

// Registers

static uint32_t reg(const model_t *model, uint32_t address) {
  return model->reg[REG_INDEX(address)];
}

static uint64_t code_rate(const model_t *model) {
  return ((uint64_t)(reg(model, BZ_AM_CODE_RATE_HI) & 0xFFu) << 32) |
         reg(model, BZ_AM_CODE_RATE_LO);
}

static uint32_t code_length(const model_t *model) {
  return reg(model, BZ_AM_CODE_CTRL) & 0x3FFFu;
}

static uint32_t bin_count(const model_t *model) {
  return reg(model, BZ_AM_SEARCH_CTRL) & 0x3Fu;
}

static uint32_t code_tag(const model_t *model) {
  return reg(model, BZ_AM_CODE_TAG) & 0xFFFFu;
}

static int is_config(uint32_t address) {
  return (address >= BZ_AM_CAPTURE_CTRL && address <= BZ_AM_CODE_TAG) ||
         (address >= BZ_AM_HO_CTRL && address <= BZ_AM_HO_AID_RATIO);
}

static int is_code_setting(uint32_t address) {
  return address >= BZ_AM_CODE_CTRL && address <= BZ_AM_CODE_RATE_HI;
}

static uint32_t write_mask(uint32_t address) {
  switch (address) {
    case BZ_AM_CAPTURE_CTRL: return 0xF1u;
    case BZ_AM_SEARCH_CTRL: return 0x000F1F3Fu;
    case BZ_AM_EXCLUSION: return 0x003F3FFFu;
    case BZ_AM_CODE_CTRL: return 0x3F013FFFu;
    case BZ_AM_CODE_RAM_BASE: return 0x1FFFu;
    case BZ_AM_CODE_LFSR_STAGES: return 0xFFu;
    case BZ_AM_CODE_RATE_HI: return 0xFFu;
    case BZ_AM_CODE_TAG: return 0xFFFFu;
    case BZ_AM_HO_CTRL: return 0x00FF3F01u;
    case BZ_AM_HO_CODE_RATE_HI: return 0xFFu;
    case BZ_AM_HO_AID_RATIO: return 0x3FFFFu;
    default: return 0xFFFFFFFFu;
  }
}

static void end_job(model_t *model, int result) {
  model->result = result;
  model->busy = 0;
  model->phase = BZ_AM_PHASE_IDLE;
}

static void start_job(model_t *model) {
  uint32_t count = bin_count(model);
  uint32_t code_ctrl = reg(model, BZ_AM_CODE_CTRL);
  uint32_t ho_ctrl = reg(model, BZ_AM_HO_CTRL);
  model->busy = 1;
  model->lost = 0;
  model->offered = 0;
  model->taken = 0;
  model->hit = 0;
  model->entry = 0;
  model->stored = 0;
  model->theta = 0;
  model->decimation = 0;
  model->sum_i = 0;
  model->sum_q = 0;
  model->at_index = (int)(reg(model, BZ_AM_CAPTURE_CTRL) & 1u);
  model->start_index = ((uint64_t)reg(model, BZ_AM_CAPTURE_INDEX_HI) << 32) |
                       reg(model, BZ_AM_CAPTURE_INDEX_LO);
  model->phase = BZ_AM_PHASE_WAIT;
  if (count < 1 || count > BZ_AM_MAX_BINS || code_length(model) == 0 ||
      (code_rate(model) >> 39) != 0 ||
      (((code_ctrl >> 16) & 1u) && ((code_ctrl >> 24) & 0x3Fu) >= model->channels) ||
      ((ho_ctrl & 1u) && (((ho_ctrl >> 8) & 0x3Fu) >= model->channels ||
                          (reg(model, BZ_AM_HO_CODE_RATE_HI) & 0x80u) != 0))) {
    end_job(model, BZ_AM_RESULT_BAD_CONFIG);
  }
}

void *bz_am_new(uint32_t points, uint32_t periods) {
  model_t *model;
  if (points < 64 || points > BZ_AM_MAX_POINTS || (log2_points(points) & 1u) ||
      (1u << log2_points(points)) != points || periods < 1 || periods > BZ_AM_MAX_PERIODS) {
    return NULL;
  }
  model = (model_t *)calloc(1, sizeof(model_t));
  if (model == NULL) {
    return NULL;
  }
  model->grid = (uint32_t *)calloc((size_t)BZ_AM_MAX_BINS * points, sizeof(uint32_t));
  if (model->grid == NULL) {
    free(model);
    return NULL;
  }
  model->points = points;
  model->bits = log2_points(points);
  model->periods = periods;
  model->channels = 48;
  model->code_ram_chips = BZ_AM_CODE_RAM_WORDS * 32u;
  bz_am_reset(model);
  return model;
}

void bz_am_free(void *handle) {
  model_t *model = (model_t *)handle;
  if (model != NULL) {
    free(model->grid);
    free(model);
  }
}

// A core reset clears registers, results and the cache, but not the code RAM,
// which belongs to the tracking core.
void bz_am_reset(void *handle) {
  model_t *model = (model_t *)handle;
  memset(model->reg, 0, sizeof(model->reg));
  model->busy = 0;
  model->phase = BZ_AM_PHASE_IDLE;
  model->result = BZ_AM_RESULT_NONE;
  model->hit = 0;
  model->entry = 0;
  model->last_entry = 1;
  model->reported_index = 0;
  model->sum = 0;
  model->mean = 0;
  model->cycles = 0;
  memset(&model->peaks, 0, sizeof(model->peaks));
  for (int entry = 0; entry < 2; entry++) {
    model->cache[entry].valid = 0;
    model->cache[entry].tag = 0;
    model->cache[entry].length = 0;
    model->cache[entry].rate = 0;
  }
  model->sent_channel = 0;
  model->sent_target = 0;
  model->sent_carrier = 0;
  model->sent_code_rate = 0;
  model->sent_code_chip = 0;
  model->sent_code_fraction = 0;
}

void bz_am_set_channels(void *handle, uint32_t channels) {
  ((model_t *)handle)->channels = channels;
}

void bz_am_set_code_ram_chips(void *handle, uint32_t chips) {
  ((model_t *)handle)->code_ram_chips = chips;
}

int bz_am_write(void *handle, uint32_t address, uint32_t data) {
  return bz_am_write_strobe(handle, address, data, 0xFu);
}

int bz_am_write_strobe(void *handle, uint32_t address, uint32_t data, uint32_t strobe) {
  model_t *model = (model_t *)handle;
  uint32_t bytes = 0;

  for (int lane = 0; lane < 4; lane++) {
    if (strobe & (1u << lane)) {
      bytes |= 0xFFu << (8 * lane);
    }
  }
  address = (address & 0xFFFFCu);
  if (address >= 0x500u && address < 0x600u && !is_config(address) &&
      address != BZ_AM_ACQ_COMMAND && address != BZ_AM_CACHE_CTRL) {
    return 1;
  }
  if (is_config(address)) {
    data = (data & bytes) | (reg(model, address) & ~bytes);
  } else {
    data &= bytes;
  }

  if (address == BZ_AM_ACQ_COMMAND) {
    if ((data & 1u) && model->busy) {
      return 1;
    }
    if (data & 1u) {
      start_job(model);
    } else if ((data & 2u) && model->busy) {
      bz_am_abort(model);
    }
    return 0;
  }

  if (address == BZ_AM_CACHE_CTRL) {
    if (model->busy) {
      return 1;
    }
    for (int entry = 0; entry < 2; entry++) {
      if (data & (1u << entry)) {
        model->cache[entry].valid = 0;
      }
    }
    return 0;
  }

  if (!is_config(address)) {
    return 1;
  }
  if (model->busy) {
    return 1;
  }
  if (is_code_setting(address)) {
    for (int entry = 0; entry < 2; entry++) {
      if (model->cache[entry].tag == code_tag(model)) {
        model->cache[entry].valid = 0;
      }
    }
  }
  model->reg[REG_INDEX(address)] = data & write_mask(address);
  return 0;
}

int bz_am_read(void *handle, uint32_t address, uint32_t *data) {
  model_t *model = (model_t *)handle;
  uint32_t value = 0;

  address &= 0xFFFFCu;
  *data = 0;
  if (is_config(address)) {
    *data = model->reg[REG_INDEX(address)];
    return 0;
  }
  if (address >= BZ_AM_PEAK_VALUE_0 && address < BZ_AM_SENT_TARGET) {
    int rank = (int)((address - BZ_AM_PEAK_VALUE_0) >> 3);
    int valid = rank < model->peaks.count;
    const point_t *point = &model->peaks.entry[rank];
    if ((address - BZ_AM_PEAK_VALUE_0) & 4u) {
      value = valid ? ((1u << 31) | (point->bin << 16) | point->tau) : 0u;
    } else {
      value = valid ? point->value : 0u;
    }
    *data = value;
    return 0;
  }

  switch (address) {
    case BZ_AM_ACQ_STATUS:
      value = (uint32_t)model->busy | ((uint32_t)model->phase << 1) |
              ((uint32_t)model->result << 4) | ((uint32_t)model->hit << 8) |
              ((uint32_t)model->entry << 9);
      break;
    case BZ_AM_CACHE_STATUS:
      value = (uint32_t)model->cache[0].valid | ((uint32_t)model->cache[1].valid << 1);
      break;
    case BZ_AM_CACHE_TAGS: value = model->cache[0].tag | (model->cache[1].tag << 16); break;
    case BZ_AM_START_INDEX_LO: value = (uint32_t)model->reported_index; break;
    case BZ_AM_START_INDEX_HI: value = (uint32_t)(model->reported_index >> 32); break;
    case BZ_AM_GRID_MEAN: value = model->mean; break;
    case BZ_AM_SEARCH_CYCLES: value = model->cycles; break;
    case BZ_AM_SENT_TARGET: value = (uint32_t)model->sent_target; break;
    case BZ_AM_SENT_CARRIER: value = model->sent_carrier; break;
    case BZ_AM_SENT_CODE_RATE_LO: value = (uint32_t)model->sent_code_rate; break;
    case BZ_AM_SENT_CODE_RATE_HI: value = (uint32_t)(model->sent_code_rate >> 32); break;
    case BZ_AM_SENT_CODE_CHIP: value = model->sent_code_chip; break;
    case BZ_AM_SENT_CODE_FRACTION: value = model->sent_code_fraction; break;
    case BZ_AM_GRID_SUM_LO: value = (uint32_t)model->sum; break;
    case BZ_AM_GRID_SUM_HI: value = (uint32_t)(model->sum >> 32); break;
    case BZ_AM_ACQ_COMMAND:
    case BZ_AM_CACHE_CTRL: value = 0; break;
    default:
      return 1;
  }
  *data = value;
  return 0;
}

void bz_am_set_cycles(void *handle, uint32_t cycles) {
  ((model_t *)handle)->cycles = cycles;
}

void bz_am_set_time_base(void *handle, uint64_t offset, uint64_t prev_offset,
                         uint64_t switch_index) {
  model_t *model = (model_t *)handle;
  model->tb_offset = offset;
  model->tb_prev_offset = prev_offset;
  model->tb_switch = switch_index;
}

void bz_am_code_ram(void *handle, uint32_t channel, uint32_t word, uint32_t data) {
  model_t *model = (model_t *)handle;
  model->code_ram[channel % BZ_AM_CHANNELS][word % BZ_AM_CODE_RAM_WORDS] = data;
}

// Capture

static void store_sample(model_t *model) {
  int shift = (int)((reg(model, BZ_AM_CAPTURE_CTRL) >> 4) & 0xFu);
  int64_t i = clamp(round_shift(model->sum_i, shift), -7, 7);
  int64_t q = clamp(round_shift(model->sum_q, shift), -7, 7);
  model->capture_i[model->stored] = (int8_t)i;
  model->capture_q[model->stored] = (int8_t)q;
  model->stored++;
  model->sum_i = 0;
  model->sum_q = 0;
}

int bz_am_beat(void *handle, uint64_t index, int32_t i, int32_t q) {
  model_t *model = (model_t *)handle;
  uint32_t mix_rate = reg(model, BZ_AM_MIX_RATE);
  uint32_t dec_rate = reg(model, BZ_AM_DEC_RATE);
  uint32_t octant;
  uint32_t next;
  int carry;

  if (model->phase == BZ_AM_PHASE_WAIT) {
    if (model->at_index && index < model->start_index) {
      return model->phase;
    }
    model->phase = BZ_AM_PHASE_CAPTURE;
    model->first_index = index;
    model->reported_index =
        index + (index >= model->tb_switch ? model->tb_offset : model->tb_prev_offset);
  } else if (model->phase == BZ_AM_PHASE_CAPTURE) {
    if (index != model->last_index + 1) {
      end_job(model, BZ_AM_RESULT_GAP);
      return model->phase;
    }
  } else {
    return model->phase;
  }
  model->last_index = index;

  octant = model->theta >> 29;
  model->sum_i = sign_extend((uint32_t)(model->sum_i + i * carrier_cos[octant] +
                                        q * carrier_sin[octant]), 20);
  model->sum_q = sign_extend((uint32_t)(model->sum_q + q * carrier_cos[octant] -
                                        i * carrier_sin[octant]), 20);
  model->theta += mix_rate;
  next = model->decimation + dec_rate;
  carry = next < model->decimation;
  model->decimation = next;
  if (carry || dec_rate == 0) {
    store_sample(model);
    if (model->stored == model->points * model->periods) {
      model->phase = BZ_AM_PHASE_CODE;
    }
  }
  return model->phase;
}

// A break in the stream cuts a running capture
void bz_am_break(void *handle) {
  model_t *model = (model_t *)handle;
  if (model->phase == BZ_AM_PHASE_CAPTURE) {
    end_job(model, BZ_AM_RESULT_GAP);
  }
}

// Time lost while waiting or capturing ends the job. Later it only stops a
// handoff whose START has not been offered yet.
void bz_am_time_lost(void *handle) {
  model_t *model = (model_t *)handle;
  if (model->phase == BZ_AM_PHASE_WAIT || model->phase == BZ_AM_PHASE_CAPTURE) {
    end_job(model, BZ_AM_RESULT_GAP);
  } else if (model->busy && !model->offered) {
    model->lost = 1;
  }
}

int bz_am_busy(void *handle) {
  return ((model_t *)handle)->busy;
}

int bz_am_phase(void *handle) {
  return ((model_t *)handle)->phase;
}

int bz_am_result(void *handle) {
  return ((model_t *)handle)->result;
}

// Code spectrum

static void make_replica(model_t *model) {
  uint32_t length = code_length(model);
  uint64_t rate = code_rate(model);
  uint32_t subcarrier = reg(model, BZ_AM_CODE_SUBCARRIER);
  int from_ram = (int)((reg(model, BZ_AM_CODE_CTRL) >> 16) & 1u);
  uint32_t channel = (reg(model, BZ_AM_CODE_CTRL) >> 24) & 0x3Fu;
  uint32_t base = reg(model, BZ_AM_CODE_RAM_BASE);
  uint32_t taps = reg(model, BZ_AM_CODE_LFSR_TAPS);
  uint32_t init = reg(model, BZ_AM_CODE_LFSR_INIT);
  uint32_t stages = reg(model, BZ_AM_CODE_LFSR_STAGES);
  uint32_t stages_a = (stages & 0xFu) + 1u;
  uint32_t stages_b = ((stages >> 4) & 0xFu) + 1u;
  uint32_t mask_a = (1u << stages_a) - 1u;
  uint32_t mask_b = (1u << stages_b) - 1u;
  uint32_t lfsr_a = init & 0xFFFFu & mask_a;
  uint32_t lfsr_b = (init >> 16) & mask_b;
  uint32_t chip = 0;
  uint64_t fraction = 0;
  const uint64_t fraction_mask = (1ull << 40) - 1u;

  for (uint32_t j = 0; j < model->points; j++) {
    int bit;
    if (from_ram) {
      uint32_t address = (base + chip) % model->code_ram_chips;
      bit = (int)((model->code_ram[channel][address >> 5] >> (address & 31u)) & 1u);
    } else {
      bit = (int)(((lfsr_a >> (stages_a - 1u)) ^ (lfsr_b >> (stages_b - 1u))) & 1u);
    }
    bit ^= (int)((subcarrier >> (uint32_t)(fraction >> 35)) & 1u);
    model->replica[j] = (int8_t)(bit ? -1 : 1);

    uint64_t next = (fraction + rate) & fraction_mask;
    int carry = (fraction + rate) > fraction_mask;
    fraction = next;
    if (carry) {
      chip++;
      lfsr_a = ((lfsr_a << 1) | (uint32_t)parity(lfsr_a & taps & 0xFFFFu)) & mask_a;
      lfsr_b = ((lfsr_b << 1) | (uint32_t)parity(lfsr_b & (taps >> 16))) & mask_b;
      if (chip == length) {
        chip = 0;
        lfsr_a = init & 0xFFFFu & mask_a;
        lfsr_b = (init >> 16) & mask_b;
      }
    }
  }
}

static int cache_lookup(model_t *model) {
  uint32_t tag = code_tag(model);
  for (int entry = 0; entry < 2; entry++) {
    if (model->cache[entry].valid && model->cache[entry].tag == tag) {
      model->hit = 1;
      model->entry = entry;
      model->last_entry = entry;
      return 1;
    }
  }
  model->hit = 0;
  if (!model->cache[0].valid) {
    model->entry = 0;
  } else if (!model->cache[1].valid) {
    model->entry = 1;
  } else {
    model->entry = 1 - model->last_entry;
  }
  model->last_entry = model->entry;
  model->cache[model->entry].tag = tag;
  model->cache[model->entry].valid = 0;
  model->cache[model->entry].length = code_length(model);
  model->cache[model->entry].rate = code_rate(model);
  return 0;
}

int bz_am_code(void *handle) {
  model_t *model = (model_t *)handle;
  cache_entry_t *entry;

  if (cache_lookup(model)) {
    model->phase = BZ_AM_PHASE_SEARCH;
    return 1;
  }
  entry = &model->cache[model->entry];
  make_replica(model);
  for (uint32_t j = 0; j < model->points; j++) {
    entry->re[j] = 65536 * model->replica[j];
    entry->im[j] = 0;
  }
  bz_am_fft(model->points, 0, entry->re, entry->im);
  for (uint32_t k = 0; k < model->points; k++) {
    entry->im[k] = -entry->im[k];
  }
  entry->valid = 1;
  model->phase = BZ_AM_PHASE_SEARCH;
  return 0;
}

void bz_am_abort(void *handle) {
  model_t *model = (model_t *)handle;
  if (!model->busy) {
    return;
  }
  // A START the window has taken ends the job with the window's answer
  if (model->phase == BZ_AM_PHASE_HANDOFF && model->taken) {
    return;
  }
  if (model->phase == BZ_AM_PHASE_CODE) {
    cache_lookup(model);
  }
  end_job(model, BZ_AM_RESULT_ABORTED);
}

// Peaks

static int better(const point_t *a, const point_t *b) {
  if (a->value != b->value) {
    return a->value > b->value;
  }
  if (a->tau != b->tau) {
    return a->tau < b->tau;
  }
  return a->bin < b->bin;
}

static int conflict(const model_t *model, const point_t *a, const point_t *b) {
  uint32_t exclusion = reg(model, BZ_AM_EXCLUSION);
  uint32_t code = exclusion & 0x3FFFu;
  uint32_t bins = (exclusion >> 16) & 0x3Fu;
  uint32_t mask = model->points - 1u;
  uint32_t forward = (a->tau - b->tau) & mask;
  uint32_t backward = (b->tau - a->tau) & mask;
  uint32_t distance = forward < backward ? forward : backward;
  uint32_t bin_distance = a->bin > b->bin ? a->bin - b->bin : b->bin - a->bin;
  return distance <= code && bin_distance <= bins;
}

static void insert(const model_t *model, peak_list_t *list, const point_t *point) {
  peak_list_t kept;
  int placed = 0;

  for (int k = 0; k < list->count; k++) {
    if (conflict(model, &list->entry[k], point) && better(&list->entry[k], point)) {
      return;
    }
  }
  kept.count = 0;
  for (int k = 0; k < list->count; k++) {
    if (conflict(model, &list->entry[k], point)) {
      continue;
    }
    if (!placed && better(point, &list->entry[k])) {
      kept.entry[kept.count++] = *point;
      placed = 1;
      if (kept.count == BZ_AM_NUM_PEAKS) {
        break;
      }
    }
    kept.entry[kept.count++] = list->entry[k];
    if (kept.count == BZ_AM_NUM_PEAKS) {
      break;
    }
  }
  if (!placed && kept.count < BZ_AM_NUM_PEAKS) {
    kept.entry[kept.count++] = *point;
  }
  *list = kept;
}

// Search

static void bin_rate(const model_t *model, uint32_t bin, uint32_t *rotation, uint32_t *residual) {
  uint32_t count = bin_count(model);
  int32_t offset = (int32_t)bin - (int32_t)(count / 2);
  uint32_t rate = reg(model, BZ_AM_BIN_CENTER) + (uint32_t)offset * reg(model, BZ_AM_BIN_STEP);
  *rotation = rate >> (32 - model->bits);
  *residual = rate & ((1u << (32 - model->bits)) - 1u);
}

static uint32_t bin_frequency(const model_t *model, uint32_t bin) {
  int32_t offset = (int32_t)bin - (int32_t)(bin_count(model) / 2);
  return reg(model, BZ_AM_BIN_CENTER) + (uint32_t)offset * reg(model, BZ_AM_BIN_STEP);
}

int bz_am_search(void *handle) {
  model_t *model = (model_t *)handle;
  static int32_t xr[BZ_AM_MAX_POINTS];
  static int32_t xi[BZ_AM_MAX_POINTS];
  static int32_t rotation_cos[64];
  static int32_t rotation_sin[64];
  const double pi = 3.14159265358979323846;
  const cache_entry_t *entry = &model->cache[model->entry];
  uint32_t points = model->points;
  uint32_t count = bin_count(model);
  int prod_shift = (int)((reg(model, BZ_AM_SEARCH_CTRL) >> 8) & 0x1Fu);
  int power_shift = (int)((reg(model, BZ_AM_SEARCH_CTRL) >> 16) & 0xFu);
  uint32_t threshold = reg(model, BZ_AM_THRESHOLD);
  peak_list_t lanes[8];
  uint64_t second;
  int passed;

  for (int h = 0; h < 64; h++) {
    rotation_cos[h] = (int32_t)llround(4096.0 * cos(2.0 * pi * h / 64.0));
    rotation_sin[h] = (int32_t)llround(4096.0 * sin(2.0 * pi * h / 64.0));
  }
  memset(lanes, 0, sizeof(lanes));
  model->sum = 0;

  for (uint32_t bin = 0; bin < count; bin++) {
    uint32_t shift;
    uint32_t residual;
    uint32_t *acc = &model->grid[(size_t)bin * points];
    bin_rate(model, bin, &shift, &residual);

    for (uint32_t period = 0; period < model->periods; period++) {
      const int8_t *sample_i = &model->capture_i[period * points];
      const int8_t *sample_q = &model->capture_q[period * points];

      for (uint32_t j = 0; j < points; j++) {
        uint32_t h = (residual * j) >> 26;
        xr[j] = sample_i[j] * rotation_cos[h] + sample_q[j] * rotation_sin[h];
        xi[j] = sample_q[j] * rotation_cos[h] - sample_i[j] * rotation_sin[h];
      }
      bz_am_fft(points, 0, xr, xi);

      for (uint32_t k = 0; k < points; k++) {
        uint32_t source = (k - shift) & (points - 1u);
        int64_t cr = entry->re[source];
        int64_t ci = entry->im[source];
        int64_t vr = (int64_t)xr[k] * cr - (int64_t)xi[k] * ci;
        int64_t vi = (int64_t)xr[k] * ci + (int64_t)xi[k] * cr;
        xr[k] = (int32_t)clamp(round_shift(vr, prod_shift), -65536, 65536);
        xi[k] = (int32_t)clamp(round_shift(vi, prod_shift), -65536, 65536);
      }
      bz_am_fft(points, 1, xr, xi);

      for (uint32_t tau = 0; tau < points; tau++) {
        uint64_t power = ((uint64_t)((int64_t)xr[tau] * xr[tau]) +
                          (uint64_t)((int64_t)xi[tau] * xi[tau])) >> power_shift;
        uint64_t value = period == 0 ? power : acc[tau] + power;
        acc[tau] = value > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)value;
      }
    }

    // Lane lists see a bin's points in increasing tau within each lane
    for (uint32_t tau = 0; tau < points; tau++) {
      point_t point = {acc[tau], tau, bin};
      insert(model, &lanes[bz_am_lane(tau, points)], &point);
      model->sum += acc[tau];
    }
  }

  memset(&model->peaks, 0, sizeof(model->peaks));
  for (int lane = 0; lane < 8; lane++) {
    for (int k = 0; k < lanes[lane].count; k++) {
      insert(model, &model->peaks, &lanes[lane].entry[k]);
    }
  }

  model->mean = (uint32_t)((model->sum >> model->bits) / count);
  second = model->peaks.count > 1 ? model->peaks.entry[1].value : 0u;
  {
    u128 first = model->peaks.count > 0 ? model->peaks.entry[0].value : 0u;
    u128 peak_ratio = threshold & 0xFFFFu;
    u128 mean_ratio = threshold >> 16;
    passed = 256u * first > peak_ratio * second &&
             256u * first * points * count > mean_ratio * (u128)model->sum;
  }

  model->phase = BZ_AM_PHASE_RESULT;
  if (!passed) {
    end_job(model, BZ_AM_RESULT_FAIL);
  } else if (!(reg(model, BZ_AM_HO_CTRL) & 1u)) {
    end_job(model, BZ_AM_RESULT_PASS);
  } else {
    model->phase = BZ_AM_PHASE_HANDOFF;
  }
  return model->phase;
}

// Handoff

int bz_am_handoff(void *handle, uint64_t block) {
  model_t *model = (model_t *)handle;
  uint32_t ho_ctrl = reg(model, BZ_AM_HO_CTRL);
  uint32_t lead = (ho_ctrl >> 16) & 0xFFu;
  uint64_t target = block + (lead < 4 ? 4 : lead);
  uint32_t dec_rate = reg(model, BZ_AM_DEC_RATE);
  s128 ratio = dec_rate == 0 ? ((s128)1 << 32) : (s128)dec_rate;
  int32_t bin_rate_signed = (int32_t)bin_frequency(model, model->peaks.entry[0].bin);
  s128 product = (s128)bin_rate_signed * ratio;
  uint32_t carrier = reg(model, BZ_AM_MIX_RATE) + (uint32_t)(int64_t)(product >> 32);
  int32_t doppler = (int32_t)(carrier - reg(model, BZ_AM_HO_CARRIER_IF));
  uint64_t ho_rate = ((uint64_t)(reg(model, BZ_AM_HO_CODE_RATE_HI) & 0xFFu) << 32) |
                     reg(model, BZ_AM_HO_CODE_RATE_LO);
  s128 aid = ((s128)doppler * (s128)(reg(model, BZ_AM_HO_AID_RATIO) & 0x3FFFFu)) >> 15;
  uint64_t rate = (uint64_t)((s128)ho_rate + aid) & ((1ull << 40) - 1u);
  const cache_entry_t *code = &model->cache[model->entry];
  u128 modulus = (u128)code->length << 40;
  uint64_t delta = 64u * target - model->first_index;
  u128 advance;
  u128 behind;
  u128 phase;

  // A handoff that ends before its START sends nothing, so the SENT
  // registers keep the last one
  if (model->lost) {
    end_job(model, BZ_AM_RESULT_GAP);
    return 0;
  }
  if (delta >= (1ull << 32)) {
    end_job(model, BZ_AM_RESULT_HO_LATE);
    return 0;
  }
  // Both taken at the middle of an acquisition sample, where its peak stands
  advance = (((u128)(2u * delta + 1u) * rate) >> 1) % modulus;
  behind = (((u128)(2u * model->peaks.entry[0].tau + 1u) * code->rate) >> 1) % modulus;
  phase = (advance + modulus - behind) % modulus;
  model->offer.channel = (ho_ctrl >> 8) & 0x3Fu;
  model->offer.target = target;
  model->offer.carrier = carrier;
  model->offer.code_rate = rate;
  model->offer.code_chip = (uint32_t)(phase >> 40);
  model->offer.code_fraction = (uint32_t)(phase >> 8);
  model->offered = 1;
  return 1;
}

uint64_t bz_am_handoff_field(void *handle, int field) {
  model_t *model = (model_t *)handle;
  switch (field) {
    case BZ_AM_HO_CHANNEL: return model->offer.channel;
    case BZ_AM_HO_TARGET: return model->offer.target;
    case BZ_AM_HO_CARRIER: return model->offer.carrier;
    case BZ_AM_HO_CODE_RATE: return model->offer.code_rate;
    case BZ_AM_HO_CODE_CHIP: return model->offer.code_chip;
    case BZ_AM_HO_CODE_FRACTION: return model->offer.code_fraction;
    default: return 0;
  }
}

// The SENT registers take the START when the window takes it. A START that
// is answered was taken, so an answer sets them too.
static void take_offer(model_t *model) {
  model->taken = 1;
  model->sent_channel = model->offer.channel;
  model->sent_target = model->offer.target;
  model->sent_carrier = model->offer.carrier;
  model->sent_code_rate = model->offer.code_rate;
  model->sent_code_chip = model->offer.code_chip;
  model->sent_code_fraction = model->offer.code_fraction;
}

void bz_am_handoff_taken(void *handle) {
  model_t *model = (model_t *)handle;
  if (model->phase == BZ_AM_PHASE_HANDOFF && model->offered) {
    take_offer(model);
  }
}

void bz_am_handoff_result(void *handle, int answer) {
  model_t *model = (model_t *)handle;
  if (model->phase == BZ_AM_PHASE_HANDOFF && model->offered) {
    take_offer(model);
  }
  switch (answer) {
    case BZ_AM_ANSWER_APPLIED: end_job(model, BZ_AM_RESULT_HO_APPLIED); break;
    case BZ_AM_ANSWER_LATE: end_job(model, BZ_AM_RESULT_HO_LATE); break;
    case BZ_AM_ANSWER_LOST: end_job(model, BZ_AM_RESULT_HO_LOST); break;
    case BZ_AM_ANSWER_WITHDRAWN: end_job(model, BZ_AM_RESULT_ABORTED); break;
    case BZ_AM_ANSWER_PENDING: end_job(model, BZ_AM_RESULT_HO_ABORTED); break;
    default: end_job(model, BZ_AM_RESULT_HO_BUSY); break;
  }
}

// Results and internals

int bz_am_peak(void *handle, int rank, uint32_t *value, uint32_t *tau, uint32_t *bin) {
  model_t *model = (model_t *)handle;
  if (rank < 0 || rank >= model->peaks.count) {
    *value = 0;
    *tau = 0;
    *bin = 0;
    return 0;
  }
  *value = model->peaks.entry[rank].value;
  *tau = model->peaks.entry[rank].tau;
  *bin = model->peaks.entry[rank].bin;
  return 1;
}

uint64_t bz_am_grid_sum(void *handle) {
  return ((model_t *)handle)->sum;
}

uint32_t bz_am_grid_mean(void *handle) {
  return ((model_t *)handle)->mean;
}

uint32_t bz_am_grid(void *handle, uint32_t bin, uint32_t tau) {
  model_t *model = (model_t *)handle;
  return model->grid[(size_t)bin * model->points + tau];
}

int bz_am_sample(void *handle, uint32_t j, int32_t *i, int32_t *q) {
  model_t *model = (model_t *)handle;
  if (j >= model->stored) {
    return 0;
  }
  *i = model->capture_i[j];
  *q = model->capture_q[j];
  return 1;
}

int bz_am_replica(void *handle, uint32_t j) {
  return ((model_t *)handle)->replica[j];
}

void bz_am_spectrum(void *handle, uint32_t k, int32_t *re, int32_t *im) {
  model_t *model = (model_t *)handle;
  *re = model->cache[model->entry].re[k];
  *im = model->cache[model->entry].im[k];
}

int bz_am_cache_hit(void *handle) {
  return ((model_t *)handle)->hit;
}

int bz_am_cache_entry(void *handle) {
  return ((model_t *)handle)->entry;
}
