// Closed loops of the signal generator, track, loop and sync models with the
// gains of the loop specification's examples, over many seeds
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../bz_loop_model.h"
#include "../bz_siggen.h"
#include "../bz_sync_model.h"
#include "../bz_track_model.h"

#define SAMPLE_RATE 8.4e6
#define CHIP_RATE 2.046e6
#define CARRIER_HZ 1575.42e6
#define CHANNEL 5
#define TARGET_BLOCK 10
#define CODE_RAM_WORDS 256

static int failures;

typedef enum { KIND_E1, KIND_E5A, KIND_DATA_ONLY } kind_e;

typedef struct {
  kind_e kind;
  uint32_t seed;
  double carrier_hz, carrier_phase, code_phase, code_offset, carrier_error_hz;
  uint32_t replica_phase;
  int blocks;
  uint32_t gains[7];
} case_t;

typedef struct {
  double carrier_error_hz, code_error;
  int phase_lock, code_lock;
  int symbols, best_split;
} result_t;

static double chips_per_sample(double hz) {
  return CHIP_RATE / SAMPLE_RATE * (1.0 + hz / CARRIER_HZ);
}

static uint32_t gain_word(uint32_t gain, uint32_t shift) {
  return (shift << 24) | gain;
}

// Replica code phase at the next block against the signal's, in chips
static double code_error(void *track, const case_t *c, int code_length,
                         uint64_t next_block) {
  double replica = (double)bz_tm_nco(track, CHANNEL, BZ_TM_NCO_CHIP) +
                   (double)bz_tm_nco(track, CHANNEL, BZ_TM_NCO_FRACTION) /
                       1099511627776.0;
  double truth = c->code_phase + chips_per_sample(c->carrier_hz) *
                                     (double)(next_block * 64);
  double error = replica - (truth - code_length * floor(truth / code_length));
  if (error > code_length / 2.0) error -= code_length;
  if (error < -code_length / 2.0) error += code_length;
  return error;
}

// Best split of the symbol signs into two runs of opposite polarity, since
// nothing fixes the Costas ambiguity in BIT mode
static int best_split(const int *right, int count) {
  int best = 0;
  for (int split = 0; split <= count; split++) {
    int first = 0;
    int second = 0;
    int score;
    for (int k = 0; k < count; k++) {
      if (k < split) {
        first += right[k];
      } else {
        second += right[k];
      }
    }
    score = (first > split - first ? first : split - first) +
            (second > count - split - second ? second : count - split - second);
    if (score > best) best = score;
  }
  return best;
}

