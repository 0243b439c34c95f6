// Checks of the acquisition model, by hand-worked cases and against NumPy
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bz_acq_model.h"

static int failures;
static const char *current_test;

#define CHECK_EQ(what, seen, expected)                                      \
  do {                                                                      \
    long long seen_value = (long long)(seen);                               \
    long long expected_value = (long long)(expected);                       \
    if (seen_value != expected_value) {                                     \
      printf("ERROR: %s: %s expected %lld seen %lld (line %d)\n",           \
             current_test, what, expected_value, seen_value, __LINE__);     \
      failures++;                                                           \
    }                                                                       \
  } while (0)

#define CHECK_TRUE(what, condition)                                         \
  do {                                                                      \
    if (!(condition)) {                                                     \
      printf("ERROR: %s: %s (line %d)\n", current_test, what, __LINE__);    \
      failures++;                                                           \
    }                                                                       \
  } while (0)

static const double pi = 3.14159265358979323846;
static uint64_t rng_state = 0x9E3779B97F4A7C15ull;

static uint32_t next_random(void) {
  rng_state = rng_state * 6364136223846793005ull + 1442695040888963407ull;
  return (uint32_t)(rng_state >> 32);
}

static double next_gaussian(void) {
  double u = (next_random() + 1.0) / 4294967297.0;
  double v = next_random() / 4294967296.0;
  return sqrt(-2.0 * log(u)) * cos(2.0 * pi * v);
}

static int quantize(double value) {
  long rounded = lround(value);
  return (int)(rounded < -8 ? -8 : (rounded > 7 ? 7 : rounded));
}

// Maximal-length sequence of 7 stages (x^7 + x^6 + 1), chip m of 127
static int msequence_chip(int chip) {
  uint32_t state = 0x7Fu;
  for (int step = 0; step < chip; step++) {
    uint32_t feedback = ((state >> 6) ^ (state >> 5)) & 1u;
    state = ((state << 1) | feedback) & 0x7Fu;
  }
  return (int)((state >> 6) & 1u);
}

// Beats of a BPSK or SinBOC(1,1) signal for a job whose acquisition rate is
// 1/ratio of the sample rate. The code period spans `points` acquisition
// samples and starts at acquisition sample `delay`.
typedef struct {
  int points;
  int ratio;
  int delay;
  int boc;
  double carrier;
  double amplitude;
  double noise;
  double second_amplitude;
  int second_delay;
} signal_t;

static void make_beat(const signal_t *signal, long beat, int *i, int *q) {
  double samples_per_chip = signal->points * (double)signal->ratio / 127.0;
  double value = 0.0;
  double re;
  double im;
  for (int path = 0; path < 2; path++) {
    double amplitude = path ? signal->second_amplitude : signal->amplitude;
    int delay = path ? signal->second_delay : signal->delay;
    if (amplitude == 0.0) {
      continue;
    }
    long position = beat - (long)delay * signal->ratio;
    long period = (long)signal->points * signal->ratio;
    position = ((position % period) + period) % period;
    double chips = position / samples_per_chip;
    int chip = (int)floor(chips);
    int bit = msequence_chip(chip);
    if (signal->boc && chips - chip >= 0.5) {
      bit ^= 1;
    }
    value += amplitude * (bit ? -1.0 : 1.0);
  }
  re = value * cos(2.0 * pi * signal->carrier * beat);
  im = value * sin(2.0 * pi * signal->carrier * beat);
  *i = quantize(re + signal->noise * next_gaussian());
  *q = quantize(im + signal->noise * next_gaussian());
}

// Registers of a job over the m-sequence above, from LFSR register A
static void setup_lfsr_job(void *model, int points, int ratio, uint32_t mix_rate, uint32_t center,
                           uint32_t step, int bins, int boc) {
  uint64_t rate = (uint64_t)((127.0 / points) * 1099511627776.0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_TAG, 0x127), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CAPTURE_CTRL, 0x00), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_MIX_RATE, mix_rate), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_DEC_RATE, ratio == 1 ? 0u : (uint32_t)(4294967296.0 / ratio)), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_BIN_CENTER, center), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_BIN_STEP, step), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_SEARCH_CTRL, (uint32_t)bins | (16u << 8) | (0u << 16)), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_EXCLUSION, 2u | (1u << 16)), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_THRESHOLD, 384u | (2048u << 16)), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_CTRL, 127u), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_LFSR_TAPS, 0x60u), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_LFSR_INIT, 0x7Fu), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_LFSR_STAGES, 0x06u), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_SUBCARRIER, boc ? 0xFFFF0000u : 0u), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_RATE_LO, (uint32_t)rate), 0);
  CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_RATE_HI, (uint32_t)(rate >> 32)), 0);
}

