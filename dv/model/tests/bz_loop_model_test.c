// Hand-worked checks of the loop processor model
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bz_loop_model.h"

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

#define CHECK_NEAR(what, seen, expected, tolerance)                         \
  do {                                                                      \
    double seen_value = (seen);                                             \
    double expected_value = (expected);                                     \
    if (fabs(seen_value - expected_value) > (tolerance)) {                  \
      printf("ERROR: %s: %s expected %.3f seen %.3f (line %d)\n",           \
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

static unsigned chan_address(int channel, int word) {
  return BZ_LM_CHAN_BASE + BZ_LM_CHAN_STRIDE * (unsigned)channel +
         4u * (unsigned)word;
}

static unsigned gain_word(unsigned gain, unsigned shift) {
  return gain | (shift << 24);
}

static void set_word(void *m, int channel, int word, unsigned value) {
  CHECK_EQ("settings write accepted",
           bz_lm_write(m, chan_address(channel, word), value, 0xF, 0), 0);
}

static unsigned read_word(void *m, unsigned address) {
  unsigned data = 0;
  CHECK_EQ("read accepted", bz_lm_read(m, address, &data), 0);
  return data;
}

typedef struct {
  int i, q;
} tap_t;

// Data-component dump with early, prompt and late taps
static int data_dump(void *m, int channel, unsigned long long end_index,
                     int coasted, tap_t early, tap_t prompt, tap_t late) {
  for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
    bz_lm_dump_sum(m, t, 0, 0);
    bz_lm_dump_sum(m, t, 1, 0);
  }
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_EARLY, 0, (unsigned)early.i);
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_EARLY, 1, (unsigned)early.q);
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_PROMPT, 0, (unsigned)prompt.i);
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_PROMPT, 1, (unsigned)prompt.q);
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_LATE, 0, (unsigned)late.i);
  bz_lm_dump_sum(m, BZ_LM_TAP_DATA_LATE, 1, (unsigned)late.q);
  bz_lm_dump_field(m, BZ_LM_DUMP_CHANNEL, (unsigned long long)channel);
  bz_lm_dump_field(m, BZ_LM_DUMP_GENERATION, 3);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_END, 1);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_END, 0);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_LENGTH, 1);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_LENGTH, 0);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_WIPED, 0);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_WIPED, 0);
  bz_lm_dump_field(m, BZ_LM_DUMP_COASTED, (unsigned long long)coasted);
  bz_lm_dump_field(m, BZ_LM_DUMP_END_INDEX, end_index);
  return bz_lm_dump(m);
}

static void test_arithmetic(void) {
  current_test = "arithmetic";

  // CORDIC worked step by step, including the -1 that Y settles to
  CHECK_EQ("mag (100, 0)", bz_lm_cordic(100, 0, 0), 172);
  CHECK_EQ("atan (100, 0)", bz_lm_cordic(100, 0, 1), -7);
  CHECK_EQ("atan2 (100, 0)", bz_lm_cordic(100, 0, 2), -7);
  CHECK_EQ("mag (-100, 0)", bz_lm_cordic(-100, 0, 0), 172);
  CHECK_EQ("atan2 (-100, 0)", bz_lm_cordic(-100, 0, 2), 32761);
  CHECK_EQ("mag (50, 0)", bz_lm_cordic(50, 0, 0), 91);
  CHECK_EQ("atan (50, 0)", bz_lm_cordic(50, 0, 1), -169);
  CHECK_EQ("mag (5000, 0)", bz_lm_cordic(5000, 0, 0), 8238);
  CHECK_EQ("atan (5000, 0)", bz_lm_cordic(5000, 0, 1), 1);
  CHECK_EQ("mag (10000, 0)", bz_lm_cordic(10000, 0, 0), 16471);
  CHECK_EQ("mag (0, 0)", bz_lm_cordic(0, 0, 0), 0);
  CHECK_EQ("atan (0, 0)", bz_lm_cordic(0, 0, 1), 18181);

  // Angles of larger vectors against the arctangent
  CHECK_NEAR("atan (10000, 10000)", bz_lm_cordic(10000, 10000, 1), 8192, 4);
  CHECK_NEAR("atan2 (-10000, 10000)", bz_lm_cordic(-10000, 10000, 2), 24576, 4);
  CHECK_NEAR("atan2 (-10000, -10000)", bz_lm_cordic(-10000, -10000, 2),
             -24576, 4);
  CHECK_NEAR("mag (12000, -9000)", bz_lm_cordic(12000, -9000, 0),
             1.6468 * 15000, 8);

  // Divider
  CHECK_EQ("div by zero", bz_lm_div(5, 0), 0);
  CHECK_EQ("div saturates negative", bz_lm_div(-10, 10), -32767);
  CHECK_EQ("div saturates positive", bz_lm_div(10, 5), 32767);
  CHECK_EQ("div 1/3", bz_lm_div(1, 3), 10922);
  CHECK_EQ("div -1/3", bz_lm_div(-1, 3), -10922);
  CHECK_EQ("div 0", bz_lm_div(0, 7), 0);
  CHECK_EQ("div 81/263", bz_lm_div(81, 263), 10092);

  // lg table
  CHECK_EQ("lg 1", bz_lm_lg(1), 0);
  CHECK_EQ("lg 3", bz_lm_lg(3), 406);
  CHECK_EQ("lg 9", bz_lm_lg(9), 812);
  CHECK_EQ("lg 32", bz_lm_lg(32), 1280);
  CHECK_EQ("lg 36", bz_lm_lg(36), 1324);
  CHECK_EQ("lg 63", bz_lm_lg(63), 1530);
  CHECK_EQ("lg 100", bz_lm_lg(100), 1701);

  // Normalization shift
  CHECK_EQ("shift 0", bz_lm_norm_shift(0), 0);
  CHECK_EQ("shift 16383", bz_lm_norm_shift(16383), 0);
  CHECK_EQ("shift 16384", bz_lm_norm_shift(16384), 1);
  CHECK_EQ("shift 2^31", bz_lm_norm_shift(1ull << 31), 18);
}

// CORDIC and divider against the library functions over random vectors.
// The truncated shifts leave angle errors of several 2^-16 cycle, so only
// vectors longer than 4096 are held to a bound.
static void test_arithmetic_random(void) {
  unsigned state = 12345;
  int worst_angle = 0;
  current_test = "arithmetic_random";
  for (int k = 0; k < 20000; k++) {
    int x, y, magnitude, angle, numerator;
    unsigned denominator;
    double turn, error;
    state = state * 1103515245u + 12345u;
    x = (int)((state >> 8) % 32769u) - 16384;
    state = state * 1103515245u + 12345u;
    y = (int)((state >> 8) % 32769u) - 16384;
    if (hypot(x, y) < 4096) {
      continue;
    }
    magnitude = bz_lm_cordic(x, y, 0);
    CHECK_NEAR("magnitude", magnitude, 1.64676 * hypot(x, y), 16);
    angle = bz_lm_cordic(x, y, 2);
    turn = atan2(y, x) / 6.283185307179586 * 65536;
    error = fabs(angle - turn);
    if (error > 32768) {
      error = 65536 - error;
    }
    if ((int)error > worst_angle) {
      worst_angle = (int)error;
    }
    CHECK_NEAR("atan2", error, 0, 12);
    if (x != 0) {
      turn = atan((double)y / x) / 6.283185307179586 * 65536;
      CHECK_NEAR("atan", bz_lm_cordic(x, y, 1), turn, 12);
    }

    numerator = x * 1000 + y;
    denominator = (unsigned)(abs(y) * 1000 + abs(x));
    if ((unsigned)abs(numerator) < denominator) {
      double quotient = floor(fabs((double)numerator) * 32768 / denominator);
      CHECK_EQ("div", bz_lm_div(numerator, denominator),
               numerator < 0 ? -quotient : quotient);
    } else if (denominator != 0) {
      CHECK_EQ("div saturated", bz_lm_div(numerator, denominator),
               numerator < 0 ? -32767 : 32767);
    }
  }
  CHECK_TRUE("angle error within bounds", worst_angle <= 12);
}