static result_t run_case(const case_t *c) {
  static const int loop_fields[BZ_LM_NUM_DUMP_FIELDS] = {
      BZ_TM_DUMP_CHANNEL,     BZ_TM_DUMP_GENERATION,   BZ_TM_DUMP_DATA_END,
      BZ_TM_DUMP_PILOT_END,   BZ_TM_DUMP_DATA_LENGTH,  BZ_TM_DUMP_PILOT_LENGTH,
      BZ_TM_DUMP_DATA_WIPED,  BZ_TM_DUMP_PILOT_WIPED,  BZ_TM_DUMP_COASTED,
      BZ_TM_DUMP_END_INDEX,   BZ_TM_DUMP_DATA_NI,      BZ_TM_DUMP_DATA_NQ,
      BZ_TM_DUMP_DATA_WB,     BZ_TM_DUMP_PILOT_NI,     BZ_TM_DUMP_PILOT_NQ,
      BZ_TM_DUMP_PILOT_WB};
  int data_only = c->kind == KIND_DATA_ONLY;
  int code_length = data_only ? 128 : 1023;
  int pilot_length_chips = c->kind == KIND_E1 ? 25 : (c->kind == KIND_E5A ? 20 : 0);
  uint32_t sub = c->kind == KIND_E1 ? BZ_SG_SINBOC11 : BZ_SG_BPSK;
  int spacing = c->kind == KIND_E1 ? 8 : 16;
  double period_samples = code_length * SAMPLE_RATE / CHIP_RATE;
  double generator_rate = data_only ? period_samples / 1.0e-3 : SAMPLE_RATE;
  double code_rate = chips_per_sample(c->carrier_hz);
  double start_hz = c->carrier_hz + c->carrier_error_hz;
  uint64_t start_code_rate =
      (uint64_t)(chips_per_sample(start_hz) * 1099511627776.0);
  uint32_t start_rate = (uint32_t)(int64_t)(start_hz / SAMPLE_RATE * 4294967296.0);
  void *generator = bz_sg_new(c->seed, generator_rate, 2.0);
  void *track = bz_tm_new(4, 12, 8192);
  void *loop = bz_lm_new(48);
  void *sync = data_only ? bz_sm_new(48) : NULL;
  uint32_t image[CODE_RAM_WORDS];
  uint32_t words[REG_LAST + 1];
  uint32_t loop_words[BZ_LM_NUM_SETTINGS];
  int right[1024];
  int symbols = 0;
  uint32_t last_rate = start_rate;
  int data_base = 100;
  int pilot_base = data_base + code_length + 32;
  int sat;
  double phase;
  result_t result;

  // Satellite
  sat = bz_sg_add_sat(generator, code_length);
  bz_sg_random_code(generator, sat, BZ_SG_DATA);
  bz_sg_random_code(generator, sat, BZ_SG_PILOT);
  bz_sg_set_subcarrier(generator, sat, BZ_SG_DATA, sub);
  bz_sg_set_subcarrier(generator, sat, BZ_SG_PILOT, sub);
  bz_sg_set_power(generator, sat, data_only ? 40.0 : 60.0, data_only ? 0.0 : 0.5,
                  data_only ? 0 : 1);
  bz_sg_set_motion(generator, sat, c->carrier_phase, c->carrier_hz / SAMPLE_RATE,
                   c->code_phase, code_rate);
  bz_sg_set_secondary(generator, sat, BZ_SG_PILOT, pilot_length_chips, 0);
  for (int k = 0; k < pilot_length_chips; k++) {
    bz_sg_set_secondary_chip(generator, sat, BZ_SG_PILOT, k,
                             (int)((c->seed * 2654435761u >> (k % 29)) & 1u));
  }
  bz_sg_set_data(generator, sat, data_only ? 20 : 4);

  // Code RAM
  memset(image, 0, sizeof(image));
  for (int component = 0; component < 2; component++) {
    int base = component ? pilot_base : data_base;
    for (int chip = 0; chip < code_length; chip++) {
      int address = (base + chip) % 8192;
      if (bz_sg_code_chip(generator, sat, component, chip)) {
        image[address / 32] |= 1u << (address % 32);
      }
    }
  }
  for (int w = 0; w < CODE_RAM_WORDS; w++) {
    bz_tm_write_code(track, CHANNEL, w, image[w], 0xF);
  }

  // Channel aimed code_offset ahead and carrier_error_hz off at the target
  phase = c->code_phase + code_rate * (double)(TARGET_BLOCK * 64) + c->code_offset;
  phase -= code_length * floor(phase / code_length);
  memset(words, 0, sizeof(words));
  words[REG_CODE] = (uint32_t)code_length;
  words[REG_RAM_BASE] = ((uint32_t)pilot_base << 16) | (uint32_t)data_base;
  words[REG_DATA_SUBCARRIER] = sub;
  words[REG_PILOT_SUBCARRIER] = sub;
  words[REG_SPACING] = ((uint32_t)(2 * spacing) << 16) | ((uint32_t)spacing << 8) |
                       (uint32_t)spacing;
  words[REG_CARRIER_RATE] = start_rate;
  words[REG_CODE_RATE_LO] = (uint32_t)start_code_rate;
  words[REG_CODE_RATE_HI] = (uint32_t)(start_code_rate >> 32) & 0xFFu;
  words[REG_CARRIER_PHASE] = c->replica_phase;
  words[REG_CODE_CHIP] = (uint32_t)floor(phase);
  words[REG_CODE_FRACTION] = (uint32_t)((phase - floor(phase)) * 4294967296.0);
  words[REG_INTEGRATION] = ((uint32_t)pilot_length_chips << 24) | (1u << 8) |
                           (data_only ? 20u : 1u);
  for (int w = 0; w <= REG_SYNC; w++) {
    bz_tm_write_reg(track, CHANNEL, w, words[w], 0xF);
  }

  // Loop settings: lock filter 2, C/N0 filter 1, lock at 22 degrees and 10 dB
  loop_words[BZ_LM_REG_LOOP_CTRL] = BZ_LM_CTRL_ENABLE | BZ_LM_CTRL_FLL_EN |
                                    BZ_LM_CTRL_CARRIER_AIDING |
                                    (data_only ? 0 : BZ_LM_CTRL_PILOT) |
                                    (2u << BZ_LM_CTRL_LOCK_K_SHIFT) |
                                    (1u << BZ_LM_CTRL_CN0_K_SHIFT);
  for (int g = 0; g < 7; g++) loop_words[BZ_LM_REG_PLL_K1 + g] = c->gains[g];
  loop_words[BZ_LM_REG_AID_RATIO] = 10894;
  loop_words[BZ_LM_REG_EXT_AIDING] = 0;
  loop_words[BZ_LM_REG_LOCK_THRESH] = (3000u << 16) | 4000u;
  loop_words[BZ_LM_REG_CN0_THRESH] = 2560;
  for (int w = 0; w < BZ_LM_NUM_SETTINGS; w++) {
    bz_lm_write(loop, BZ_LM_CHAN_BASE + BZ_LM_CHAN_STRIDE * CHANNEL + 4u * (unsigned)w,
                loop_words[w], 0xF, 0);
  }

  // BIT mode with symbols, 20-period bits found over 8 bits
  if (sync) {
    uint32_t base = 0x09000u + 0x20u * CHANNEL;
    bz_sm_write(sync, base, (1u << 2) | BZ_SM_MODE_BIT, 0xF);
    bz_sm_write(sync, base + 4, 20u << 8, 0xF);
    bz_sm_write(sync, base + 8, (8u << 16) | (8u << 8) | 20u, 0xF);
  }
  bz_tm_write_reg(track, CHANNEL, REG_TARGET_BLOCK, TARGET_BLOCK, 0xF);
  bz_tm_write_reg(track, CHANNEL, REG_COMMAND, BZ_TM_CMD_START, 0xF);

  for (uint64_t block = 0; block < (uint64_t)(TARGET_BLOCK + c->blocks); block++) {
    for (int k = 0; k < 64; k++) {
      int i;
      int q;
      bz_sg_next(generator, &i, &q);
      bz_tm_sample(track, k, i, q);
    }
    if (block == TARGET_BLOCK) {
      bz_lm_job(loop, CHANNEL, 1, 0, 0, 1, start_rate, start_code_rate, block);
      if (sync) bz_sm_job(sync, CHANNEL, 1, 0, 0, 1, 0);
    }
    bz_tm_block(track, block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

    while (bz_tm_dump_next(track, -1)) {
      for (int f = 0; f < BZ_LM_NUM_DUMP_FIELDS; f++) {
        bz_lm_dump_field(loop, f, bz_tm_dump(track, loop_fields[f]));
      }
      for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
        for (int iq = 0; iq < 2; iq++) {
          bz_lm_dump_sum(loop, t, iq, bz_tm_dump_sum(track, t, iq));
        }
      }
      if (bz_lm_dump(loop) == BZ_LM_UPDATE) {
        last_rate = (uint32_t)bz_lm_update(loop, BZ_LM_UPD_RATE);
        bz_tm_rate_update(track, CHANNEL, (int)bz_lm_update(loop, BZ_LM_UPD_GENERATION),
                          bz_lm_update(loop, BZ_LM_UPD_APPLY_INDEX), last_rate,
                          bz_lm_update(loop, BZ_LM_UPD_CODE_RATE));
      }
      if (!sync) continue;

      // The sync model takes the track model's dump fields as they are
      for (int f = 0; f < BZ_SM_DUMP_FIELDS; f++) {
        bz_sm_dump_field(sync, f, bz_tm_dump(track, f));
      }
      for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
        for (int iq = 0; iq < 2; iq++) {
          bz_sm_dump_sum(sync, t, iq, bz_tm_dump_sum(track, t, iq));
        }
      }
      {
        int out = bz_sm_dump(sync);
        if (out & BZ_SM_OUT_CMD) {
          bz_tm_sync_cmd(track, CHANNEL, (int)bz_sm_cmd(sync, BZ_SM_CMD_GENERATION),
                         (uint32_t)bz_sm_cmd(sync, BZ_SM_CMD_TARGET),
                         (int)bz_sm_cmd(sync, BZ_SM_CMD_UNSYNC),
                         (int)bz_sm_cmd(sync, BZ_SM_CMD_PILOT_INDEX),
                         (int)bz_sm_cmd(sync, BZ_SM_CMD_PILOT_POLARITY),
                         (int)bz_sm_cmd(sync, BZ_SM_CMD_DATA_INDEX),
                         (int)bz_sm_cmd(sync, BZ_SM_CMD_DATA_POLARITY));
        }
        if ((out & BZ_SM_OUT_SYMBOL) && symbols < 1024) {
          int32_t symbol_i = (int32_t)bz_sm_symbol(sync, BZ_SM_SYM_I);
          double end = (double)bz_sm_symbol(sync, BZ_SM_SYM_END_INDEX);
          double chips = c->code_phase + code_rate * (end - period_samples / 2.0);
          long period = (long)floor(chips / code_length);
          int bit = bz_sg_data_bit(generator, sat, (int)(period / 20));
          right[symbols++] = (symbol_i < 0) == (bit != 0);
        }
      }
    }
  }

  result.carrier_error_hz =
      (double)(int32_t)last_rate / 4294967296.0 * SAMPLE_RATE - c->carrier_hz;
  result.code_error = code_error(track, c, code_length,
                                 (uint64_t)(TARGET_BLOCK + c->blocks));
  result.phase_lock = (int)bz_lm_status(loop, CHANNEL, BZ_LM_ST_PHASE_LOCK);
  result.code_lock = (int)bz_lm_status(loop, CHANNEL, BZ_LM_ST_CODE_LOCK);
  result.symbols = symbols;
  result.best_split = best_split(right, symbols);
  bz_sg_free(generator);
  bz_tm_free(track);
  bz_lm_free(loop);
  if (sync) bz_sm_free(sync);
  return result;
}