static void run_capture(void *model, const signal_t *signal, uint64_t first_index) {
  long beat = 0;
  while (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE) {
    int i;
    int q;
    make_beat(signal, beat, &i, &q);
    bz_am_beat(model, first_index + (uint64_t)beat, i, q);
    beat++;
  }
}

// Twiddles of the worked examples

static void test_twiddles(void) {
  int32_t re;
  int32_t im;
  current_test = "twiddles";
  bz_am_twiddle(0, 16384, 0, &re, &im);
  CHECK_EQ("W(0) re", re, 65536);
  CHECK_EQ("W(0) im", im, 0);
  bz_am_twiddle(1, 16384, 0, &re, &im);
  CHECK_EQ("W(1) re", re, 65536);
  CHECK_EQ("W(1) im", im, -25);
  bz_am_twiddle(2048, 16384, 0, &re, &im);
  CHECK_EQ("W(N/8) re", re, 46341);
  CHECK_EQ("W(N/8) im", im, -46341);
  bz_am_twiddle(2048, 16384, 1, &re, &im);
  CHECK_EQ("inverse W(N/8) im", im, 46341);
  bz_am_twiddle(64, 256, 0, &re, &im);
  CHECK_EQ("W(N/4) re", re, 0);
  CHECK_EQ("W(N/4) im", im, -65536);

  // Every twiddle within the rounding of the tables of the true root
  for (uint32_t e = 0; e < 3u * 16384u / 4u; e++) {
    double angle = -2.0 * pi * e / 16384.0;
    bz_am_twiddle(e, 16384, 0, &re, &im);
    if (fabs(re - 65536.0 * cos(angle)) > 2.2 || fabs(im - 65536.0 * sin(angle)) > 2.2) {
      CHECK_TRUE("twiddle near the root", 0);
      break;
    }
    if (re > 65536 || re < -65536 || im > 65536 || im < -65536) {
      CHECK_TRUE("twiddle within 18 bits", 0);
      break;
    }
  }
}

// Lanes and their addresses form a one-to-one map
static void test_lanes(void) {
  static int seen[16384];
  current_test = "lanes";
  for (uint32_t points = 64; points <= 16384; points *= 4) {
    memset(seen, 0, sizeof(seen));
    for (uint32_t index = 0; index < points; index++) {
      uint32_t lane = bz_am_lane(index, points);
      uint32_t address = bz_am_lane_addr(index, points);
      CHECK_TRUE("lane address in range", address < points / 8);
      seen[lane * (points / 8) + address]++;
    }
    for (uint32_t slot = 0; slot < points; slot++) {
      CHECK_EQ("slot used once", seen[slot], 1);
    }
  }
  CHECK_EQ("lane of N/4 + N/16 at 256", bz_am_lane(64 + 16, 256), 3);
  CHECK_EQ("lane address of 33 at 256", bz_am_lane_addr(33, 256), 17);
}