// Two loop dumps of a data channel worked by hand: EML, PLL second order,
// DLL first order, channel 1 with carrier aiding
static void test_filter_step(void) {
  void *m = bz_lm_new(48);
  const tap_t early = {100, 0};
  const tap_t prompt_first = {100, 0};
  const tap_t prompt_second = {50, 0};
  const tap_t late = {50, 0};
  const unsigned long long base_rate = 1ull << 38;
  current_test = "filter_step";

  for (int c = 0; c < 2; c++) {
    unsigned ctrl = BZ_LM_CTRL_ENABLE | (c ? BZ_LM_CTRL_CARRIER_AIDING : 0);
    set_word(m, c, BZ_LM_REG_LOOP_CTRL, ctrl);
    set_word(m, c, BZ_LM_REG_PLL_K1, gain_word(3, 20));
    set_word(m, c, BZ_LM_REG_PLL_K2, gain_word(1, 10));
    set_word(m, c, BZ_LM_REG_DLL_K1, gain_word(5, 15));
    set_word(m, c, BZ_LM_REG_AID_RATIO, 1000);
    set_word(m, c, BZ_LM_REG_LOCK_THRESH, 8 | (0xFFFFu << 16));
    set_word(m, c, BZ_LM_REG_CN0_THRESH, 400);
    bz_lm_job(m, c, 1, 0, 0, 3, 1000, base_rate, 10);
  }
  CHECK_EQ("CN0 after start", (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0),
           -32768);

  for (int c = 0; c < 2; c++) {
    long long aid = c ? -1 : 0;
    CHECK_EQ("first dump updates",
             data_dump(m, c, 704, 0, early, prompt_first, late), BZ_LM_UPDATE);
    CHECK_EQ("e_code", bz_lm_disc(m, BZ_LM_DISC_CODE), 10092);
    CHECK_EQ("e_phase", (long long)bz_lm_disc(m, BZ_LM_DISC_PHASE), -7);
    CHECK_EQ("no e_freq", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 0);
    CHECK_EQ("channel", bz_lm_update(m, BZ_LM_UPD_CHANNEL), c);
    CHECK_EQ("generation", bz_lm_update(m, BZ_LM_UPD_GENERATION), 3);
    CHECK_EQ("apply index", bz_lm_update(m, BZ_LM_UPD_APPLY_INDEX), 832);
    CHECK_EQ("rate", bz_lm_update(m, BZ_LM_UPD_RATE), 999);
    CHECK_EQ("code rate", bz_lm_update(m, BZ_LM_UPD_CODE_RATE),
             base_rate + 98 + aid);
    CHECK_EQ("phase lock", bz_lm_status(m, c, BZ_LM_ST_PHASE_LOCK), 1);
    CHECK_EQ("freq lock", bz_lm_status(m, c, BZ_LM_ST_FREQ_LOCK), 0);
    CHECK_EQ("code lock", bz_lm_status(m, c, BZ_LM_ST_CODE_LOCK), 0);

    CHECK_EQ("second dump updates",
             data_dump(m, c, 768, 0, early, prompt_second, late),
             BZ_LM_UPDATE);
    CHECK_EQ("e_phase", (long long)bz_lm_disc(m, BZ_LM_DISC_PHASE), -169);
    CHECK_EQ("e_freq valid", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);
    CHECK_EQ("e_freq", bz_lm_disc(m, BZ_LM_DISC_FREQ), 1);
    CHECK_EQ("rate", bz_lm_update(m, BZ_LM_UPD_RATE), 999);
    CHECK_EQ("code rate", bz_lm_update(m, BZ_LM_UPD_CODE_RATE),
             base_rate + 98 + aid);
    CHECK_EQ("phase lock", bz_lm_status(m, c, BZ_LM_ST_PHASE_LOCK), 0);
    CHECK_EQ("freq lock", bz_lm_status(m, c, BZ_LM_ST_FREQ_LOCK), 1);
    // Window shift 5, rounded: q = 3 and 2, u = 12, v = 1, lg 918 - 0
    CHECK_EQ("CN0", (long long)bz_lm_status(m, c, BZ_LM_ST_CN0), 2764);
    CHECK_EQ("code lock", bz_lm_status(m, c, BZ_LM_ST_CODE_LOCK), 1);
    CHECK_EQ("status end", bz_lm_status(m, c, BZ_LM_ST_END_INDEX), 768);
  }
  CHECK_EQ("LOOP_UPDATES", read_word(m, BZ_LM_GLOBAL_BASE), 4);
  CHECK_EQ("LOOP_RATE", read_word(m, chan_address(1, BZ_LM_REG_LOOP_RATE)), 999);
  CHECK_EQ("LOOP_STATUS",
           read_word(m, chan_address(0, BZ_LM_REG_LOOP_STATUS)),
           0x2 | 0x4 | 0x8 | (2764u << 16));
  CHECK_EQ("CN0_VALID", bz_lm_status(m, 0, BZ_LM_ST_CN0_VALID), 1);
  CHECK_EQ("LOOP_CODE_RATE_LO",
           read_word(m, chan_address(0, BZ_LM_REG_LOOP_CODE_RATE_LO)), 98);
  CHECK_EQ("LOOP_CODE_RATE_HI",
           read_word(m, chan_address(0, BZ_LM_REG_LOOP_CODE_RATE_HI)), 0x40);

  // Coasting: 256 coasted samples per block, held while 256 * coasted > span
  CHECK_EQ("held at span 255", data_dump(m, 0, 768 + 255, 1, early,
                                         prompt_first, late), BZ_LM_HELD);
  CHECK_EQ("LOOP_HELD", read_word(m, BZ_LM_GLOBAL_BASE + 4), 1);
  CHECK_EQ("not held at span 256", data_dump(m, 0, 768 + 511, 1, early,
                                             prompt_first, late),
           BZ_LM_UPDATE);
  CHECK_EQ("no e_freq after a held dump",
           bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 0);
  CHECK_EQ("apply index", bz_lm_update(m, BZ_LM_UPD_APPLY_INDEX), 768 + 511 + 128);

  // The first window after the held dump closes one dump later
  CHECK_EQ("CN0 kept", (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0), 2764);

  // A stop clears the flags and CN0
  bz_lm_job(m, 0, 0, 1, 0, 0, 0, 0, 0);
  CHECK_EQ("CN0 after stop", (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0),
           -32768);
  CHECK_EQ("code lock after stop", bz_lm_status(m, 0, BZ_LM_ST_CODE_LOCK), 0);
  CHECK_EQ("CN0_VALID after stop", bz_lm_status(m, 0, BZ_LM_ST_CN0_VALID), 0);
  CHECK_EQ("no lock lost counted for a stop", read_word(m, BZ_LM_GLOBAL_BASE + 8),
           0);
  bz_lm_free(m);
}

// Period powers of a dump: nI, nQ and wb
typedef struct {
  long long sum_i, sum_q;
  unsigned long long power;
} powers_t;

static const powers_t no_powers = {0, 0, 0};

// Dump of one component with equal early, prompt and late taps (very early
// and very late too for the pilot), and its period powers
static int powers_dump(void *m, int channel, int generation, int pilot,
                       int length, int wiped, int coasted,
                       unsigned long long end_index, tap_t prompt,
                       powers_t powers) {
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_PILOT_NI : BZ_LM_DUMP_DATA_NI,
                   (unsigned long long)powers.sum_i);
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_PILOT_NQ : BZ_LM_DUMP_DATA_NQ,
                   (unsigned long long)powers.sum_q);
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_PILOT_WB : BZ_LM_DUMP_DATA_WB,
                   powers.power);
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_DATA_NI : BZ_LM_DUMP_PILOT_NI, 0);
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_DATA_NQ : BZ_LM_DUMP_PILOT_NQ, 0);
  bz_lm_dump_field(m, pilot ? BZ_LM_DUMP_DATA_WB : BZ_LM_DUMP_PILOT_WB, 0);
  int first = pilot ? BZ_LM_TAP_PILOT_VERY_EARLY : BZ_LM_TAP_DATA_EARLY;
  int taps = pilot ? 5 : 3;
  for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
    int used = t >= first && t < first + taps;
    bz_lm_dump_sum(m, t, 0, used ? (unsigned)prompt.i : 0);
    bz_lm_dump_sum(m, t, 1, used ? (unsigned)prompt.q : 0);
  }
  bz_lm_dump_field(m, BZ_LM_DUMP_CHANNEL, (unsigned long long)channel);
  bz_lm_dump_field(m, BZ_LM_DUMP_GENERATION, (unsigned long long)generation);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_END, 1);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_END, 1);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_LENGTH, (unsigned long long)length);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_LENGTH, (unsigned long long)length);
  bz_lm_dump_field(m, BZ_LM_DUMP_DATA_WIPED, (unsigned long long)wiped);
  bz_lm_dump_field(m, BZ_LM_DUMP_PILOT_WIPED, (unsigned long long)wiped);
  bz_lm_dump_field(m, BZ_LM_DUMP_COASTED, (unsigned long long)coasted);
  bz_lm_dump_field(m, BZ_LM_DUMP_END_INDEX, end_index);
  return bz_lm_dump(m);
}

