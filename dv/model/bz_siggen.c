// Signal generator for the tracking benches
#include "bz_siggen.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define MAX_CODE_LENGTH 16384
#define MAX_SECONDARY 128
#define MAX_SYMBOLS 65536
#define NUM_COMPONENTS 2

typedef struct {
  int code_length;
  uint8_t code[NUM_COMPONENTS][MAX_CODE_LENGTH];
  uint32_t subcarrier[NUM_COMPONENTS];
  uint8_t secondary[NUM_COMPONENTS][MAX_SECONDARY];
  int secondary_length[NUM_COMPONENTS];
  int secondary_first[NUM_COMPONENTS];
  int periods_per_symbol;
  uint8_t *symbols;

  double amplitude[NUM_COMPONENTS];
  int pilot_quadrature;

  double carrier_phase, carrier_rate;
  double code_phase, code_rate;

  double path2_delay, path2_amplitude, path2_phase;
} sat_t;

typedef struct {
  uint64_t noise_state;
  uint64_t code_state;
  double sample_rate;
  double noise_sigma;
  uint64_t index;
  int num_sats;
  sat_t **sats;
  int have_spare;
  double spare;
} siggen_t;

static const double two_pi = 6.283185307179586476925286766559;

// splitmix64: one stream for noise, one for codes and symbols
static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform_open(uint64_t *state) {
  return ((double)(next_random(state) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double gaussian(siggen_t *g) {
  if (g->have_spare) {
    g->have_spare = 0;
    return g->spare;
  }
  double radius = sqrt(-2.0 * log(uniform_open(&g->noise_state)));
  double angle = two_pi * uniform_open(&g->noise_state);
  g->spare = radius * sin(angle);
  g->have_spare = 1;
  return radius * cos(angle);
}

// LFSR helpers

uint32_t bz_sg_lfsr_step(uint32_t state, uint32_t taps, int stages) {
  uint32_t mask = (1u << stages) - 1u;
  uint32_t feedback = (uint32_t)__builtin_parity(state & taps & mask);
  return ((state << 1) | feedback) & mask;
}

static void lfsr_split(uint32_t stages, int *stages_a, int *stages_b) {
  *stages_a = (int)(stages & 0xFu) + 1;
  *stages_b = (int)((stages >> 4) & 0xFu) + 1;
}

static uint32_t lfsr_advance(uint32_t taps, uint32_t init, uint32_t stages,
                             int steps) {
  int stages_a, stages_b;
  lfsr_split(stages, &stages_a, &stages_b);
  uint32_t a = init & 0xFFFFu & ((1u << stages_a) - 1u);
  uint32_t b = (init >> 16) & ((1u << stages_b) - 1u);
  for (int step = 0; step < steps; step++) {
    a = bz_sg_lfsr_step(a, taps & 0xFFFFu, stages_a);
    b = bz_sg_lfsr_step(b, taps >> 16, stages_b);
  }
  return (b << 16) | a;
}

int bz_sg_lfsr_chip(uint32_t taps, uint32_t init, uint32_t stages, int chip) {
  int stages_a, stages_b;
  lfsr_split(stages, &stages_a, &stages_b);
  uint32_t state = lfsr_advance(taps, init, stages, chip);
  return (int)((((state & 0xFFFFu) >> (stages_a - 1)) ^
                (state >> (16 + stages_b - 1))) &
               1u);
}

uint32_t bz_sg_lfsr_state(uint32_t taps, uint32_t init, uint32_t stages,
                          int code_chip, int code_length) {
  int chip = ((code_chip - 2) % code_length + code_length) % code_length;
  return lfsr_advance(taps, init, stages, chip);
}

// Generator

void *bz_sg_new(uint32_t seed, double sample_rate_hz, double noise_sigma) {
  siggen_t *g = (siggen_t *)calloc(1, sizeof(siggen_t));
  g->noise_state = 0x6E6F697365000000ull ^ seed;
  g->code_state = 0x636F646573000000ull ^ ((uint64_t)seed << 1);
  g->sample_rate = sample_rate_hz;
  g->noise_sigma = noise_sigma;
  return g;
}

void bz_sg_free(void *handle) {
  siggen_t *g = (siggen_t *)handle;
  if (!g) return;
  for (int s = 0; s < g->num_sats; s++) {
    free(g->sats[s]->symbols);
    free(g->sats[s]);
  }
  free(g->sats);
  free(g);
}

int bz_sg_add_sat(void *handle, int code_length) {
  siggen_t *g = (siggen_t *)handle;
  sat_t *sat = (sat_t *)calloc(1, sizeof(sat_t));
  if (code_length < 1) code_length = 1;
  if (code_length > MAX_CODE_LENGTH) code_length = MAX_CODE_LENGTH;
  sat->code_length = code_length;
  g->sats = (sat_t **)realloc(g->sats, (size_t)(g->num_sats + 1) * sizeof(sat_t *));
  g->sats[g->num_sats] = sat;
  return g->num_sats++;
}

static sat_t *get_sat(void *handle, int sat) {
  siggen_t *g = (siggen_t *)handle;
  return (sat >= 0 && sat < g->num_sats) ? g->sats[sat] : NULL;
}

void bz_sg_set_code_chip(void *handle, int sat, int component, int chip,
                         int bit) {
  sat_t *s = get_sat(handle, sat);
  if (!s || chip < 0 || chip >= s->code_length) return;
  s->code[component & 1][chip] = (uint8_t)(bit & 1);
}

void bz_sg_random_code(void *handle, int sat, int component) {
  siggen_t *g = (siggen_t *)handle;
  sat_t *s = get_sat(handle, sat);
  if (!s) return;
  for (int chip = 0; chip < s->code_length; chip++)
    s->code[component & 1][chip] = (uint8_t)(next_random(&g->code_state) & 1u);
}

void bz_sg_lfsr_code(void *handle, int sat, int component, uint32_t taps,
                     uint32_t init, uint32_t stages) {
  sat_t *s = get_sat(handle, sat);
  if (!s) return;
  int stages_a, stages_b;
  lfsr_split(stages, &stages_a, &stages_b);
  uint32_t a = init & 0xFFFFu & ((1u << stages_a) - 1u);
  uint32_t b = (init >> 16) & ((1u << stages_b) - 1u);
  for (int chip = 0; chip < s->code_length; chip++) {
    s->code[component & 1][chip] =
        (uint8_t)(((a >> (stages_a - 1)) ^ (b >> (stages_b - 1))) & 1u);
    a = bz_sg_lfsr_step(a, taps & 0xFFFFu, stages_a);
    b = bz_sg_lfsr_step(b, taps >> 16, stages_b);
  }
}

int bz_sg_code_chip(void *handle, int sat, int component, int chip) {
  sat_t *s = get_sat(handle, sat);
  if (!s || chip < 0 || chip >= s->code_length) return 0;
  return s->code[component & 1][chip];
}

uint32_t bz_sg_code_word(void *handle, int sat, int component, int word) {
  uint32_t value = 0;
  for (int bit = 0; bit < 32; bit++)
    value |= (uint32_t)bz_sg_code_chip(handle, sat, component, 32 * word + bit)
             << bit;
  return value;
}

void bz_sg_set_power(void *handle, int sat, double cn0_dbhz,
                     double pilot_fraction, int pilot_quadrature) {
  siggen_t *g = (siggen_t *)handle;
  sat_t *s = get_sat(handle, sat);
  if (!s) return;

  // C/N0 = C fs / (2 sigma^2) for complex noise of sigma per component
  double carrier_power = pow(10.0, cn0_dbhz / 10.0) * 2.0 * g->noise_sigma *
                         g->noise_sigma / g->sample_rate;
  s->amplitude[0] = sqrt(carrier_power * (1.0 - pilot_fraction));
  s->amplitude[1] = sqrt(carrier_power * pilot_fraction);
  s->pilot_quadrature = pilot_quadrature;
}

void bz_sg_set_subcarrier(void *handle, int sat, int component,
                          uint32_t pattern) {
  sat_t *s = get_sat(handle, sat);
  if (s) s->subcarrier[component & 1] = pattern;
}

void bz_sg_set_motion(void *handle, int sat, double carrier_phase,
                      double carrier_rate, double code_phase,
                      double code_rate) {
  sat_t *s = get_sat(handle, sat);
  if (!s) return;
  s->carrier_phase = carrier_phase;
  s->carrier_rate = carrier_rate;
  s->code_phase = code_phase;
  s->code_rate = code_rate;
}

void bz_sg_set_secondary(void *handle, int sat, int component, int length,
                         int first_index) {
  sat_t *s = get_sat(handle, sat);
  if (!s || length < 0 || length > MAX_SECONDARY) return;
  s->secondary_length[component & 1] = length;
  s->secondary_first[component & 1] = first_index;
}

void bz_sg_set_secondary_chip(void *handle, int sat, int component,
                              int index, int bit) {
  sat_t *s = get_sat(handle, sat);
  if (!s || index < 0 || index >= MAX_SECONDARY) return;
  s->secondary[component & 1][index] = (uint8_t)(bit & 1);
}

void bz_sg_set_data(void *handle, int sat, int periods_per_symbol) {
  siggen_t *g = (siggen_t *)handle;
  sat_t *s = get_sat(handle, sat);
  if (!s) return;
  s->periods_per_symbol = periods_per_symbol;
  if (!s->symbols) s->symbols = (uint8_t *)malloc(MAX_SYMBOLS);
  for (int symbol = 0; symbol < MAX_SYMBOLS; symbol++)
    s->symbols[symbol] = (uint8_t)(next_random(&g->code_state) & 1u);
}

int bz_sg_data_bit(void *handle, int sat, int symbol) {
  sat_t *s = get_sat(handle, sat);
  if (!s || !s->symbols || s->periods_per_symbol <= 0 || symbol < 0) return 0;
  return s->symbols[symbol % MAX_SYMBOLS];
}

void bz_sg_set_path2(void *handle, int sat, double delay, double amplitude,
                     double phase) {
  sat_t *s = get_sat(handle, sat);
  if (!s) return;
  s->path2_delay = delay;
  s->path2_amplitude = amplitude;
  s->path2_phase = phase;
}

// Baseband value of one component at code phase `phase` (chips)
static double component_value(const sat_t *s, int component, double phase) {
  if (phase < 0.0) return 0.0;
  double periods = floor(phase / s->code_length);
  double within = phase - periods * s->code_length;
  int chip = (int)floor(within);
  if (chip >= s->code_length) chip = s->code_length - 1;
  int sub = (int)floor((within - chip) * 32.0);
  if (sub > 31) sub = 31;
  int64_t period = (int64_t)periods;

  int bit = s->code[component][chip];
  bit ^= (int)((s->subcarrier[component] >> sub) & 1u);
  int length = s->secondary_length[component];
  if (length > 0) {
    int64_t index = (s->secondary_first[component] + period) % length;
    bit ^= s->secondary[component][index];
  }
  if (component == 0 && s->periods_per_symbol > 0 && s->symbols)
    bit ^= s->symbols[(period / s->periods_per_symbol) % MAX_SYMBOLS];
  return bit ? -1.0 : 1.0;
}

static void sat_value(const sat_t *s, double code_phase, double carrier_phase,
                      double scale, double *i, double *q) {
  double data = s->amplitude[0] * component_value(s, 0, code_phase);
  double pilot = s->amplitude[1] * component_value(s, 1, code_phase);
  double re = data, im = 0.0;
  if (s->pilot_quadrature)
    im += pilot;
  else
    re += pilot;
  double c = cos(two_pi * carrier_phase), sn = sin(two_pi * carrier_phase);
  *i += scale * (re * c - im * sn);
  *q += scale * (re * sn + im * c);
}

void bz_sg_next(void *handle, int *i, int *q) {
  siggen_t *g = (siggen_t *)handle;
  double k = (double)g->index;
  double value_i = 0.0, value_q = 0.0;

  for (int n = 0; n < g->num_sats; n++) {
    const sat_t *s = g->sats[n];
    double code_phase = s->code_phase + k * s->code_rate;
    double carrier_phase = s->carrier_phase + k * s->carrier_rate;
    carrier_phase -= floor(carrier_phase);
    sat_value(s, code_phase, carrier_phase, 1.0, &value_i, &value_q);
    if (s->path2_amplitude != 0.0)
      sat_value(s, code_phase - s->path2_delay,
                carrier_phase + s->path2_phase, s->path2_amplitude, &value_i,
                &value_q);
  }

  value_i += g->noise_sigma * gaussian(g);
  value_q += g->noise_sigma * gaussian(g);

  double rounded_i = floor(value_i + 0.5), rounded_q = floor(value_q + 0.5);
  *i = rounded_i < -8.0 ? -8 : rounded_i > 7.0 ? 7 : (int)rounded_i;
  *q = rounded_q < -8.0 ? -8 : rounded_q > 7.0 ? 7 : (int)rounded_q;
  g->index++;
}

uint64_t bz_sg_index(void *handle) { return ((siggen_t *)handle)->index; }

// Expected C/N0

static double normal_cdf(double x) { return 0.5 * erfc(-x / sqrt(2.0)); }

// Mean and mean square of the rounded and clamped output for input s
static void quantizer_moments(double s, double sigma, double *mean,
                              double *square) {
  *mean = 0.0;
  *square = 0.0;
  for (int level = -8; level <= 7; level++) {
    double upper = level == 7 ? 1.0 : normal_cdf((level + 0.5 - s) / sigma);
    double lower = level == -8 ? 0.0 : normal_cdf((level - 0.5 - s) / sigma);
    *mean += level * (upper - lower);
    *square += (double)level * level * (upper - lower);
  }
}

double bz_sg_cn0_expected(void *handle, int sat, int component,
                          int dump_periods, int window_dumps) {
  siggen_t *g = (siggen_t *)handle;
  sat_t *s = get_sat(handle, sat);
  if (!s || s->code_rate <= 0.0 || g->noise_sigma <= 0.0) return -1000.0;
  double amplitude = s->amplitude[component & 1];
  if (amplitude <= 0.0) return -1000.0;

  // Rounding to 4 bits: small-signal gain and output noise
  double step = 1.0e-3 * g->noise_sigma, high, low, square, mean;
  quantizer_moments(step, g->noise_sigma, &high, &square);
  quantizer_moments(-step, g->noise_sigma, &low, &square);
  quantizer_moments(0.0, g->noise_sigma, &mean, &square);
  double gain = (high - low) / (2.0 * step);
  double noise_variance = square - mean * mean;

  double period_samples = s->code_length / s->code_rate;
  double snr_period = gain * gain * amplitude * amplitude * period_samples /
                      (2.0 * noise_variance);

  // Carrier table angles
  static const int table_cos[8] = {3, 1, -1, -3, -3, -1, 1, 3};
  static const int table_sin[8] = {1, 3, 3, 1, -1, -3, -3, -1};
  double table_angle[8];
  for (int k = 0; k < 8; k++) table_angle[k] = atan2(table_sin[k], table_cos[k]);

  // The coherent span is the dump, or the window for one-period dumps
  int span = dump_periods > 1 ? dump_periods : window_dumps;
  if (span < 2 || span > 64) return -1000.0;

  // Replica phase error averaged over the starting carrier and code phases.
  // The replica follows the signal exactly, so only the table's step is left.
  enum { STARTS = 64 };
  double signal_sum = 0.0, noise_sum = 0.0;
  for (int start = 0; start < STARTS; start++) {
    double carrier = (start + 0.5) / STARTS;
    double offset = fmod((start + 0.5) * 0.6180339887498949, 1.0);
    double rho_re[64] = {0.0}, rho_im[64] = {0.0}, samples[64] = {0.0};
    for (long k = 0;; k++) {
      int period = (int)floor((k + offset) * s->code_rate / s->code_length);
      if (period >= span) break;
      double phase = carrier + k * s->carrier_rate;
      phase -= floor(phase);
      int sector = (int)floor(8.0 * phase) & 7;
      double error = two_pi * phase - table_angle[sector];
      rho_re[period] += cos(error);
      rho_im[period] += sin(error);
      samples[period] += 1.0;
    }
    double total_re = 0.0, total_im = 0.0, power = 0.0, noise = 0.0;
    for (int m = 0; m < span; m++) {
      double re = rho_re[m] / period_samples, im = rho_im[m] / period_samples;
      total_re += re;
      total_im += im;
      power += re * re + im * im;
      noise += samples[m] / period_samples;
    }
    double narrow = total_re * total_re + total_im * total_im;
    signal_sum += snr_period * (narrow - power);
    noise_sum += snr_period * (span * power - narrow) + (span - 1) * noise;
  }
  return 10.0 * log10(signal_sum / noise_sum);
}