// Transforms, written for NumPy
static void write_fft_cases(FILE *file, uint32_t points, int inverse) {
  static int32_t re[16384];
  static int32_t im[16384];
  static int32_t in_re[16384];
  static int32_t in_im[16384];
  const int cases = 4;

  fprintf(file, "fft %u %d %d\n", points, inverse, cases);
  for (int number = 0; number < cases; number++) {
    for (uint32_t j = 0; j < points; j++) {
      switch (number) {
        case 0:
          // Full range, the corners included
          in_re[j] = (int32_t)(next_random() % 131073u) - 65536;
          in_im[j] = (int32_t)(next_random() % 131073u) - 65536;
          break;
        case 1:
          // One tone at full scale, the largest output
          in_re[j] = (int32_t)lround(65536.0 * cos(2.0 * pi * 5.0 * j / points));
          in_im[j] = (int32_t)lround(65536.0 * sin(2.0 * pi * 5.0 * j / points));
          break;
        case 2:
          // Every point at the corner of the range
          in_re[j] = (next_random() & 1u) ? 65536 : -65536;
          in_im[j] = (next_random() & 1u) ? 65536 : -65536;
          break;
        default:
          in_re[j] = (int32_t)(next_random() % 201u) - 100;
          in_im[j] = (int32_t)(next_random() % 201u) - 100;
          break;
      }
      re[j] = in_re[j];
      im[j] = in_im[j];
    }
    bz_am_fft(points, inverse, re, im);
    for (uint32_t j = 0; j < points; j++) {
      CHECK_TRUE("output within 18 bits", re[j] >= -131072 && re[j] < 131072 &&
                                              im[j] >= -131072 && im[j] < 131072);
    }
    for (uint32_t j = 0; j < points; j++) {
      fprintf(file, "%d\n", in_re[j]);
    }
    for (uint32_t j = 0; j < points; j++) {
      fprintf(file, "%d\n", in_im[j]);
    }
    for (uint32_t j = 0; j < points; j++) {
      fprintf(file, "%d\n", re[j]);
    }
    for (uint32_t j = 0; j < points; j++) {
      fprintf(file, "%d\n", im[j]);
    }
  }
}

// An impulse at 0 gives a flat spectrum of 1/N exactly
static void test_fft_impulse(void) {
  static int32_t re[1024];
  static int32_t im[1024];
  current_test = "fft impulse";
  memset(re, 0, sizeof(re));
  memset(im, 0, sizeof(im));
  re[0] = 65536;
  bz_am_fft(1024, 0, re, im);
  for (int k = 0; k < 1024; k++) {
    CHECK_EQ("flat re", re[k], 64);
    CHECK_EQ("flat im", im[k], 0);
  }
}

// Capture