static int component_dump(void *m, int channel, int generation, int pilot,
                          int length, int wiped, int coasted,
                          unsigned long long end_index, tap_t prompt) {
  return powers_dump(m, channel, generation, pilot, length, wiped, coasted,
                     end_index, prompt, no_powers);
}

// Saturated coasted count, stale generations and a component switch
static void test_control(void) {
  void *m = bz_lm_new(4);
  const tap_t prompt = {100, 0};
  current_test = "control";

  set_word(m, 0, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  bz_lm_job(m, 0, 1, 0, 0, 5, 1000, 1ull << 38, 10);

  // 255 holds even over a span where 255 blocks are under a quarter
  CHECK_EQ("saturated count held",
           component_dump(m, 0, 5, 0, 1, 0, 255, 640 + 255 * 256 * 2, prompt),
           BZ_LM_HELD);
  CHECK_EQ("LOOP_HELD", read_word(m, BZ_LM_GLOBAL_BASE + 4), 1);
  CHECK_EQ("254 under the limit updates",
           component_dump(m, 0, 5, 0, 1, 0, 254, 640 + 255 * 256 * 4, prompt),
           BZ_LM_UPDATE);

  // Dumps of another generation change nothing, not even the history
  CHECK_EQ("older generation ignored",
           component_dump(m, 0, 4, 0, 1, 0, 0, 200000, prompt), BZ_LM_IGNORED);
  CHECK_EQ("newer generation ignored",
           component_dump(m, 0, 6, 0, 1, 0, 0, 200000, prompt), BZ_LM_IGNORED);
  CHECK_EQ("own generation taken",
           component_dump(m, 0, 5, 0, 1, 0, 0, 200064, prompt), BZ_LM_UPDATE);
  CHECK_EQ("history survives the ignored dumps",
           bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);
  CHECK_EQ("LOOP_UPDATES", read_word(m, BZ_LM_GLOBAL_BASE), 2);
  bz_lm_job(m, 0, 1, 0, 0, 6, 1000, 1ull << 38, 3200);
  CHECK_EQ("old generation after a restart ignored",
           component_dump(m, 0, 5, 0, 1, 0, 0, 204864, prompt), BZ_LM_IGNORED);
  CHECK_EQ("new generation taken",
           component_dump(m, 0, 6, 0, 1, 0, 0, 204928, prompt), BZ_LM_UPDATE);
  CHECK_EQ("first dump of the new generation has no e_freq",
           bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 0);

  // Component switch with the same length and wipe state
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  bz_lm_job(m, 1, 1, 0, 0, 2, 0, 0, 10);
  CHECK_EQ("data dump", component_dump(m, 1, 2, 0, 4, 1, 0, 704, prompt),
           BZ_LM_UPDATE);
  CHECK_EQ("second data dump", component_dump(m, 1, 2, 0, 4, 1, 0, 960, prompt),
           BZ_LM_UPDATE);
  CHECK_EQ("data history valid", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_PILOT);
  bz_lm_job(m, 1, 0, 0, 1, 0, 0, 0, 0);
  CHECK_EQ("pilot dump", component_dump(m, 1, 2, 1, 4, 1, 0, 1216, prompt),
           BZ_LM_UPDATE);
  CHECK_EQ("data history not used for the pilot",
           bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 0);
  CHECK_EQ("second pilot dump",
           component_dump(m, 1, 2, 1, 4, 1, 0, 1472, prompt), BZ_LM_UPDATE);
  CHECK_EQ("pilot history valid", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);
  bz_lm_free(m);
}

// Third-order loop across a length change, worked by hand. K3 = 8000 << 14
// and e_phase = -7 give a term of -917504000. With L = 4 then L = 2:
// H1 = -3670016000, F1 = F0 - 14680064000, rate 1000 - 4;
// H2 = -5505024000, F2 = F0 - 25690112000, rate 1000 - 6.
static void test_third_order(void) {
  void *m = bz_lm_new(1);
  const tap_t prompt = {100, 0};
  current_test = "third_order";
  set_word(m, 0, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_PLL_THIRD);
  set_word(m, 0, BZ_LM_REG_PLL_K3, gain_word(8000, 14));
  bz_lm_job(m, 0, 1, 0, 0, 1, 1000, 1ull << 38, 10);
  CHECK_EQ("first dump", component_dump(m, 0, 1, 0, 4, 0, 0, 704, prompt),
           BZ_LM_UPDATE);
  CHECK_EQ("e_phase", (long long)bz_lm_disc(m, BZ_LM_DISC_PHASE), -7);
  CHECK_EQ("rate after L = 4", bz_lm_update(m, BZ_LM_UPD_RATE), 996);
  CHECK_EQ("second dump", component_dump(m, 0, 1, 0, 2, 0, 0, 832, prompt),
           BZ_LM_UPDATE);
  CHECK_EQ("rate after L = 2", bz_lm_update(m, BZ_LM_UPD_RATE), 994);
  bz_lm_free(m);
}

// C/N0 of a wiped pilot and of a Costas pilot, windows of two dumps, k = 0
static void test_cn0(void) {
  void *m = bz_lm_new(2);
  const tap_t up = {64, 32};
  const tap_t flipped = {-64, 32};
  const unsigned costas = BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_PILOT;
  current_test = "cn0";

  // CN0_BIT leaves every pilot loop as it was
  for (int c = 0; c < 2; c++) {
    set_word(m, c, BZ_LM_REG_LOOP_CTRL, costas | (20u << BZ_LM_CTRL_CN0_BIT_SHIFT));
    bz_lm_job(m, c, 1, 0, 0, 7, 0, 0, 10);
  }

  // A sign flip on a wiped pilot is noise: sI = 0, sQ = 2, u < 0
  component_dump(m, 0, 7, 1, 1, 1, 0, 704, up);
  component_dump(m, 0, 7, 1, 1, 1, 0, 768, flipped);
  CHECK_EQ("wiped pilot not folded",
           (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0), -32768);

  // The same prompts folded as Costas: sI = 4, sQ = 0, u = 6, v = 4
  component_dump(m, 1, 7, 1, 1, 0, 0, 704, up);
  component_dump(m, 1, 7, 1, 1, 0, 0, 768, flipped);
  CHECK_EQ("Costas pilot folded", (long long)bz_lm_status(m, 1, BZ_LM_ST_CN0),
           451);

  bz_lm_free(m);
}

// Windows of a synced data-only channel inside the data bits, windows of two
// dumps, k = 0. The prompts give q = (2, 1), (2, -1) and (-2, 1).
static void test_cn0_bit(void) {
  void *m = bz_lm_new(3);
  const tap_t up = {64, 32};
  const tap_t down = {64, -32};
  const tap_t flipped = {-64, 32};
  const tap_t large = {900, 0};
  const unsigned data_only = BZ_LM_CTRL_ENABLE | (3u << BZ_LM_CTRL_CN0_BIT_SHIFT);
  current_test = "cn0_bit";
  for (int c = 0; c < 3; c++) {
    set_word(m, c, BZ_LM_REG_LOOP_CTRL, data_only);
    bz_lm_job(m, c, 1, 0, 0, 7, 0, 0, 10);
  }

  // Inside a bit a flip is not folded: sI = 0, sQ = 2, u < 0
  component_dump(m, 0, 7, 0, 1, 0, 0, 704, up);
  component_dump(m, 0, 7, 0, 1, 1, 0, 768, up);
  component_dump(m, 0, 7, 0, 1, 1, 0, 832, flipped);
  CHECK_EQ("no fold inside a bit", (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0),
           -32768);

  // The third dump of the bit opens a window that the next bit discards
  component_dump(m, 0, 7, 0, 1, 1, 0, 896, large);
  component_dump(m, 0, 7, 0, 1, 1, 0, 960, up);
  CHECK_EQ("window dropped at the bit edge",
           (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0), -32768);
  component_dump(m, 0, 7, 0, 1, 1, 0, 1024, down);
  CHECK_EQ("window of the new bit", (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0),
           451);

  // Without a discard the window would close on the large prompt
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  bz_lm_job(m, 1, 0, 0, 1, 0, 0, 0, 0);
  component_dump(m, 1, 7, 0, 1, 1, 0, 704, up);
  component_dump(m, 1, 7, 0, 1, 1, 0, 768, flipped);
  CHECK_EQ("CN0_BIT = 0 folds", (long long)bz_lm_status(m, 1, BZ_LM_ST_CN0), 451);

  // A held dump moves the bit position too
  component_dump(m, 2, 7, 0, 1, 0, 0, 704, up);
  component_dump(m, 2, 7, 0, 1, 1, 0, 768, up);
  CHECK_EQ("held", component_dump(m, 2, 7, 0, 1, 1, 255, 832, up), BZ_LM_HELD);
  component_dump(m, 2, 7, 0, 1, 1, 0, 896, large);
  component_dump(m, 2, 7, 0, 1, 1, 0, 960, up);
  CHECK_EQ("held dump counted in the bit",
           (long long)bz_lm_status(m, 2, BZ_LM_ST_CN0), -32768);
  component_dump(m, 2, 7, 0, 1, 1, 0, 1024, down);
  CHECK_EQ("window after the held dump",
           (long long)bz_lm_status(m, 2, BZ_LM_ST_CN0), 451);
  bz_lm_free(m);
}

// Period sums rounded to a step of 4 as the integration unit does
// (tracking core specification, Integration and dump)
static long long round_period(long long sum) {
  long long value = sum + 2;
  value = value >= 0 ? value / 4 : -((-value + 3) / 4);
  if (value < -(1ll << 17)) {
    return -(1ll << 17);
  }
  return value > (1ll << 17) - 1 ? (1ll << 17) - 1 : value;
}

static powers_t period_powers(const tap_t *periods, int length) {
  powers_t out = {0, 0, 0};
  for (int p = 0; p < length; p++) {
    long long i = round_period(periods[p].i);
    long long q = round_period(periods[p].q);
    out.sum_i += i;
    out.sum_q += q;
    out.power += (unsigned long long)(i * i + q * q);
  }
  return out;
}

static tap_t periods_prompt(const tap_t *periods, int length) {
  tap_t out = {0, 0};
  for (int p = 0; p < length; p++) {
    out.i += periods[p].i;
    out.q += periods[p].q;
  }
  return out;
}

static powers_t make_powers(long long sum_i, long long sum_q,
                            unsigned long long power) {
  powers_t out;
  out.sum_i = sum_i;
  out.sum_q = sum_q;
  out.power = power;
  return out;
}

// A dump of `length` periods of a data channel from its period powers, with
// a prompt of four times the narrowband sums
static int data_periods(void *m, int channel, int length, int coasted,
                        unsigned long long end_index, powers_t powers) {
  tap_t prompt = {(int)(4 * powers.sum_i), (int)(4 * powers.sum_q)};
  return powers_dump(m, channel, 1, 0, length, 1, coasted, end_index, prompt,
                     powers);
}

static long long cn0_of(void *m, int channel) {
  return (long long)bz_lm_status(m, channel, BZ_LM_ST_CN0);
}

static long long cn0_valid(void *m, int channel) {
  return (long long)bz_lm_status(m, channel, BZ_LM_ST_CN0_VALID);
}

static unsigned cn0_ctrl(int cn0_k, int cn0_m, int pilot) {
  return BZ_LM_CTRL_ENABLE | (pilot ? BZ_LM_CTRL_PILOT : 0) |
         ((unsigned)cn0_k << BZ_LM_CTRL_CN0_K_SHIFT) |
         ((unsigned)cn0_m << BZ_LM_CTRL_CN0_M_SHIFT) |
         (20u << BZ_LM_CTRL_CN0_BIT_SHIFT);
}

// C/N0 from the periods inside dumps of two or more periods, worked by hand
// from the loop processor specification (C/N0 estimator, Longer dumps)
static void test_cn0_periods(void) {
  enum { CHANNELS = 10 };
  void *m = bz_lm_new(CHANNELS);
  static const tap_t bit_one[4] = {{400, 80}, {384, -48}, {416, 16}, {368, 32}};
  static const tap_t bit_two[4] = {
      {-360, 40}, {-392, 24}, {-384, 48}, {-384, 32}};
  static const tap_t straddle[4] = {
      {-360, 40}, {-392, 24}, {384, 48}, {384, 32}};
  static const tap_t example_one[4] = {
      {401, 81}, {383, -50}, {417, 17}, {366, 33}};
  static const tap_t example_two[4] = {
      {-361, 41}, {-391, 23}, {-385, 49}, {-383, 31}};
  powers_t one, two, across;
  unsigned long long end = 704;
  current_test = "cn0_periods";

  // The period sums round to those of the example in the specification
  one = period_powers(example_one, 4);
  two = period_powers(example_two, 4);
  CHECK_EQ("example nI", one.sum_i, 392);
  CHECK_EQ("example nQ", one.sum_q, 20);
  CHECK_EQ("example wb", one.power, 39120);
  CHECK_EQ("example second nI", two.sum_i, -380);
  CHECK_EQ("example second wb", two.power, 36480);
  one = period_powers(bit_one, 4);
  two = period_powers(bit_two, 4);
  across = period_powers(straddle, 4);
  CHECK_EQ("tie rounds up", round_period(2), 1);
  CHECK_EQ("negative tie rounds up", round_period(-2), 0);
  CHECK_EQ("period sum clamped", round_period(1ll << 20), (1ll << 17) - 1);
  CHECK_EQ("negative period sum clamped", round_period(-(1ll << 21)),
           -(1ll << 17));

  set_word(m, 0, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(1, 0, 0));
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(1, 1, 1));
  set_word(m, 2, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(0, 1, 0));
  set_word(m, 3, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(0, 0, 0));
  set_word(m, 4, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(2, 0, 0));
  set_word(m, 5, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(2, 0, 0));
  set_word(m, 6, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(1, 0, 0));
  set_word(m, 7, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(0, 1, 0));
  set_word(m, 8, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(0, 1, 0));
  set_word(m, 9, BZ_LM_REG_LOOP_CTRL, cn0_ctrl(0, 0, 1));
  for (int c = 0; c < CHANNELS; c++) {
    set_word(m, c, BZ_LM_REG_CN0_THRESH, 0);
    bz_lm_job(m, c, 1, 0, 0, 1, 0, 0, 10);
  }

  // L = 4, M = 2, k = 1: the example of the specification. The first window
  // gives c = 4930 but (4 - 1) 2 min(1, 3) = 6 < 12 leaves it invalid. The
  // second, with the same dumps, has A' = 224820, B' = 56700, u = 168120,
  // v = 1980 and c = (4444 - 2798) 771 >>> 8 = 4957.
  data_periods(m, 0, 4, 0, end += 256, one);
  data_periods(m, 0, 4, 0, end += 256, two);
  CHECK_EQ("L = 4 first window invalid", cn0_valid(m, 0), 0);
  CHECK_EQ("L = 4 CN0 kept from the start", cn0_of(m, 0), -32768);
  CHECK_EQ("LOOP_STATUS without CN0_VALID",
           read_word(m, chan_address(0, BZ_LM_REG_LOOP_STATUS)) & 0x8u, 0);
  data_periods(m, 0, 4, 0, end += 256, one);
  data_periods(m, 0, 4, 0, end += 256, two);
  CHECK_EQ("L = 4 second window valid", cn0_valid(m, 0), 1);
  CHECK_EQ("L = 4 CN0", cn0_of(m, 0), 4957);
  CHECK_EQ("LOOP_STATUS with CN0_VALID",
           read_word(m, chan_address(0, BZ_LM_REG_LOOP_STATUS)),
           0x4u | 0x8u | (4957u << 16) |
               (read_word(m, chan_address(0, BZ_LM_REG_LOOP_STATUS)) & 0x3u));
  CHECK_EQ("code lock", bz_lm_status(m, 0, BZ_LM_ST_CODE_LOCK), 1);

  // A coasted dump adds nothing and clears nothing
  data_periods(m, 0, 4, 1, end += 256 * 4, make_powers(5, -5, 1));
  CHECK_EQ("coasted dump keeps CN0_VALID", cn0_valid(m, 0), 1);
  CHECK_EQ("coasted dump keeps CN0", cn0_of(m, 0), 4957);
  CHECK_EQ("coasted dump keeps the history",
           bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);

  // A length change clears the estimate but not CN0, and the count of
  // windows starts again: L = 5, M = 2, k = 1 needs two windows
  data_periods(m, 0, 5, 0, end += 320, make_powers(1126, -2, 1 << 24));
  CHECK_EQ("length change clears CN0_VALID", cn0_valid(m, 0), 0);
  CHECK_EQ("length change keeps CN0", cn0_of(m, 0), 4957);
  CHECK_EQ("code lock kept", bz_lm_status(m, 0, BZ_LM_ST_CODE_LOCK), 1);
  for (int d = 0; d < 3; d++) {
    data_periods(m, 0, 5, 0, end += 320, make_powers(1126, -2, 1 << 24));
    CHECK_EQ("after a length change", cn0_valid(m, 0), d == 2);
  }

  // RATES, a held dump and a START each clear it
  bz_lm_rates(m, 0, 0, 0);
  data_periods(m, 0, 5, 0, end += 320, make_powers(1126, -2, 1 << 24));
  CHECK_EQ("RATES clears CN0_VALID", cn0_valid(m, 0), 0);
  for (int d = 0; d < 4; d++) {
    data_periods(m, 0, 5, 0, end += 320, make_powers(1126, -2, 1 << 24));
  }
  CHECK_EQ("valid again", cn0_valid(m, 0), 1);
  CHECK_EQ("held", data_periods(m, 0, 5, 255, end += 320, one), BZ_LM_HELD);
  CHECK_EQ("held dump keeps CN0_VALID", cn0_valid(m, 0), 1);
  data_periods(m, 0, 5, 0, end += 320, make_powers(1126, -2, 1 << 24));
  CHECK_EQ("dump after a held one clears CN0_VALID", cn0_valid(m, 0), 0);
  bz_lm_job(m, 0, 1, 0, 0, 1, 0, 0, 100);
  CHECK_EQ("START clears CN0_VALID", cn0_valid(m, 0), 0);
  CHECK_EQ("START sets CN0 to the floor", cn0_of(m, 0), -32768);

  // L = 2 pilot, M = 4, k = 1: 1 x 4 x min(nwin, 3) reaches 12 at the third
  // window. The windows give c = 5041, 3349 and 2334.
  end = 704;
  for (int d = 0; d < 12; d++) {
    tap_t periods[2] = {{1000 + 40 * d, -200 + 12 * d},
                        {960 - 20 * d, -180 + 8 * d}};
    powers_dump(m, 1, 1, 1, 2, 1, 0, end += 128, periods_prompt(periods, 2),
                period_powers(periods, 2));
    if (d % 4 == 3) {
      CHECK_EQ("L = 2 valid from the third window", cn0_valid(m, 1), d == 11);
      CHECK_EQ("L = 2 CN0", cn0_of(m, 1), d == 11 ? 2334 : -32768);
    }
  }

  // L = 5, M = 4, k = 0: wb of 25 bits sets t = 3, and nI = 9004 and -8996
  // are ties, rounded up to 1126 and -1124. nbp = 5062530, wbp = 1040271,
  // u = 4022259, v = 138825 and c = 3767, valid at once (4 x 4 x 1 = 16).
  data_periods(m, 2, 5, 0, 1024, make_powers(9004, -12, 16777300));
  data_periods(m, 2, 5, 0, 1344, make_powers(-8996, 20, 16500000));
  data_periods(m, 2, 5, 0, 1664, make_powers(9012, 4, 16900000));
  CHECK_EQ("L = 5 window open", cn0_valid(m, 2), 0);
  data_periods(m, 2, 5, 0, 1984, make_powers(-8988, -28, 16400000));
  CHECK_EQ("L = 5 valid after one window", cn0_valid(m, 2), 1);
  CHECK_EQ("L = 5 CN0", cn0_of(m, 2), 3767);

  // L = 5, M = 2, k = 0: 4 x 2 x 1 = 8 never reaches 12
  end = 704;
  for (int d = 0; d < 40; d++) {
    data_periods(m, 3, 5, 0, end += 320, make_powers(200, 10, 9000));
  }
  CHECK_EQ("L = 5 with the shortest filter never valid", cn0_valid(m, 3), 0);
  CHECK_EQ("L = 5 with the shortest filter keeps the floor", cn0_of(m, 3),
           -32768);

  // L = 20, M = 2, k = 2: wb of 40 bits sets t = 10. nbp = 7458047,
  // wbp = 1179648, u = 1569599, v = 4033729 and c = -1061.
  data_periods(m, 4, 20, 0, 2000,
               make_powers(2000000, -300000, (1ull << 39) + (1ull << 37) + 12345));
  data_periods(m, 4, 20, 0, 3280,
               make_powers(-1900000, 350000, (1ull << 39) + 999));
  CHECK_EQ("L = 20 valid after one window", cn0_valid(m, 4), 1);
  CHECK_EQ("L = 20 CN0", cn0_of(m, 4), -1061);

  // Clamps at 2^31 - 1: a second dump far above the first (t = 0) fills nbp,
  // then a huge wb fills wbp. c = -3235, then u < 0.
  data_periods(m, 5, 20, 0, 2000, make_powers(100, -50, (1ull << 20) - 1));
  data_periods(m, 5, 20, 0, 3280,
               make_powers((1ll << 22) - 1, -(1ll << 22), 1ull << 30));
  CHECK_EQ("nbp clamped", cn0_of(m, 5), -3235);
  data_periods(m, 5, 20, 0, 4560, make_powers(100, -50, (1ull << 20) - 1));
  data_periods(m, 5, 20, 0, 5840, make_powers(0, 0, (1ull << 40) - 1));
  CHECK_EQ("wbp clamped", cn0_of(m, 5), -32768);
  CHECK_EQ("valid at the floor", cn0_valid(m, 5), 1);

  // Coasted dumps between those of the example change nothing: c = 4957
  end = 704;
  data_periods(m, 6, 4, 0, end += 256, one);
  data_periods(m, 6, 4, 2, end += 256 * 4, make_powers(-400, 0, 160000));
  data_periods(m, 6, 4, 0, end += 256, two);
  data_periods(m, 6, 4, 0, end += 256, one);
  data_periods(m, 6, 4, 1, end += 256 * 4, make_powers(0, 0, 0));
  CHECK_EQ("coasted dump closes no window", cn0_valid(m, 6), 0);
  data_periods(m, 6, 4, 0, end += 256, two);
  CHECK_EQ("coasted dumps skipped", cn0_of(m, 6), 4957);

  // A dump across a bit edge loses its narrowband power. M = 4, k = 0,
  // valid at once (3 x 4 = 12). Aligned: nbp = 599520, c = 4930. With the
  // edge inside the second dump: nI = 4, nbp = 455136, c = 801.
  data_periods(m, 7, 4, 0, 960, one);
  data_periods(m, 7, 4, 0, 1216, two);
  data_periods(m, 7, 4, 0, 1472, one);
  data_periods(m, 7, 4, 0, 1728, two);
  CHECK_EQ("aligned dumps", cn0_of(m, 7), 4930);
  data_periods(m, 8, 4, 0, 960, one);
  data_periods(m, 8, 4, 0, 1216, across);
  data_periods(m, 8, 4, 0, 1472, one);
  data_periods(m, 8, 4, 0, 1728, two);
  CHECK_EQ("bit edge inside a dump", cn0_of(m, 8), 801);

  // One-period dumps skip a coasted dump too: the window of two closes on
  // the third dump, as if the second were not there
  {
    const tap_t up = {64, 32};
    const tap_t down = {64, -32};
    component_dump(m, 9, 1, 1, 1, 1, 0, 704, up);
    component_dump(m, 9, 1, 1, 1, 1, 1, 1024, down);
    CHECK_EQ("one-period coasted dump closes no window", cn0_of(m, 9), -32768);
    CHECK_EQ("one-period window open", cn0_valid(m, 9), 0);
    component_dump(m, 9, 1, 1, 1, 1, 0, 1088, down);
    CHECK_EQ("one-period window after a coasted dump", cn0_of(m, 9), 451);
    CHECK_EQ("one-period CN0_VALID", cn0_valid(m, 9), 1);
  }
  bz_lm_free(m);
}