// Seed-dependent start: signal frequency and phases, and the bit alignment
static case_t make_case(kind_e kind, uint32_t seed, int sign) {
  case_t c;
  uint32_t mix = seed * 2654435761u;
  memset(&c, 0, sizeof(c));
  c.kind = kind;
  c.seed = seed;
  c.carrier_phase = (double)(mix % 1000u) / 1000.0;
  c.replica_phase = mix ^ 0x5A5A5A5Au;
  if (kind == KIND_DATA_ONLY) {
    c.carrier_hz = 900.0;
    c.code_phase = (double)((mix >> 8) % 2560u) + 0.25;
    c.code_offset = 0.05;
    c.carrier_error_hz = 5.0;
    c.blocks = 5000;
  } else {
    c.carrier_hz = 1500.0 + (double)((mix >> 12) % 1000u);
    c.code_phase = 50.0;
    c.code_offset = 0.3 * sign;
    c.carrier_error_hz = -200.0;
    c.blocks = 2600;
  }
  return c;
}

// Pull-in example: lock within 2,600 blocks, 30 Hz and 0.1 chip
static void test_pull_in(kind_e kind, const char *name) {
  int passed = 0;
  int runs = 0;
  double worst_hz = 0.0;
  double worst_code = 0.0;
  for (uint32_t seed = 1; seed <= 20; seed++) {
    for (int sign = -1; sign <= 1; sign += 2) {
      case_t c = make_case(kind, seed, sign);
      result_t r;
      c.gains[0] = gain_word(131071, 16);
      c.gains[1] = gain_word(40000, 15);
      c.gains[3] = gain_word(131071, 16);
      c.gains[5] = kind == KIND_E1 ? gain_word(87381, 15) : gain_word(131071, 16);
      r = run_case(&c);
      runs++;
      if (fabs(r.carrier_error_hz) > worst_hz) worst_hz = fabs(r.carrier_error_hz);
      if (fabs(r.code_error) > worst_code) worst_code = fabs(r.code_error);
      if (r.phase_lock && r.code_lock && fabs(r.carrier_error_hz) <= 30.0 &&
          fabs(r.code_error) <= 0.1) {
        passed++;
      } else {
        printf("ERROR: %s pull-in seed %u offset %+.1f: %.2f Hz, %.4f chip, lock %d%d\n",
               name, seed, c.code_offset, r.carrier_error_hz, r.code_error,
               r.code_lock, r.phase_lock);
        failures++;
      }
    }
  }
  printf("%s pull-in: %d of %d locked, worst %.2f Hz and %.4f chip\n", name, passed,
         runs, worst_hz, worst_code);
}