static void test_capture(void) {
  void *model = bz_am_new(256, 1);
  int32_t i;
  int32_t q;
  current_test = "capture";

  // Mixer at rest, two beats per sample, shift 1: (3 * 2 + 1 * 1) = 7 each
  bz_am_write(model, BZ_AM_CODE_CTRL, 10);
  bz_am_write(model, BZ_AM_SEARCH_CTRL, 1);
  bz_am_write(model, BZ_AM_DEC_RATE, 0x80000000u);
  bz_am_write(model, BZ_AM_CAPTURE_CTRL, 0x10);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("phase after start", bz_am_phase(model), BZ_AM_PHASE_WAIT);
  bz_am_beat(model, 100, 2, 0);
  CHECK_EQ("phase in capture", bz_am_phase(model), BZ_AM_PHASE_CAPTURE);
  bz_am_beat(model, 101, 0, 1);
  CHECK_TRUE("first sample", bz_am_sample(model, 0, &i, &q));
  // SI = 2*3 + 1*1 = 7, SQ = -2*1 + 1*3 = 1, rounded at shift 1: 4 and 1
  CHECK_EQ("first I", i, 4);
  CHECK_EQ("first Q", q, 1);

  // Clamped at +-7
  bz_am_beat(model, 102, 7, 7);
  bz_am_beat(model, 103, 7, 7);
  CHECK_TRUE("second sample", bz_am_sample(model, 1, &i, &q));
  // SI = 56, SQ = 28, halved to 28 and 14
  CHECK_EQ("clamped I", i, 7);
  CHECK_EQ("clamped Q", q, 7);
  bz_am_beat(model, 104, -8, -8);
  bz_am_beat(model, 105, -8, -8);
  bz_am_sample(model, 2, &i, &q);
  CHECK_EQ("clamped low", i, -7);

  // A gap ends the job
  bz_am_beat(model, 107, 0, 0);
  CHECK_EQ("gap result", bz_am_result(model), BZ_AM_RESULT_GAP);
  CHECK_EQ("idle after gap", bz_am_busy(model), 0);

  // A break ends a running capture even with the next index, and a waiting
  // capture starts on the flagged beat
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  bz_am_break(model);
  bz_am_beat(model, 200, 1, 1);
  CHECK_EQ("started on a break", bz_am_phase(model), BZ_AM_PHASE_CAPTURE);
  bz_am_beat(model, 201, 1, 1);
  bz_am_break(model);
  CHECK_EQ("break result", bz_am_result(model), BZ_AM_RESULT_GAP);
  CHECK_EQ("idle after break", bz_am_busy(model), 0);
  bz_am_beat(model, 202, 1, 1);
  CHECK_EQ("no capture after break", bz_am_phase(model), BZ_AM_PHASE_IDLE);

  // Start at a named index, then a time-lost event
  bz_am_write(model, BZ_AM_CAPTURE_INDEX_LO, 500);
  bz_am_write(model, BZ_AM_CAPTURE_CTRL, 0x01);
  bz_am_write(model, BZ_AM_DEC_RATE, 0);
  bz_am_set_time_base(model, 1000, 10, 502);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  bz_am_beat(model, 498, 1, 1);
  bz_am_beat(model, 499, 1, 1);
  CHECK_EQ("still waiting", bz_am_phase(model), BZ_AM_PHASE_WAIT);
  bz_am_beat(model, 501, 1, 1);
  CHECK_EQ("started past the index", bz_am_phase(model), BZ_AM_PHASE_CAPTURE);
  uint32_t low;
  bz_am_read(model, BZ_AM_START_INDEX_LO, &low);
  CHECK_EQ("reported start before the switch", low, 511);
  bz_am_time_lost(model);
  CHECK_EQ("time lost result", bz_am_result(model), BZ_AM_RESULT_GAP);

  // Time lost while waiting for the start index
  bz_am_write(model, BZ_AM_CAPTURE_INDEX_LO, 900);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  bz_am_beat(model, 600, 1, 1);
  bz_am_time_lost(model);
  CHECK_EQ("time lost while waiting", bz_am_result(model), BZ_AM_RESULT_GAP);
  CHECK_EQ("idle after time lost", bz_am_busy(model), 0);

  // Bad configuration
  bz_am_write(model, BZ_AM_SEARCH_CTRL, 42);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("bad bin count", bz_am_result(model), BZ_AM_RESULT_BAD_CONFIG);
  bz_am_write(model, BZ_AM_SEARCH_CTRL, 1);
  bz_am_write(model, BZ_AM_CODE_RATE_HI, 0x80);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("code rate bit 39", bz_am_result(model), BZ_AM_RESULT_BAD_CONFIG);
  bz_am_write(model, BZ_AM_CODE_RATE_HI, 0x7F);
  bz_am_write(model, BZ_AM_CODE_CTRL, 10u | (1u << 16) | (48u << 24));
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("code channel 48", bz_am_result(model), BZ_AM_RESULT_BAD_CONFIG);
  bz_am_write(model, BZ_AM_CODE_CTRL, 10u | (48u << 24));
  bz_am_write(model, BZ_AM_HO_CTRL, 1u | (47u << 8));
  bz_am_write(model, BZ_AM_HO_CODE_RATE_HI, 0x80);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("handoff code rate bit 39", bz_am_result(model), BZ_AM_RESULT_BAD_CONFIG);
  bz_am_write(model, BZ_AM_HO_CODE_RATE_HI, 0);
  bz_am_set_channels(model, 40);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("handoff channel 47 of 40", bz_am_result(model), BZ_AM_RESULT_BAD_CONFIG);
  bz_am_write(model, BZ_AM_HO_CTRL, 47u << 8);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  CHECK_EQ("unused channels accepted", bz_am_phase(model), BZ_AM_PHASE_WAIT);
  bz_am_free(model);
}

// RAM code chips at CODE_RAM_BASE + m modulo the code RAM of the build
static void test_code_ram_wrap(void) {
  const uint32_t bases[2] = {1023u, 2049u};
  const int expected[2][4] = {{-1, 1, -1, 1}, {-1, 1, 1, 1}};
  signal_t signal = {256, 1, 0, 0, 0.0, 2.0, 0.0, 0.0, 0};
  current_test = "code_ram_wrap";

  // Chips 1 and 1023 of channel 1 are set, in a RAM of 1,024 chips
  for (int n = 0; n < 2; n++) {
    void *model = bz_am_new(256, 1);
    bz_am_set_channels(model, 2);
    bz_am_set_code_ram_chips(model, 1024);
    bz_am_code_ram(model, 1, 0, 0x2u);
    bz_am_code_ram(model, 1, 31, 0x80000000u);
    setup_lfsr_job(model, 256, 1, 0, 0, 0, 1, 0);
    CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_CTRL, 16u | (1u << 16) | (1u << 24)), 0);
    CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_RAM_BASE, bases[n]), 0);
    CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_RATE_LO, 0), 0);
    CHECK_EQ("write", bz_am_write(model, BZ_AM_CODE_RATE_HI, 0x10u), 0);
    bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
    run_capture(model, &signal, 0);
    bz_am_code(model);
    for (int chip = 0; chip < 4; chip++) {
      char what[64];
      snprintf(what, sizeof(what), "base %u chip %d", bases[n], chip);
      CHECK_EQ(what, bz_am_replica(model, 16u * (uint32_t)chip), expected[n][chip]);
    }
    bz_am_free(model);
  }
}