// Gaussian noise from a fixed seed
static unsigned long long noise_state;

static double uniform(void) {
  noise_state ^= noise_state >> 12;
  noise_state ^= noise_state << 25;
  noise_state ^= noise_state >> 27;
  return ((double)((noise_state * 0x2545F4914F6CDD1Dull) >> 11) + 0.5) /
         9007199254740992.0;
}

static double gaussian(void) {
  return sqrt(-2.0 * log(uniform())) * cos(6.28318530717958647692 * uniform());
}

typedef struct {
  double mean_db;
  double float_db;
  int windows;
  int limits;
  int invalid;
} cn0_run_t;

// Mean CN0 of a synced channel, data-only with 20-period bits or a wiped
// pilot. The sums of one period have a noise of 2000 in I and in Q, and the
// carrier phase is 0.3 rad, with white jitter of 3 degrees between dumps of
// two or more periods. CN0 is read after every dump from window 16 on, from
// the bit-exact model and from the floating-point model.
static cn0_run_t cn0_data_run(double cn0_dbhz, int length, int cn0_m,
                              int bit_periods, int bits, int pilot) {
  const double noise = 2000.0;
  const double amplitude =
      noise * sqrt(2.0 * pow(10.0, (cn0_dbhz - 30.0) / 10.0));
  const double jitter = 3.0 * 6.28318530717958647692 / 360.0;
  const int window = 2 << cn0_m;
  const int dumps_per_bit = 20 / length;
  const int windows_per_bit =
      length < bit_periods ? dumps_per_bit / window : 0;
  const unsigned ctrl = BZ_LM_CTRL_ENABLE | (pilot ? BZ_LM_CTRL_PILOT : 0) |
                        (3u << BZ_LM_CTRL_CN0_K_SHIFT) |
                        ((unsigned)cn0_m << BZ_LM_CTRL_CN0_M_SHIFT) |
                        ((unsigned)bit_periods << BZ_LM_CTRL_CN0_BIT_SHIFT);
  void *m = bz_lm_new(1);
  void *real = bz_lf_new(1);
  unsigned long long end_index = 704;
  cn0_run_t run = {0, 0, 0, 0, 0};
  double sum_db = 0;
  double float_sum_db = 0;
  int readings = 0;
  int dumps = 0;

  set_word(m, 0, BZ_LM_REG_LOOP_CTRL, ctrl);
  bz_lm_job(m, 0, 1, 0, 0, 1, 0, 0, 10);
  bz_lf_settings(real, 0, BZ_LM_REG_LOOP_CTRL, ctrl);
  bz_lf_start(real, 0, 0, 0, 10);

  // Before the sync, one period per dump
  for (int k = 0; k < 7; k++) {
    tap_t prompt = {(int)lround(amplitude * cos(0.3) + noise * gaussian()),
                    (int)lround(amplitude * sin(0.3) + noise * gaussian())};
    component_dump(m, 0, 1, pilot, 1, 0, 0, end_index, prompt);
    end_index += 128;
  }

  for (int b = 0; b < bits; b++) {
    double bit = pilot ? 1.0 : (uniform() < 0.5 ? -1.0 : 1.0);
    for (int d = 0; d < dumps_per_bit; d++) {
      end_index += 128ull * (unsigned long long)length;
      if (length == 1) {
        double spread = noise * sqrt((double)length);
        tap_t prompt = {
            (int)lround(bit * length * amplitude * cos(0.3) + spread * gaussian()),
            (int)lround(bit * length * amplitude * sin(0.3) + spread * gaussian())};
        component_dump(m, 0, 1, pilot, length, 1, 0, end_index, prompt);
      } else {
        double phase = 0.3 + jitter * gaussian();
        tap_t periods[20];
        double real_i = 0, real_q = 0, real_power = 0;
        for (int p = 0; p < length; p++) {
          double i = bit * amplitude * cos(phase) + noise * gaussian();
          double q = bit * amplitude * sin(phase) + noise * gaussian();
          periods[p].i = (int)lround(i);
          periods[p].q = (int)lround(q);
          real_i += i;
          real_q += q;
          real_power += i * i + q * q;
        }
        powers_dump(m, 0, 1, pilot, length, 1, 0, end_index,
                    periods_prompt(periods, length),
                    period_powers(periods, length));
        for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
          int used = pilot ? t >= BZ_LM_TAP_PILOT_VERY_EARLY &&
                                 t <= BZ_LM_TAP_PILOT_VERY_LATE
                           : t <= BZ_LM_TAP_DATA_LATE;
          bz_lf_dump_sum(real, t, 0, used ? real_i : 0);
          bz_lf_dump_sum(real, t, 1, used ? real_q : 0);
        }
        bz_lf_dump_power(real, real_i, real_q, real_power);
        for (int f = 0; f < BZ_LM_NUM_DUMP_FIELDS; f++) {
          bz_lf_dump_field(real, f, 0);
        }
        bz_lf_dump_field(real, BZ_LM_DUMP_GENERATION, 1);
        bz_lf_dump_field(real, pilot ? BZ_LM_DUMP_PILOT_END : BZ_LM_DUMP_DATA_END,
                         1);
        bz_lf_dump_field(real,
                         pilot ? BZ_LM_DUMP_PILOT_LENGTH : BZ_LM_DUMP_DATA_LENGTH,
                         (unsigned long long)length);
        bz_lf_dump_field(real,
                         pilot ? BZ_LM_DUMP_PILOT_WIPED : BZ_LM_DUMP_DATA_WIPED, 1);
        bz_lf_dump_field(real, BZ_LM_DUMP_END_INDEX, end_index);
        CHECK_EQ("float update", bz_lf_dump(real), BZ_LM_UPDATE);
      }
      dumps++;
      if (dumps >= 16 * window) {
        long long cn0 = (long long)bz_lm_status(m, 0, BZ_LM_ST_CN0);
        if (!bz_lm_status(m, 0, BZ_LM_ST_CN0_VALID)) {
          run.invalid++;
        }
        if (cn0 == -32768 || cn0 == 32767) {
          run.limits++;
        } else {
          sum_db += (double)cn0 / 256.0 + 30.0;
          float_sum_db += length == 1 ? 0
                                      : bz_lf_result(real, 0, BZ_LF_RESULT_STATUS,
                                                     BZ_LM_ST_CN0) /
                                                256.0 +
                                            30.0;
          readings++;
        }
      }
    }
  }
  run.windows = length < bit_periods ? bits * windows_per_bit
                                     : bits * dumps_per_bit / window;
  run.mean_db = readings > 0 ? sum_db / readings : 0;
  run.float_db = readings > 0 ? float_sum_db / readings : 0;
  bz_lm_free(m);
  bz_lf_free(real);
  return run;
}