// Data-only example: 98% of the symbols give the data bit after bit sync
static void test_data_only(void) {
  int passed = 0;
  double worst = 1.0;
  for (uint32_t seed = 1; seed <= 20; seed++) {
    case_t c = make_case(KIND_DATA_ONLY, seed, 1);
    result_t r;
    double share;
    c.gains[0] = gain_word(131071, 15);
    c.gains[1] = gain_word(1000, 15);
    c.gains[3] = gain_word(131071, 15);
    c.gains[5] = gain_word(131071, 15);
    r = run_case(&c);
    share = r.symbols > 0 ? (double)r.best_split / r.symbols : 0.0;
    if (share < worst) worst = share;
    if (r.symbols >= 3 && share >= 0.98) {
      passed++;
    } else {
      printf("ERROR: data-only seed %u: %d symbols, %.4f give the bit\n", seed,
             r.symbols, share);
      failures++;
    }
  }
  printf("data-only: %d of 20 runs with 98%% of symbols right, worst %.4f\n", passed,
         worst);
}

int main(void) {
  test_pull_in(KIND_E1, "E1");
  test_pull_in(KIND_E5A, "E5a");
  test_data_only();
  if (failures != 0) {
    printf("ERROR: %d closed-loop runs failed\n", failures);
    return 1;
  }
  printf("PASS  closed-loop model runs\n");
  return 0;
}