// Cache entries, tags and the writes that clear them
static void test_cache(void) {
  void *model = bz_am_new(256, 1);
  signal_t signal = {256, 1, 0, 0, 0.0, 2.0, 0.0, 0.0, 0};
  uint32_t status;
  current_test = "cache";

  setup_lfsr_job(model, 256, 1, 0, 0, 0, 1, 0);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 0);
  CHECK_EQ("first job misses", bz_am_code(model), 0);
  CHECK_EQ("fills entry 0", bz_am_cache_entry(model), 0);
  bz_am_search(model);

  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 1000);
  CHECK_EQ("same tag hits", bz_am_code(model), 1);
  CHECK_EQ("hit in entry 0", bz_am_cache_entry(model), 0);
  bz_am_search(model);

  // A second code goes to the free entry
  bz_am_write(model, BZ_AM_CODE_TAG, 0x55);
  bz_am_write(model, BZ_AM_CODE_SUBCARRIER, 0xFFFF0000u);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 2000);
  CHECK_EQ("new tag misses", bz_am_code(model), 0);
  CHECK_EQ("fills entry 1", bz_am_cache_entry(model), 1);
  bz_am_search(model);
  bz_am_read(model, BZ_AM_CACHE_TAGS, &status);
  CHECK_EQ("tags", status, 0x00550127u);

  // Back to the first code by its tag alone
  bz_am_write(model, BZ_AM_CODE_TAG, 0x127);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 3000);
  CHECK_EQ("old tag hits", bz_am_code(model), 1);
  bz_am_search(model);

  // A third code replaces the entry the last job did not use
  bz_am_write(model, BZ_AM_CODE_TAG, 0x99);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 4000);
  CHECK_EQ("third tag misses", bz_am_code(model), 0);
  CHECK_EQ("replaces entry 1", bz_am_cache_entry(model), 1);
  bz_am_search(model);

  // A code write clears the entry of the current tag only
  bz_am_write(model, BZ_AM_CODE_RATE_HI, 0);
  bz_am_read(model, BZ_AM_CACHE_STATUS, &status);
  CHECK_EQ("entry of the tag cleared", status, 1);
  bz_am_write(model, BZ_AM_CACHE_CTRL, 1);
  bz_am_read(model, BZ_AM_CACHE_STATUS, &status);
  CHECK_EQ("entry 0 cleared", status, 0);

  // A job aborted in its code spectrum leaves the entry invalid
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 5000);
  CHECK_EQ("busy before abort", bz_am_write(model, BZ_AM_CODE_TAG, 1), 1);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 2);
  CHECK_EQ("aborted", bz_am_result(model), BZ_AM_RESULT_ABORTED);
  bz_am_read(model, BZ_AM_CACHE_STATUS, &status);
  CHECK_EQ("aborted fill invalid", status, 0);
  bz_am_free(model);
}