// Dumps after bit sync at 30, 40 and 50 dB-Hz: the mean estimate must be
// within 1 dB of the truth. Data-only 1 ms and 20 ms dumps with 20-period
// bits, and 2 ms dumps of a wiped pilot.
static void test_cn0_data(void) {
  static const struct {
    int length, cn0_m, bits, pilot;
  } cases[] = {{1, 1, 2000, 0}, {1, 3, 4000, 0}, {20, 3, 8000, 0},
               {2, 1, 2000, 1}};
  current_test = "cn0_data";
  noise_state = 0x5EED0C0FFEEull;
  for (unsigned c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    for (int level = 30; level <= 50; level += 10) {
      cn0_run_t run = cn0_data_run(level, cases[c].length, cases[c].cn0_m, 20,
                                   cases[c].bits, cases[c].pilot);
      printf("INFO  cn0_data: %2d ms %s dumps, windows of %2d, %d dB-Hz: mean "
             "%.2f dB-Hz over %d windows",
             cases[c].length, cases[c].pilot ? "pilot" : "data ",
             2 << cases[c].cn0_m, level, run.mean_db, run.windows);
      if (cases[c].length > 1) {
        printf(", floating-point model %.2f dB-Hz", run.float_db);
        CHECK_NEAR("floating-point mean CN0 in dB-Hz", run.float_db,
                   (double)level, 1.0);
      }
      printf("\n");
      CHECK_EQ("CN0 at its limits", run.limits, 0);
      CHECK_EQ("readings without CN0_VALID", run.invalid, 0);
      CHECK_NEAR("mean CN0 in dB-Hz", run.mean_db, (double)level, 1.0);
    }
  }

  // Sign-aligned data dumps, for comparison only
  {
    cn0_run_t run = cn0_data_run(30, 1, 3, 0, 4000, 0);
    printf("INFO  cn0_data: 1 ms dumps aligned by sign, windows of 16, 30 "
           "dB-Hz: mean %.2f dB-Hz over %d windows\n",
           run.mean_db, run.windows);
  }
}