// Peaks with the exclusion window, by hand
static void test_peaks(void) {
  void *model = bz_am_new(64, 1);
  uint32_t value;
  uint32_t tau;
  uint32_t bin;
  signal_t signal = {64, 1, 10, 0, 0.0, 0.0, 0.0, 0.0, 0};
  current_test = "peaks";

  // No signal, no code power: every value 0, the best is tau 0 of bin 0
  bz_am_write(model, BZ_AM_CODE_CTRL, 64);
  bz_am_write(model, BZ_AM_CODE_RATE_HI, 0);
  bz_am_write(model, BZ_AM_SEARCH_CTRL, 3);
  bz_am_write(model, BZ_AM_EXCLUSION, 1u | (1u << 16));
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 0);
  bz_am_code(model);
  CHECK_EQ("zero grid fails", bz_am_search(model), BZ_AM_PHASE_IDLE);
  CHECK_EQ("fail result", bz_am_result(model), BZ_AM_RESULT_FAIL);
  CHECK_TRUE("peak 0", bz_am_peak(model, 0, &value, &tau, &bin));
  CHECK_EQ("peak 0 tau", tau, 0);
  CHECK_EQ("peak 0 bin", bin, 0);
  // Ties go to the lower tau, then the lower bin. Tau 1 and 63 and bin 1
  // fall within the window of tau 0 in bin 0.
  {
    static const uint32_t expected_tau[4] = {0, 0, 2, 2};
    static const uint32_t expected_bin[4] = {0, 2, 0, 2};
    for (int rank = 0; rank < 4; rank++) {
      CHECK_TRUE("peak valid", bz_am_peak(model, rank, &value, &tau, &bin));
      CHECK_EQ("peak tau", tau, expected_tau[rank]);
      CHECK_EQ("peak bin", bin, expected_bin[rank]);
      CHECK_EQ("peak value", value, 0);
    }
  }
  bz_am_free(model);
}

// Handoff arithmetic on a worked case
static void test_handoff(void) {
  void *model = bz_am_new(256, 1);
  signal_t signal = {256, 2, 40, 0, 0.01, 3.0, 0.5, 0.0, 0};
  uint32_t value;
  uint32_t tau;
  uint32_t bin;
  uint64_t chip;
  uint64_t fraction;
  current_test = "handoff";

  setup_lfsr_job(model, 256, 2, 0, 0x051EB852u, 0x01000000u, 5, 0);
  bz_am_write(model, BZ_AM_THRESHOLD, 0);
  bz_am_write(model, BZ_AM_HO_CTRL, 1u | (7u << 8) | (2u << 16));
  bz_am_write(model, BZ_AM_HO_CARRIER_IF, 0);
  bz_am_write(model, BZ_AM_HO_CODE_RATE_LO, 0);
  bz_am_write(model, BZ_AM_HO_CODE_RATE_HI, 0x40);
  bz_am_write(model, BZ_AM_HO_AID_RATIO, 0x1000);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 6400);
  bz_am_code(model);
  CHECK_EQ("handoff due", bz_am_search(model), BZ_AM_PHASE_HANDOFF);
  bz_am_peak(model, 0, &value, &tau, &bin);
  CHECK_EQ("peak tau", tau, 40);
  CHECK_EQ("peak bin", bin, 2);

  // T = 200 + 4, delta = 64 * 204 - 6400 = 6656
  CHECK_EQ("sent", bz_am_handoff(model, 200), 1);
  CHECK_EQ("channel", bz_am_handoff_field(model, BZ_AM_HO_CHANNEL), 7);
  CHECK_EQ("target", bz_am_handoff_field(model, BZ_AM_HO_TARGET), 204);
  // carrier = (0x051EB852 * 2^31) >> 32
  CHECK_EQ("carrier", bz_am_handoff_field(model, BZ_AM_HO_CARRIER), 0x028F5C29u);
  {
    long long doppler = 0x028F5C29;
    long long rate = (0x40ll << 32) + ((doppler * 0x1000) >> 15);
    unsigned long long modulus = 127ull << 40;
    unsigned long long code_rate = (unsigned long long)((127.0 / 256) * 1099511627776.0);
    unsigned __int128 advance =
        (((unsigned __int128)(2 * 6656 + 1) * (unsigned long long)rate) >> 1) % modulus;
    unsigned __int128 behind = (((unsigned __int128)(2 * 40 + 1) * code_rate) >> 1) % modulus;
    unsigned long long phase = (unsigned long long)((advance + modulus - behind) % modulus);
    CHECK_EQ("code rate", bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE), rate);
    CHECK_EQ("code chip", bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP), phase >> 40);
    CHECK_EQ("code fraction", bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION),
             (phase >> 8) & 0xFFFFFFFFu);
  }
  bz_am_handoff_result(model, BZ_AM_ANSWER_APPLIED);
  CHECK_EQ("applied", bz_am_result(model), BZ_AM_RESULT_HO_APPLIED);
  chip = bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP);
  fraction = bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION);

  // A 31-chip code fills entry 1. The first code comes back by its tag alone
  // with the second one's length and rate in the registers, and its handoff
  // is the one above.
  bz_am_write(model, BZ_AM_CODE_TAG, 0x31);
  bz_am_write(model, BZ_AM_CODE_CTRL, 31);
  bz_am_write(model, BZ_AM_CODE_RATE_LO, 0x12345678u);
  bz_am_write(model, BZ_AM_CODE_RATE_HI, 0x1F);
  bz_am_write(model, BZ_AM_HO_CTRL, 0);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 12800);
  CHECK_EQ("second code misses", bz_am_code(model), 0);
  CHECK_EQ("second code in entry 1", bz_am_cache_entry(model), 1);
  bz_am_search(model);
  bz_am_write(model, BZ_AM_CODE_TAG, 0x127);
  bz_am_write(model, BZ_AM_HO_CTRL, 1u | (7u << 8) | (2u << 16));
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 6400);
  CHECK_EQ("first code hits", bz_am_code(model), 1);
  CHECK_EQ("handoff due again", bz_am_search(model), BZ_AM_PHASE_HANDOFF);
  CHECK_EQ("sent again", bz_am_handoff(model, 200), 1);
  CHECK_EQ("code chip of the entry", bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP), chip);
  CHECK_EQ("code fraction of the entry", bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION),
           fraction);
  bz_am_handoff_result(model, BZ_AM_ANSWER_APPLIED);

  // A START refused by the scheduler for time lost
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 6400);
  bz_am_code(model);
  CHECK_EQ("handoff due before a refusal", bz_am_search(model), BZ_AM_PHASE_HANDOFF);
  CHECK_EQ("sent before a refusal", bz_am_handoff(model, 200), 1);
  bz_am_handoff_result(model, BZ_AM_ANSWER_LOST);
  CHECK_EQ("refused result", bz_am_result(model), BZ_AM_RESULT_HO_LOST);
  CHECK_EQ("idle after a refusal", bz_am_busy(model), 0);

  // Time lost after the capture stops the handoff, and the search stands
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 6400);
  bz_am_time_lost(model);
  bz_am_code(model);
  CHECK_EQ("handoff due after time lost", bz_am_search(model), BZ_AM_PHASE_HANDOFF);
  CHECK_EQ("nothing sent after time lost", bz_am_handoff(model, 200), 0);
  CHECK_EQ("time lost result", bz_am_result(model), BZ_AM_RESULT_GAP);
  CHECK_TRUE("peak after time lost", bz_am_peak(model, 0, &value, &tau, &bin));
  CHECK_EQ("peak tau after time lost", tau, 40);

  // A start index past the target block is late
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 64000);
  bz_am_code(model);
  bz_am_search(model);
  CHECK_EQ("late", bz_am_handoff(model, 100), 0);
  CHECK_EQ("late result", bz_am_result(model), BZ_AM_RESULT_HO_LATE);

  // ABORT of an offered START not yet taken withdraws it and leaves the
  // SENT registers, and after the take the window's answer ends the job
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 6400);
  bz_am_code(model);
  bz_am_search(model);
  CHECK_EQ("offered", bz_am_handoff(model, 201), 1);
  CHECK_TRUE("offered chip differs", bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP) != chip);
  CHECK_EQ("abort while offered", bz_am_write(model, BZ_AM_ACQ_COMMAND, 2), 0);
  CHECK_EQ("withdrawn result", bz_am_result(model), BZ_AM_RESULT_ABORTED);
  CHECK_EQ("SENT_CODE_CHIP kept", bz_am_read(model, BZ_AM_SENT_CODE_CHIP, &value), 0);
  CHECK_EQ("SENT_CODE_CHIP of the last taken START", value, chip);
  for (int answer = 0; answer < 2; answer++) {
    bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
    run_capture(model, &signal, 6400);
    bz_am_code(model);
    bz_am_search(model);
    CHECK_EQ("offered again", bz_am_handoff(model, 200), 1);
    bz_am_handoff_taken(model);
    bz_am_write(model, BZ_AM_ACQ_COMMAND, 2);
    CHECK_EQ("busy until the answer", bz_am_busy(model), 1);
    bz_am_handoff_result(model, answer ? BZ_AM_ANSWER_PENDING : BZ_AM_ANSWER_WITHDRAWN);
    CHECK_EQ("cancel result", bz_am_result(model),
             answer ? BZ_AM_RESULT_HO_ABORTED : BZ_AM_RESULT_ABORTED);
  }
  bz_am_free(model);
}