// Gain bit 17 is not part of the gain, AID_RATIO bit 17 is
static void test_gain_width(void) {
  void *m = bz_lm_new(4);
  const tap_t early = {100, 0};
  const tap_t prompt = {100, 0};
  const tap_t late = {50, 0};
  unsigned long long rates[4];
  current_test = "gain_width";
  for (int c = 0; c < 4; c++) {
    unsigned bit17 = (c & 1) ? 0x20000u : 0;
    set_word(m, c, BZ_LM_REG_LOOP_CTRL,
             BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_CARRIER_AIDING);
    set_word(m, c, BZ_LM_REG_PLL_K1, gain_word(3 | bit17, 20));
    set_word(m, c, BZ_LM_REG_DLL_K1, gain_word(5 | bit17, 15));
    set_word(m, c, BZ_LM_REG_AID_RATIO, c < 2 ? 1000 : 0x20000u | 1000);
    bz_lm_job(m, c, 1, 0, 0, 3, 1000, 1ull << 38, 10);
    CHECK_EQ("dump", data_dump(m, c, 704, 0, early, prompt, late),
             BZ_LM_UPDATE);
    CHECK_EQ("rate", bz_lm_update(m, BZ_LM_UPD_RATE), 999);
    rates[c] = bz_lm_update(m, BZ_LM_UPD_CODE_RATE);
  }
  CHECK_EQ("gain bit 17 ignored", rates[1], rates[0]);
  CHECK_EQ("code rate", rates[0], (1ull << 38) + 98 - 1);

  // (999 - 1000) * (2^17 + 1000) >>> 15 = -5
  CHECK_EQ("AID_RATIO bit 17 used", rates[2], (1ull << 38) + 98 - 5);

  // Shift 31 takes bit 28: gain 1 at shift 31 is gain 2^16 at shift 15, and
  // e_phase = -7 gives 1000 - 3.5, rounded down
  for (int c = 0; c < 2; c++) {
    set_word(m, c, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
    set_word(m, c, BZ_LM_REG_PLL_K1, c ? gain_word(1u << 16, 15) : gain_word(1, 31));
    bz_lm_job(m, c, 1, 0, 0, 3, 1000, 1ull << 38, 10);
    CHECK_EQ("dump", data_dump(m, c, 704, 0, early, prompt, late),
             BZ_LM_UPDATE);
    CHECK_EQ("e_phase", (long long)bz_lm_disc(m, BZ_LM_DISC_PHASE), -7);
    CHECK_EQ("rate with a wide shift", bz_lm_update(m, BZ_LM_UPD_RATE), 996);
  }
  bz_lm_free(m);
}

static void test_registers(void) {
  void *m = bz_lm_new(48);
  unsigned data = 0;
  current_test = "registers";

  // Byte strobes and reserved bits
  set_word(m, 5, BZ_LM_REG_PLL_K1, 0xFFFFFFFFu);
  CHECK_EQ("reserved bits read 0",
           read_word(m, chan_address(5, BZ_LM_REG_PLL_K1)), 0x1F01FFFF);
  set_word(m, 5, BZ_LM_REG_LOOP_CTRL, 0xFFFFFFFFu);
  CHECK_EQ("LOOP_CTRL keeps 23 bits",
           read_word(m, chan_address(5, BZ_LM_REG_LOOP_CTRL)), 0x007FFFFF);
  set_word(m, 5, BZ_LM_REG_AID_RATIO, 0xFFFFFFFFu);
  CHECK_EQ("AID_RATIO keeps 18 bits",
           read_word(m, chan_address(5, BZ_LM_REG_AID_RATIO)), 0x0003FFFF);
  CHECK_EQ("strobe write",
           bz_lm_write(m, chan_address(5, BZ_LM_REG_EXT_AIDING), 0x11223344u,
                       0x5, 0), 0);
  CHECK_EQ("strobed bytes only",
           read_word(m, chan_address(5, BZ_LM_REG_EXT_AIDING)), 0x00220044);

  // Writes while pending, to read-only and unmapped words
  CHECK_EQ("pending write fails",
           bz_lm_write(m, chan_address(5, BZ_LM_REG_EXT_AIDING), 1, 0xF, 1), 1);
  CHECK_EQ("pending write changes nothing",
           read_word(m, chan_address(5, BZ_LM_REG_EXT_AIDING)), 0x00220044);
  CHECK_EQ("LOOP_STATUS is read-only",
           bz_lm_write(m, chan_address(5, BZ_LM_REG_LOOP_STATUS), 1, 0xF, 0),
           1);
  CHECK_EQ("LOOP_UPDATES is read-only",
           bz_lm_write(m, BZ_LM_GLOBAL_BASE, 1, 0xF, 0), 1);
  CHECK_EQ("0x40C unmapped", bz_lm_read(m, 0x0040Cu, &data), 1);
  CHECK_EQ("0x4FC unmapped", bz_lm_read(m, 0x004FCu, &data), 1);
  CHECK_EQ("channel 48 unmapped", bz_lm_read(m, chan_address(48, 0), &data), 1);
  CHECK_EQ("failed read gives 0", data, 0);
  CHECK_EQ("0x08FFC unmapped", bz_lm_write(m, 0x08FFCu, 1, 0xF, 0), 1);
  CHECK_EQ("channel 47 mapped", bz_lm_read(m, chan_address(47, 0xF), &data), 0);

  // Staged settings reach the loops only through a job
  set_word(m, 5, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  {
    const tap_t tap = {100, 0};
    CHECK_EQ("disabled channel ignores dumps",
             data_dump(m, 5, 704, 0, tap, tap, tap), BZ_LM_IGNORED);
    bz_lm_job(m, 5, 1, 0, 0, 3, 0, 0, 10);
    CHECK_EQ("started channel takes dumps",
             data_dump(m, 5, 704, 0, tap, tap, tap), BZ_LM_UPDATE);
    set_word(m, 5, BZ_LM_REG_LOOP_CTRL, 0);
    CHECK_EQ("staged disable waits for the job",
             data_dump(m, 5, 768, 0, tap, tap, tap), BZ_LM_UPDATE);
    bz_lm_job(m, 5, 0, 0, 1, 0, 0, 0, 0);
    CHECK_EQ("settings job disables",
             data_dump(m, 5, 832, 0, tap, tap, tap), BZ_LM_IGNORED);
  }

  bz_lm_reset(m);
  CHECK_EQ("reset clears staged settings",
           read_word(m, chan_address(5, BZ_LM_REG_PLL_K1)), 0);
  CHECK_EQ("reset clears LOOP_UPDATES", read_word(m, BZ_LM_GLOBAL_BASE), 0);
  bz_lm_free(m);
}

// The floating-point model follows the bit-exact one to within rounding
static void test_float_model(void) {
  void *exact = bz_lm_new(1);
  void *real = bz_lf_new(1);
  const unsigned words[BZ_LM_NUM_SETTINGS] = {
      BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_PILOT | BZ_LM_CTRL_PLL_THIRD |
          BZ_LM_CTRL_FLL_EN | BZ_LM_CTRL_DLL_SECOND | (2u << 8),
      gain_word(1000, 14), gain_word(300, 8), gain_word(10, 4),
      gain_word(500, 12), gain_word(10, 2), gain_word(700, 12),
      gain_word(30, 4), 0, 0, 0xFFFFFFFFu, 0};
  const unsigned long long code_rate = 1ull << 38;
  current_test = "float_model";

  for (int w = 0; w < BZ_LM_NUM_SETTINGS; w++) {
    set_word(exact, 0, w, words[w]);
    bz_lf_settings(real, 0, w, words[w]);
  }
  bz_lm_job(exact, 0, 1, 0, 0, 1, 12345, code_rate, 100);
  bz_lf_start(real, 0, 12345, (double)code_rate, 100);
  bz_lf_generation(real, 0, 1);

  for (int k = 0; k < 20; k++) {
    double angle = 0.3 + 0.01 * k;
    double amplitude = 1e6;
    double sums[BZ_LM_NUM_TAPS] = {0, 0, 0, 0.2, 0.7, 1.0, 0.6, 0.15, 0};
    unsigned long long end_index = 6400 + 256ull * (unsigned long long)(k + 1);
    for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
      double i = amplitude * sums[t] * cos(angle);
      double q = amplitude * sums[t] * sin(angle);
      bz_lm_dump_sum(exact, t, 0, (unsigned)(int)lround(i));
      bz_lm_dump_sum(exact, t, 1, (unsigned)(int)lround(q));
      bz_lf_dump_sum(real, t, 0, i);
      bz_lf_dump_sum(real, t, 1, q);
    }
    {
      const unsigned long long fields[BZ_LM_NUM_DUMP_FIELDS] = {
          0, 1, 0, 1, 0, 4, 0, 1, 0, end_index};
      for (int f = 0; f < BZ_LM_NUM_DUMP_FIELDS; f++) {
        bz_lm_dump_field(exact, f, fields[f]);
        bz_lf_dump_field(real, f, fields[f]);
      }
    }
    CHECK_EQ("exact update", bz_lm_dump(exact), BZ_LM_UPDATE);
    CHECK_EQ("float update", bz_lf_dump(real), BZ_LM_UPDATE);
    CHECK_NEAR("e_phase", bz_lf_result(real, 0, BZ_LF_RESULT_DISC,
                                       BZ_LM_DISC_PHASE),
               (double)(long long)bz_lm_disc(exact, BZ_LM_DISC_PHASE), 8);
    CHECK_NEAR("e_code", bz_lf_result(real, 0, BZ_LF_RESULT_DISC,
                                      BZ_LM_DISC_CODE),
               (double)(long long)bz_lm_disc(exact, BZ_LM_DISC_CODE), 40);
    CHECK_NEAR("rate", bz_lf_result(real, 0, BZ_LF_RESULT_UPDATE,
                                    BZ_LM_UPD_RATE),
               (double)(int)(unsigned)bz_lm_update(exact, BZ_LM_UPD_RATE),
               50);
    CHECK_NEAR("apply index", bz_lf_result(real, 0, BZ_LF_RESULT_UPDATE,
                                           BZ_LM_UPD_APPLY_INDEX),
               (double)end_index + 128, 0);
  }

  // Both drop a dump of another generation
  bz_lm_dump_field(exact, BZ_LM_DUMP_GENERATION, 2);
  bz_lf_dump_field(real, BZ_LM_DUMP_GENERATION, 2);
  CHECK_EQ("exact stale generation", bz_lm_dump(exact), BZ_LM_IGNORED);
  CHECK_EQ("float stale generation", bz_lf_dump(real), BZ_LM_IGNORED);
  bz_lm_free(exact);
  bz_lf_free(real);
}

// A RATES seeds the filters from the command's rates and restarts the FLL
// history, while the loop runs and while it is off
static void test_rates(void) {
  void *m = bz_lm_new(4);
  const tap_t prompt = {100, 0};
  const unsigned long long code_rate = 1ull << 38;
  current_test = "rates";

  set_word(m, 0, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  bz_lm_job(m, 0, 1, 0, 0, 3, 1200000, code_rate, 10);
  CHECK_EQ("update before the RATES",
           component_dump(m, 0, 3, 0, 1, 0, 0, 1000, prompt), BZ_LM_UPDATE);
  CHECK_EQ("start rate held", bz_lm_update(m, BZ_LM_UPD_RATE), 1200000);
  CHECK_EQ("update with e_freq",
           component_dump(m, 0, 3, 0, 1, 0, 0, 1256, prompt), BZ_LM_UPDATE);
  CHECK_EQ("history valid", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);

  bz_lm_rates(m, 0, 1250000, code_rate + 77);
  CHECK_EQ("LOOP_UPDATES not counted for a RATES", read_word(m, BZ_LM_GLOBAL_BASE), 2);
  CHECK_EQ("first update after the RATES",
           component_dump(m, 0, 3, 0, 1, 0, 0, 1512, prompt), BZ_LM_UPDATE);
  CHECK_EQ("commanded rate held", bz_lm_update(m, BZ_LM_UPD_RATE), 1250000);
  CHECK_EQ("commanded code rate held", bz_lm_update(m, BZ_LM_UPD_CODE_RATE),
           code_rate + 77);
  CHECK_EQ("no e_freq across the RATES", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 0);
  CHECK_EQ("next dump",
           component_dump(m, 0, 3, 0, 1, 0, 0, 1768, prompt), BZ_LM_UPDATE);
  CHECK_EQ("history valid again", bz_lm_disc(m, BZ_LM_DISC_FREQ_VALID), 1);

  // Steered with the loop off, then handed to the loop
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, 0);
  bz_lm_job(m, 1, 1, 0, 0, 2, 1200000, code_rate, 10);
  bz_lm_rates(m, 1, 900000, code_rate - 5);
  CHECK_EQ("loop off ignores the dump",
           component_dump(m, 1, 2, 0, 1, 0, 0, 1000, prompt), BZ_LM_IGNORED);
  set_word(m, 1, BZ_LM_REG_LOOP_CTRL, BZ_LM_CTRL_ENABLE);
  bz_lm_job(m, 1, 0, 0, 1, 0, 0, 0, 0);
  CHECK_EQ("first update once enabled",
           component_dump(m, 1, 2, 0, 1, 0, 0, 1256, prompt), BZ_LM_UPDATE);
  CHECK_EQ("rate from the RATES, not the START", bz_lm_update(m, BZ_LM_UPD_RATE), 900000);
  CHECK_EQ("code rate from the RATES", bz_lm_update(m, BZ_LM_UPD_CODE_RATE), code_rate - 5);
  bz_lm_free(m);
}

int main(void) {
  test_arithmetic();
  test_arithmetic_random();
  test_filter_step();
  test_registers();
  test_control();
  test_rates();
  test_third_order();
  test_cn0();
  test_cn0_bit();
  test_cn0_periods();
  test_cn0_data();
  test_gain_width();
  test_float_model();
  if (failures != 0) {
    printf("ERROR: %d loop model checks failed\n", failures);
    return 1;
  }
  printf("PASS  loop model self-test\n");
  return 0;
}