// A whole search, written for NumPy, and its peak where the signal is
static void write_grid_case(FILE *file, uint32_t points, uint32_t periods, int bins, int boc,
                            int prod_shift, int power_shift) {
  void *model = bz_am_new(points, periods);
  signal_t signal = {(int)points, 2, 77, boc, 0.0, 1.5, 1.5, 0.0, 0};
  uint32_t center = 0x02000000u;
  uint32_t step = 0x00800000u;
  uint32_t value;
  uint32_t tau;
  uint32_t bin;
  int32_t i;
  int32_t q;

  current_test = "grid";
  // Residual frequency of bin 3: center + step, in cycles per acquisition sample
  signal.carrier = (double)(center + step) / 4294967296.0 / 2.0;
  setup_lfsr_job(model, (int)points, 2, 0, center, step, bins, boc);
  bz_am_write(model, BZ_AM_SEARCH_CTRL, (uint32_t)bins | ((uint32_t)prod_shift << 8) |
                                            ((uint32_t)power_shift << 16));
  bz_am_write(model, BZ_AM_THRESHOLD, 0);
  bz_am_write(model, BZ_AM_ACQ_COMMAND, 1);
  run_capture(model, &signal, 0);
  bz_am_code(model);
  bz_am_search(model);
  bz_am_peak(model, 0, &value, &tau, &bin);
  CHECK_EQ("grid peak tau", tau, 77);
  CHECK_EQ("grid peak bin", bin, bins / 2 + 1);

  fprintf(file, "grid %u %u %d %d %d\n", points, periods, bins, prod_shift, power_shift);
  for (int number = 0; number < bins; number++) {
    uint32_t rate = center + (uint32_t)(number - bins / 2) * step;
    uint32_t bits = 0;
    while ((1u << bits) < points) {
      bits++;
    }
    fprintf(file, "%u %u\n", rate >> (32 - bits), rate & ((1u << (32 - bits)) - 1u));
  }
  for (uint32_t j = 0; j < points * periods; j++) {
    bz_am_sample(model, j, &i, &q);
    fprintf(file, "%d %d\n", i, q);
  }
  for (uint32_t j = 0; j < points; j++) {
    fprintf(file, "%d\n", bz_am_replica(model, j));
  }
  for (int number = 0; number < bins; number++) {
    for (uint32_t t = 0; t < points; t++) {
      fprintf(file, "%u\n", bz_am_grid(model, (uint32_t)number, t));
    }
  }
  bz_am_free(model);
}

int main(int argc, char **argv) {
  const char *folder = argc > 1 ? argv[1] : ".";
  const char *script = argc > 2 ? argv[2] : "dv/acq/grid_check.py";
  char path[512];
  char command[1200];
  FILE *file;
  int status;

  test_twiddles();
  test_lanes();
  test_fft_impulse();
  test_capture();
  test_code_ram_wrap();
  test_cache();
  test_peaks();
  test_handoff();

  snprintf(path, sizeof(path), "%s/acq_numpy_cases.txt", folder);
  file = fopen(path, "w");
  if (file == NULL) {
    printf("ERROR: cannot write %s\n", path);
    return 1;
  }
  write_fft_cases(file, 256, 0);
  write_fft_cases(file, 256, 1);
  write_fft_cases(file, 1024, 0);
  write_fft_cases(file, 1024, 1);
  write_grid_case(file, 256, 2, 5, 0, 12, 0);
  write_grid_case(file, 1024, 2, 3, 1, 12, 4);
  fclose(file);

  // The NumPy check must run, a missing interpreter or package fails
  snprintf(command, sizeof(command), "python3 %s %s", script, path);
  status = system(command);
  current_test = "numpy";
  CHECK_EQ("NumPy check exit status", status, 0);

  if (failures) {
    printf("FAILED: %d checks\n", failures);
    return 1;
  }
  printf("PASSED: acquisition model\n");
  return 0;
}
