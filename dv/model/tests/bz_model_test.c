// Unit checks of the tracking model and the signal generator
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bz_siggen.h"
#include "../bz_track_model.h"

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

// Channel setup as a host writes it

typedef struct {
  int code_length;
  int data_lfsr, pilot_lfsr;
  int data_base, pilot_base;
  uint32_t spacing;
  uint32_t carrier_rate;
  uint64_t code_rate;
  uint32_t carrier_phase;
  int code_chip;
  uint32_t code_fraction;
  uint32_t integration;
  uint32_t data_subcarrier, pilot_subcarrier;
} chan_cfg_t;

static chan_cfg_t default_cfg(void) {
  chan_cfg_t cfg;
  memset(&cfg, 0, sizeof(cfg));
  cfg.code_length = 128;
  cfg.pilot_base = 128;
  cfg.spacing = 16 | (8 << 8) | (32 << 16);
  cfg.code_rate = 1ull << 38;
  cfg.integration = 0x0101;
  return cfg;
}

static void write_reg(void *m, int channel, int word, uint32_t value) {
  CHECK_EQ("register write accepted", bz_tm_write_reg(m, channel, word, value, 0xF), 0);
}

static void configure(void *m, int channel, const chan_cfg_t *cfg) {
  write_reg(m, channel, REG_CODE,
            (uint32_t)cfg->code_length | ((uint32_t)cfg->data_lfsr << 16) |
                ((uint32_t)cfg->pilot_lfsr << 17));
  write_reg(m, channel, REG_RAM_BASE,
            (uint32_t)cfg->data_base | ((uint32_t)cfg->pilot_base << 16));
  write_reg(m, channel, REG_DATA_SUBCARRIER, cfg->data_subcarrier);
  write_reg(m, channel, REG_PILOT_SUBCARRIER, cfg->pilot_subcarrier);
  write_reg(m, channel, REG_SPACING, cfg->spacing);
  write_reg(m, channel, REG_CARRIER_RATE, cfg->carrier_rate);
  write_reg(m, channel, REG_CODE_RATE_LO, (uint32_t)cfg->code_rate);
  write_reg(m, channel, REG_CODE_RATE_HI, (uint32_t)(cfg->code_rate >> 32));
  write_reg(m, channel, REG_CARRIER_PHASE, cfg->carrier_phase);
  write_reg(m, channel, REG_CODE_CHIP, (uint32_t)cfg->code_chip);
  write_reg(m, channel, REG_CODE_FRACTION, cfg->code_fraction);
  write_reg(m, channel, REG_INTEGRATION, cfg->integration);
}

static void command(void *m, int channel, int opcode, uint32_t target,
                    int offset) {
  write_reg(m, channel, REG_TARGET_BLOCK, target);
  write_reg(m, channel, REG_COMMAND, (uint32_t)opcode | ((uint32_t)offset << 8));
}

static void stage_constant(void *m, int i, int q) {
  for (int k = 0; k < 64; k++) bz_tm_sample(m, k, i, q);
}

static void check_sum(void *m, int channel, int set, int tap, int i, int q) {
  char what[96];
  snprintf(what, sizeof(what), "channel %d set %d tap %d I", channel, set, tap);
  CHECK_EQ(what, bz_tm_psum_sum(m, channel, set, tap, 0), i);
  snprintf(what, sizeof(what), "channel %d set %d tap %d Q", channel, set, tap);
  CHECK_EQ(what, bz_tm_psum_sum(m, channel, set, tap, 1), q);
}

// Noise chip sequence written out as a bit array, to check the model's
// shift register independently
static void noise_chips(uint64_t block, uint32_t seed, int *chips) {
  int bits[31];
  uint32_t start = ((uint32_t)block ^ seed) & 0x7FFFFFFFu;
  if (start == 0) start = 1;
  for (int b = 0; b < 31; b++) bits[b] = (int)((start >> b) & 1u);
  for (int k = 0; k < 64; k++) {
    chips[k] = bits[30];
    int feedback = bits[30] ^ bits[27];
    for (int b = 30; b > 0; b--) bits[b] = bits[b - 1];
    bits[0] = feedback;
  }
}

// LFSR sequence from its definition

static void test_lfsr_definition(void) {
  current_test = "lfsr_definition";

  // A: 3 stages, taps 110, init 001 walks 001 010 101 011 111 110 100.
  // B: 2 stages, taps 11, init 01 walks 01 11 10. Chip = A[2] xor B[1].
  const uint32_t taps = 0x00030006u, init = 0x00010001u, stages = 0x12u;
  const int expected[16] = {0, 1, 0, 0, 0, 0, 1, 1, 1, 1, 1, 0, 1, 0, 1, 0};
  for (int chip = 0; chip < 16; chip++) {
    char what[48];
    snprintf(what, sizeof(what), "chip %d", chip);
    CHECK_EQ(what, bz_sg_lfsr_chip(taps, init, stages, chip), expected[chip]);
  }

  CHECK_EQ("step 001", bz_sg_lfsr_step(1, 6, 3), 2);
  CHECK_EQ("step 101", bz_sg_lfsr_step(5, 6, 3), 3);
  CHECK_EQ("step 16 stages", bz_sg_lfsr_step(0x8000, 0x8000, 16), 1);

  // START at chip 5 wants the states of chip 3, START at chip 1 those of
  // chip 13 (wrapped at a length of 14)
  CHECK_EQ("state for chip 5", bz_sg_lfsr_state(taps, init, stages, 5, 14),
           0x00010003);
  CHECK_EQ("state for chip 1", bz_sg_lfsr_state(taps, init, stages, 1, 14),
           0x00030004);
  CHECK_EQ("model state for chip 5",
           bz_tm_lfsr_state(taps, init, stages, 5, 14), 0x00010003);
  CHECK_EQ("model state for chip 1",
           bz_tm_lfsr_state(taps, init, stages, 1, 14), 0x00030004);
  CHECK_EQ("model state for chip 0",
           bz_tm_lfsr_state(taps, init, stages, 0, 14),
           bz_sg_lfsr_state(taps, init, stages, 14, 14));

  // A 10,230-chip pair of 14 stages: the state's outputs give the chip two
  // before the START chip
  const uint32_t long_taps = 0x22DB2165u, long_init = 0x1A2B0C3Du;
  const uint32_t long_stages = 0xDDu;
  for (int code_chip = 0; code_chip < 10230; code_chip += 1023) {
    char what[48];
    uint32_t state =
        bz_tm_lfsr_state(long_taps, long_init, long_stages, code_chip, 10230);
    int chip = (code_chip + 10228) % 10230;
    snprintf(what, sizeof(what), "output of the state for chip %d", code_chip);
    CHECK_EQ(what, (int)(((state >> 13) ^ (state >> 29)) & 1u),
             bz_sg_lfsr_chip(long_taps, long_init, long_stages, chip));
    snprintf(what, sizeof(what), "state for chip %d", code_chip);
    CHECK_EQ(what, state,
             bz_sg_lfsr_state(long_taps, long_init, long_stages, code_chip,
                              10230));
  }

  // Generator code and model replica against the same hand sequences
  const int a_out[7] = {0, 0, 1, 0, 1, 1, 1};
  const int b_out[3] = {0, 1, 1};
  void *g = bz_sg_new(1, 4e6, 1.0);
  int sat = bz_sg_add_sat(g, 128);
  bz_sg_lfsr_code(g, sat, BZ_SG_PILOT, taps, init, stages);
  int mismatches = 0;
  for (int chip = 0; chip < 128; chip++)
    if (bz_sg_code_chip(g, sat, BZ_SG_PILOT, chip) !=
        (a_out[chip % 7] ^ b_out[chip % 3]))
      mismatches++;
  CHECK_EQ("generator LFSR chips differing from the hand sequence",
           mismatches, 0);
  bz_sg_free(g);

  // Channel 0 takes both codes from the LFSR pair, channel 1 from RAM
  // holding the hand sequence. Every sum must agree over blocks that cross
  // period ends.
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_rate = 0x7300000000ull;
  cfg.code_chip = 100;
  cfg.carrier_rate = 0x0BADF00Du;
  cfg.data_subcarrier = BZ_SG_SINBOC11;
  cfg.spacing = 5 | (13 << 8) | (64 << 16);
  cfg.data_lfsr = cfg.pilot_lfsr = 1;
  configure(m, 0, &cfg);
  write_reg(m, 0, REG_DATA_LFSR_TAPS, taps);
  write_reg(m, 0, REG_DATA_LFSR_INIT, init);
  write_reg(m, 0, REG_PILOT_LFSR_TAPS, taps);
  write_reg(m, 0, REG_PILOT_LFSR_INIT, init);
  write_reg(m, 0, REG_LFSR_STAGES, stages | (stages << 8));
  cfg.data_lfsr = cfg.pilot_lfsr = 0;
  configure(m, 1, &cfg);
  for (int word = 0; word < 8; word++) {
    uint32_t value = 0;
    for (int bit = 0; bit < 32; bit++) {
      int chip = (32 * word + bit) % 128;
      value |= (uint32_t)(a_out[chip % 7] ^ b_out[chip % 3]) << bit;
    }
    CHECK_EQ("code write", bz_tm_write_code(m, 1, word, value, 0xF), 0);
  }
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  command(m, 1, BZ_TM_CMD_START, 0, 0);

  uint32_t random = 12345;
  int differing = 0, nonzero = 0;
  for (int block = 0; block < 12; block++) {
    for (int k = 0; k < 64; k++) {
      random = random * 1103515245u + 12345u;
      bz_tm_sample(m, k, (int)((random >> 16) & 15u) - 8,
                   (int)((random >> 20) & 15u) - 8);
    }
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
    for (int set = 0; set < 2; set++)
      for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
        for (int iq = 0; iq < 2; iq++) {
          int lfsr_sum = bz_tm_psum_sum(m, 0, set, tap, iq);
          if (lfsr_sum != bz_tm_psum_sum(m, 1, set, tap, iq)) differing++;
          if (lfsr_sum != 0) nonzero++;
        }
  }
  CHECK_EQ("LFSR and RAM channel sums differing", differing, 0);
  CHECK_TRUE("LFSR channel sums are not all zero", nonzero > 100);
  CHECK_TRUE("the blocks crossed a period end",
             bz_tm_nco(m, 0, BZ_TM_NCO_PERIOD) >= 2);
  bz_tm_free(m);
}

// One block against a replica worked out by hand

static void test_replica_block(void) {
  current_test = "replica_block";
  void *m = bz_tm_new(4, 12, 8192);

  // Data chips 7 and 127 and pilot chip 7 are -1, every other chip +1.
  // A quarter chip per sample, carrier sector 0 (cos 3, sin 1).
  bz_tm_write_code(m, 0, 0, 1u << 7, 0xF);
  bz_tm_write_code(m, 0, 3, 1u << 31, 0xF);
  bz_tm_write_code(m, 0, 4, 1u << 7, 0xF);
  chan_cfg_t cfg = default_cfg();
  configure(m, 0, &cfg);
  command(m, 0, BZ_TM_CMD_START, 5, 0);

  // I = 1 for the first half (Iw 3, Qw -1), Q = 2 after (Iw 2, Qw 6)
  for (int k = 0; k < 64; k++)
    bz_tm_sample(m, k, k < 32 ? 1 : 0, k < 32 ? 0 : 2);
  bz_tm_block(m, 5, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

  CHECK_EQ("psum active", bz_tm_psum(m, 0, BZ_TM_PSUM_ACTIVE), 1);
  CHECK_EQ("psum start", bz_tm_psum(m, 0, BZ_TM_PSUM_START), 1);
  CHECK_EQ("psum generation", bz_tm_psum(m, 0, BZ_TM_PSUM_GENERATION), 1);
  CHECK_EQ("psum code epoch", bz_tm_psum(m, 0, BZ_TM_PSUM_CODE_EPOCH), 0);
  CHECK_EQ("psum block", bz_tm_psum(m, 0, BZ_TM_PSUM_BLOCK), 5);

  // Prompt chip 7 at samples 28..31, early (+16) at 26..29, late (-16) at
  // 30..33 plus chip 127 at samples 0 and 1
  check_sum(m, 0, 0, BZ_TM_TAP_DATA_EARLY, 136, 168);
  check_sum(m, 0, 0, BZ_TM_TAP_DATA_PROMPT, 136, 168);
  check_sum(m, 0, 0, BZ_TM_TAP_DATA_LATE, 128, 144);
  check_sum(m, 0, 0, BZ_TM_TAP_PILOT_VERY_EARLY, 136, 168);
  check_sum(m, 0, 0, BZ_TM_TAP_PILOT_EARLY, 136, 168);
  check_sum(m, 0, 0, BZ_TM_TAP_PILOT_PROMPT, 136, 168);
  check_sum(m, 0, 0, BZ_TM_TAP_PILOT_LATE, 138, 154);
  check_sum(m, 0, 0, BZ_TM_TAP_PILOT_VERY_LATE, 144, 112);
  for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++) check_sum(m, 0, 1, tap, 0, 0);

  int chips[64];
  int noise_i = 0, noise_q = 0;
  noise_chips(5, 0x1B2C3D4Eu, chips);
  for (int k = 0; k < 64; k++) {
    int sign = chips[k] ? -1 : 1;
    noise_i += sign * (k < 32 ? 3 : 2);
    noise_q += sign * (k < 32 ? -1 : 6);
  }
  check_sum(m, 0, 0, BZ_TM_TAP_NOISE, noise_i, noise_q);

  // Sixteen chips at a quarter chip per sample
  CHECK_EQ("chip after the block", bz_tm_nco(m, 0, BZ_TM_NCO_CHIP), 16);
  CHECK_EQ("fraction after the block", bz_tm_nco(m, 0, BZ_TM_NCO_FRACTION), 0);

  // An idle channel emits an empty record
  CHECK_EQ("idle channel active", bz_tm_psum(m, 1, BZ_TM_PSUM_ACTIVE), 0);
  check_sum(m, 1, 0, BZ_TM_TAP_DATA_PROMPT, 0, 0);
  bz_tm_free(m);
}

// Noise tap: its first 31 chips are bits 30..0 of (block xor seed)

static void test_noise_tap(void) {
  current_test = "noise_tap";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  const int channels[4] = {0, 12, 24, 36};
  for (int s = 0; s < 4; s++) {
    configure(m, channels[s], &cfg);
    command(m, channels[s], BZ_TM_CMD_START, 5, 0);
  }
  for (int k = 0; k < 64; k++) bz_tm_sample(m, k, k < 31 ? 1 : 0, 0);
  bz_tm_block(m, 5, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

  // Ones among bits 30..0: 16, 16, 19 and 16 for the four slices
  check_sum(m, 0, 0, BZ_TM_TAP_NOISE, -3, 1);
  check_sum(m, 12, 0, BZ_TM_TAP_NOISE, -3, 1);
  check_sum(m, 24, 0, BZ_TM_TAP_NOISE, -21, 7);
  check_sum(m, 36, 0, BZ_TM_TAP_NOISE, -3, 1);

  // Whole blocks of random samples against the bit-array register
  const uint32_t seeds[4] = {0x1B2C3D4Eu, 0x2C3D4E5Fu, 0x3D4E5F60u,
                             0x4E5F6071u};
  uint32_t random = 777;
  int wrong = 0;
  for (uint64_t block = 6; block < 60; block++) {
    int i[64], q[64];
    for (int k = 0; k < 64; k++) {
      random = random * 1103515245u + 12345u;
      i[k] = (int)((random >> 16) & 15u) - 8;
      q[k] = (int)((random >> 24) & 15u) - 8;
      bz_tm_sample(m, k, i[k], q[k]);
    }
    bz_tm_block(m, block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
    for (int s = 0; s < 4; s++) {
      int chips[64], sum_i = 0, sum_q = 0;
      noise_chips(block, seeds[s], chips);
      for (int k = 0; k < 64; k++) {
        int sign = chips[k] ? -1 : 1;
        sum_i += sign * (3 * i[k] + q[k]);
        sum_q += sign * (3 * q[k] - i[k]);
      }
      int seen_i = bz_tm_psum_sum(m, channels[s], 0, BZ_TM_TAP_NOISE, 0) +
                   bz_tm_psum_sum(m, channels[s], 1, BZ_TM_TAP_NOISE, 0);
      int seen_q = bz_tm_psum_sum(m, channels[s], 0, BZ_TM_TAP_NOISE, 1) +
                   bz_tm_psum_sum(m, channels[s], 1, BZ_TM_TAP_NOISE, 1);
      if (seen_i != sum_i || seen_q != sum_q) wrong++;
    }
  }
  CHECK_EQ("blocks with noise sums off the register definition", wrong, 0);
  bz_tm_free(m);
}

// Carrier table and whole-cycle count

static void test_carrier_sectors(void) {
  current_test = "carrier_sectors";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.carrier_rate = 0x20000000u;
  configure(m, 0, &cfg);
  cfg.carrier_rate = 0xE0000000u;
  configure(m, 1, &cfg);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  command(m, 1, BZ_TM_CMD_START, 0, 0);

  // Sample k sits in sector k mod 8 (channel 0) or -k mod 8 (channel 1)
  for (int k = 0; k < 64; k++) bz_tm_sample(m, k, (k % 8) == 2 ? 1 : 0, 0);
  bz_tm_block(m, 0, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

  check_sum(m, 0, 0, BZ_TM_TAP_DATA_PROMPT, -8, -24);
  check_sum(m, 1, 0, BZ_TM_TAP_DATA_PROMPT, 8, 24);
  CHECK_EQ("cycles up", bz_tm_nco(m, 0, BZ_TM_NCO_CYCLES), 8);
  CHECK_EQ("cycles down", bz_tm_nco(m, 1, BZ_TM_NCO_CYCLES), 0xFFFFFFF8u);
  CHECK_EQ("phase up", bz_tm_nco(m, 0, BZ_TM_NCO_PHASE), 0);
  CHECK_EQ("phase down", bz_tm_nco(m, 1, BZ_TM_NCO_PHASE), 0);
  bz_tm_free(m);
}

// RATES at offset 17, and the same change as a loop update

static void test_rate_change(void) {
  current_test = "rate_change_17";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_length = 1023;
  cfg.carrier_rate = 0x01000000u;
  cfg.carrier_phase = 0xC0000000u;
  configure(m, 0, &cfg);
  configure(m, 1, &cfg);
  command(m, 0, BZ_TM_CMD_START, 10, 0);
  command(m, 1, BZ_TM_CMD_START, 10, 0);
  stage_constant(m, 1, 0);
  bz_tm_block(m, 10, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("phase after block 10", bz_tm_nco(m, 0, BZ_TM_NCO_PHASE), 0);
  CHECK_EQ("cycles after block 10", bz_tm_nco(m, 0, BZ_TM_NCO_CYCLES), 1);

  // New rates -2^23 and 0.375 chip per sample from sample 17 of block 11
  write_reg(m, 0, REG_CARRIER_RATE, 0xFF800000u);
  write_reg(m, 0, REG_CODE_RATE_LO, 0);
  write_reg(m, 0, REG_CODE_RATE_HI, 0x60);
  command(m, 0, BZ_TM_CMD_RATES, 11, 17);
  bz_tm_rate_update(m, 1, 1, 11 * 64 + 17, 0xFF800000u, 0x6000000000ull);
  bz_tm_block(m, 11, BZ_TM_MODE_TRACK, 1, 17, 0, 0);

  CHECK_EQ("RATES applied", (bz_tm_status(m, 0) >> 4) & 7, BZ_TM_RESULT_APPLIED);
  for (int channel = 0; channel < 2; channel++) {
    // 17 old advances and 47 new ones: 0x11000000 - 47 * 0x800000, and
    // 4.25 + 17.625 chips
    CHECK_EQ("phase", bz_tm_nco(m, channel, BZ_TM_NCO_PHASE), 0xF9800000u);
    CHECK_EQ("cycles", bz_tm_nco(m, channel, BZ_TM_NCO_CYCLES), 0);
    CHECK_EQ("chip", bz_tm_nco(m, channel, BZ_TM_NCO_CHIP), 16 + 21);
    CHECK_EQ("fraction", bz_tm_nco(m, channel, BZ_TM_NCO_FRACTION),
             0xE000000000ull);
    CHECK_EQ("rate", bz_tm_nco(m, channel, BZ_TM_NCO_RATE), 0xFF800000u);
    CHECK_EQ("code rate", bz_tm_nco(m, channel, BZ_TM_NCO_CODE_RATE),
             0x6000000000ull);

    // Sample 17 still uses the state from the old rates
    CHECK_EQ("latch valid", bz_tm_latch_valid(m, channel), 1);
    CHECK_EQ("latch phase", bz_tm_latch(m, channel, BZ_TM_NCO_PHASE), 0x11000000u);
    CHECK_EQ("latch chip", bz_tm_latch(m, channel, BZ_TM_NCO_CHIP), 20);
    CHECK_EQ("latch fraction", bz_tm_latch(m, channel, BZ_TM_NCO_FRACTION),
             0x4000000000ull);
    CHECK_EQ("latch cycles", bz_tm_latch(m, channel, BZ_TM_NCO_CYCLES), 1);
    CHECK_EQ("latch rate", bz_tm_latch(m, channel, BZ_TM_NCO_RATE), 0xFF800000u);
  }
  for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
    for (int iq = 0; iq < 2; iq++)
      CHECK_EQ("command and update give the same sums",
               bz_tm_psum_sum(m, 0, 0, tap, iq), bz_tm_psum_sum(m, 1, 0, tap, iq));

  // An update for an older generation is dropped
  bz_tm_rate_update(m, 1, 0, 12 * 64, 0, 0);
  bz_tm_block(m, 12, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("stale update ignored", bz_tm_nco(m, 1, BZ_TM_NCO_RATE), 0xFF800000u);
  CHECK_EQ("no latch without a strobe", bz_tm_latch_valid(m, 0), 0);
  bz_tm_free(m);
}

// Loop updates that come late or meet a RATES command are dropped

static void test_update_rules(void) {
  current_test = "update_rules";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_length = 1023;
  cfg.carrier_rate = 0x01000000u;
  for (int channel = 0; channel < 3; channel++) {
    configure(m, channel, &cfg);
    command(m, channel, BZ_TM_CMD_START, 4, 0);
  }
  stage_constant(m, 1, 0);
  bz_tm_block(m, 4, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  bz_tm_block(m, 5, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

  // Channel 0: an update for block 5 after its round is never applied
  bz_tm_rate_update(m, 0, 1, 5 * 64 + 3, 0x02000000u, 1ull << 39);
  CHECK_EQ("late update counted", bz_tm_events(m, BZ_TM_EV_LATE_UPDATE), 1);

  // Channel 1: RATES and an update in block 6, the command wins
  write_reg(m, 1, REG_CARRIER_RATE, 0x00400000u);
  command(m, 1, BZ_TM_CMD_RATES, 6, 10);
  bz_tm_rate_update(m, 1, 1, 6 * 64 + 2, 0x02000000u, 1ull << 39);

  // Channel 2: an update in time applies from its sample
  bz_tm_rate_update(m, 2, 1, 6 * 64 + 2, 0x02000000u, 1ull << 38);
  bz_tm_block(m, 6, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  bz_tm_block(m, 7, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

  CHECK_EQ("late update left the rate", bz_tm_nco(m, 0, BZ_TM_NCO_RATE), 0x01000000u);
  CHECK_EQ("late update left the phase", bz_tm_nco(m, 0, BZ_TM_NCO_PHASE),
           (uint32_t)(4 * 64 * 0x01000000u));
  CHECK_EQ("RATES rate", bz_tm_nco(m, 1, BZ_TM_NCO_RATE), 0x00400000u);
  CHECK_EQ("RATES code rate kept", bz_tm_nco(m, 1, BZ_TM_NCO_CODE_RATE), 1ull << 38);
  CHECK_EQ("RATES phase", bz_tm_nco(m, 1, BZ_TM_NCO_PHASE),
           (uint32_t)((64 + 64 + 10) * 0x01000000u + (54 + 64) * 0x00400000u));
  CHECK_EQ("update rate", bz_tm_nco(m, 2, BZ_TM_NCO_RATE), 0x02000000u);
  CHECK_EQ("update phase", bz_tm_nco(m, 2, BZ_TM_NCO_PHASE),
           (uint32_t)((64 + 64 + 2) * 0x01000000u + (62 + 64) * 0x02000000u));
  CHECK_EQ("one late update", bz_tm_events(m, BZ_TM_EV_LATE_UPDATE), 1);

  // Channel 1 again: RATES in block 8 drops an update due in block 9, which
  // the loop computed before it saw the command
  write_reg(m, 1, REG_CARRIER_RATE, 0x00300000u);
  command(m, 1, BZ_TM_CMD_RATES, 8, 0);
  bz_tm_rate_update(m, 1, 1, 9 * 64 + 5, 0x02000000u, 1ull << 39);
  bz_tm_block(m, 8, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  bz_tm_block(m, 9, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("update after RATES dropped", bz_tm_nco(m, 1, BZ_TM_NCO_RATE),
           0x00300000u);
  CHECK_EQ("no late update from the drop",
           bz_tm_events(m, BZ_TM_EV_LATE_UPDATE), 1);
  bz_tm_free(m);
}

// Period split in the record, first epoch, dumps at epochs

static void test_period_split(void) {
  current_test = "period_split";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();

  // Channel 0 starts 4 chips (16 samples) before an epoch, channel 1 64
  // chips before one, so its epoch falls on the first sample of block 4
  cfg.code_chip = 124;
  configure(m, 0, &cfg);
  cfg.code_chip = 64;
  configure(m, 1, &cfg);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  command(m, 1, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);

  bz_tm_block(m, 0, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("code epoch", bz_tm_psum(m, 0, BZ_TM_PSUM_CODE_EPOCH), 1);
  CHECK_EQ("code epoch offset", bz_tm_psum(m, 0, BZ_TM_PSUM_CODE_EPOCH_OFFSET), 16);
  CHECK_EQ("record period", bz_tm_psum(m, 0, BZ_TM_PSUM_PERIOD), 0);
  check_sum(m, 0, 0, BZ_TM_TAP_DATA_PROMPT, 48, -16);
  check_sum(m, 0, 1, BZ_TM_TAP_DATA_PROMPT, 144, -48);
  check_sum(m, 0, 1, BZ_TM_TAP_PILOT_PROMPT, 144, -48);
  CHECK_EQ("period after block 0", bz_tm_nco(m, 0, BZ_TM_NCO_PERIOD), 1);
  CHECK_EQ("chip after block 0", bz_tm_nco(m, 0, BZ_TM_NCO_CHIP), 12);
  CHECK_EQ("no dump at the first epoch", bz_tm_dump_count(m, -1), 0);

  for (int block = 1; block <= 12; block++) {
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
    if (block == 3 || block == 4) {
      CHECK_EQ("no code epoch flag at offset 0",
               bz_tm_psum(m, 1, BZ_TM_PSUM_CODE_EPOCH), 0);
      CHECK_EQ("record period around offset 0",
               bz_tm_psum(m, 1, BZ_TM_PSUM_PERIOD), block == 3 ? 0 : 1);
    }
  }

  // Channel 0: epochs at 16 and 528; channel 1: epochs at 256 and 768
  CHECK_EQ("dumps of channel 0", bz_tm_dump_count(m, 0), 1);
  CHECK_EQ("dumps of channel 1", bz_tm_dump_count(m, 1), 1);
  CHECK_EQ("pop channel 0", bz_tm_dump_next(m, 0), 1);
  CHECK_EQ("end index", bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), 528);
  CHECK_EQ("made in round", bz_tm_dump(m, BZ_TM_DUMP_BLOCK), 8);
  CHECK_EQ("period", bz_tm_dump(m, BZ_TM_DUMP_PERIOD), 1);
  CHECK_EQ("data end", bz_tm_dump(m, BZ_TM_DUMP_DATA_END), 1);
  CHECK_EQ("pilot end", bz_tm_dump(m, BZ_TM_DUMP_PILOT_END), 1);
  CHECK_EQ("data length", bz_tm_dump(m, BZ_TM_DUMP_DATA_LENGTH), 1);
  CHECK_EQ("pilot length", bz_tm_dump(m, BZ_TM_DUMP_PILOT_LENGTH), 1);
  CHECK_EQ("data wiped", bz_tm_dump(m, BZ_TM_DUMP_DATA_WIPED), 0);
  CHECK_EQ("generation", bz_tm_dump(m, BZ_TM_DUMP_GENERATION), 1);
  CHECK_EQ("coasted", bz_tm_dump(m, BZ_TM_DUMP_COASTED), 0);
  CHECK_EQ("prompt I", bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0), 1536);
  CHECK_EQ("prompt Q", bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 1), (uint32_t)-512);
  CHECK_EQ("pilot very late I", bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_VERY_LATE, 0), 1536);
  CHECK_EQ("pop channel 1", bz_tm_dump_next(m, -1), 1);
  CHECK_EQ("channel", bz_tm_dump(m, BZ_TM_DUMP_CHANNEL), 1);
  CHECK_EQ("end index at offset 0", bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), 768);
  CHECK_EQ("made in round", bz_tm_dump(m, BZ_TM_DUMP_BLOCK), 12);
  CHECK_EQ("queue empty", bz_tm_dump_next(m, -1), 0);
  bz_tm_free(m);

  // A START exactly on chip 0: the default discards that period, the
  // option integrates it
  for (int option = 0; option < 2; option++) {
    m = bz_tm_new(4, 12, 8192);
    bz_tm_set_option(m, BZ_TM_OPT_START_EPOCH, option);
    cfg = default_cfg();
    configure(m, 0, &cfg);
    command(m, 0, BZ_TM_CMD_START, 0, 0);
    stage_constant(m, 1, 0);
    for (int block = 0; block < 17; block++)
      bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
    CHECK_EQ("dumps with a START on chip 0", bz_tm_dump_count(m, 0),
             option ? 2 : 1);
    bz_tm_dump_next(m, 0);
    CHECK_EQ("first end index", bz_tm_dump(m, BZ_TM_DUMP_END_INDEX),
             option ? 512 : 1024);
    CHECK_EQ("first period", bz_tm_dump(m, BZ_TM_DUMP_PERIOD), option ? 0 : 1);
    bz_tm_free(m);
  }
}

// SYNC landing mid-period, then two-period data integrations over a
// secondary code that wraps

static void test_secondary_straddle(void) {
  current_test = "secondary_straddle";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();

  // Periods of 512 samples with epochs at 272 + 512 j. Data integrates 2
  // periods over a 4-chip secondary code, pilot 1 period with none.
  cfg.code_chip = 60;
  cfg.integration = 2 | (1 << 8) | (4 << 16);
  configure(m, 0, &cfg);
  configure(m, 1, &cfg);

  // Data pattern 0110: chips +1 -1 -1 +1. Channel 1 has the opposite
  // polarity, so its data sums flip and its noise sums do not.
  bz_tm_write_pattern(m, 0, 0, 0x6, 0xF);
  bz_tm_write_pattern(m, 1, 0, 0x6, 0xF);
  write_reg(m, 0, REG_SYNC, 1u << 16);
  write_reg(m, 1, REG_SYNC, (1u << 16) | (1u << 24));
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  command(m, 1, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);

  for (int block = 0; block < 56; block++) {
    if (block == 1) {
      command(m, 0, BZ_TM_CMD_SYNC, 13, 0);
      command(m, 1, BZ_TM_CMD_SYNC, 13, 0);
    }
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
    if (block == 13)
      CHECK_EQ("sync flag in the record", bz_tm_psum(m, 0, BZ_TM_PSUM_SYNC), 1);
  }

  // The SYNC at block 13 (sample 832) lands in period 2, so period 3 (from
  // 1296) is the first wiped one with index 1
  const struct {
    uint64_t end;
    int period, data_end, pilot_end, data_length, wiped, settings;
    int data_i, data_q;
  } expected[6] = {
      {784, 1, 1, 1, 1, 0, 0, 1536, -512},
      {1296, 2, 1, 1, 1, 0, 1, 1536, -512},
      {1808, 3, 0, 1, 0, 1, 1, 0, 0},
      {2320, 4, 1, 1, 2, 1, 1, -3072, 1024},
      {2832, 5, 0, 1, 0, 1, 1, 0, 0},
      {3344, 6, 1, 1, 2, 1, 1, 3072, -1024},
  };

  CHECK_EQ("dumps of channel 0", bz_tm_dump_count(m, 0), 6);
  CHECK_EQ("dumps of channel 1", bz_tm_dump_count(m, 1), 6);
  for (int n = 0; n < 6; n++) {
    char what[64];
    uint32_t noise[2] = {0, 0};
    for (int channel = 0; channel < 2; channel++) {
      int sign = channel ? -1 : 1;
      if (!expected[n].wiped || !expected[n].data_end) sign = 1;
      CHECK_EQ("dump present", bz_tm_dump_next(m, channel), 1);
      snprintf(what, sizeof(what), "dump %d channel %d end index", n, channel);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), expected[n].end);
      snprintf(what, sizeof(what), "dump %d period", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PERIOD), expected[n].period);
      snprintf(what, sizeof(what), "dump %d data end", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_END), expected[n].data_end);
      snprintf(what, sizeof(what), "dump %d pilot end", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PILOT_END), expected[n].pilot_end);
      snprintf(what, sizeof(what), "dump %d data length", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_LENGTH), expected[n].data_length);
      snprintf(what, sizeof(what), "dump %d pilot length", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PILOT_LENGTH), 1);
      snprintf(what, sizeof(what), "dump %d data wiped", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_WIPED),
               expected[n].data_end ? expected[n].wiped : 0);
      snprintf(what, sizeof(what), "dump %d pilot wiped", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PILOT_WIPED), expected[n].wiped);
      snprintf(what, sizeof(what), "dump %d settings generation", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_SETTINGS_GENERATION),
               expected[n].settings);
      snprintf(what, sizeof(what), "dump %d channel %d data prompt I", n, channel);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0),
               sign * expected[n].data_i);
      snprintf(what, sizeof(what), "dump %d channel %d data prompt Q", n, channel);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 1),
               sign * expected[n].data_q);
      snprintf(what, sizeof(what), "dump %d data late I", n);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_LATE, 0),
               sign * expected[n].data_i);
      snprintf(what, sizeof(what), "dump %d pilot prompt I", n);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_PROMPT, 0), 1536);
      snprintf(what, sizeof(what), "dump %d pilot prompt Q", n);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_PROMPT, 1), -512);

      // Period powers: each period's share rounds to (384, -128) with the
      // sign of its secondary chip, and a component that did not end has 0
      int64_t data_ni = (int64_t)bz_tm_dump(m, BZ_TM_DUMP_DATA_NI);
      int64_t data_nq = (int64_t)bz_tm_dump(m, BZ_TM_DUMP_DATA_NQ);
      snprintf(what, sizeof(what), "dump %d channel %d data nI", n, channel);
      CHECK_EQ(what, data_ni, sign * expected[n].data_i / 4);
      snprintf(what, sizeof(what), "dump %d channel %d data nQ", n, channel);
      CHECK_EQ(what, data_nq, sign * expected[n].data_q / 4);
      snprintf(what, sizeof(what), "dump %d data wb", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_WB),
               expected[n].data_length * (384 * 384 + 128 * 128));
      snprintf(what, sizeof(what), "dump %d pilot nI", n);
      CHECK_EQ(what, (int64_t)bz_tm_dump(m, BZ_TM_DUMP_PILOT_NI), 384);
      snprintf(what, sizeof(what), "dump %d pilot nQ", n);
      CHECK_EQ(what, (int64_t)bz_tm_dump(m, BZ_TM_DUMP_PILOT_NQ), -128);
      snprintf(what, sizeof(what), "dump %d pilot wb", n);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PILOT_WB), 384 * 384 + 128 * 128);
      noise[channel] = bz_tm_dump_sum(m, BZ_TM_TAP_NOISE, 0);
      if (!expected[n].data_end)
        CHECK_EQ("noise empty without a data end", noise[channel], 0);
    }
    snprintf(what, sizeof(what), "dump %d noise not wiped", n);
    CHECK_EQ(what, noise[0], noise[1]);
  }
  bz_tm_free(m);
}

// SETTINGS mid-integration: new lengths from the next integration start

static void test_settings(void) {
  current_test = "settings_mid";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 60;
  cfg.integration = 2 | (2 << 8);
  configure(m, 0, &cfg);
  write_reg(m, 0, REG_SYNC, 0);
  bz_tm_write_code(m, 0, 0, 1u << 29, 0xF);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);
  for (int block = 0; block < 90; block++) {
    if (block == 1) command(m, 0, BZ_TM_CMD_SYNC, 2, 0);
    if (block == 20) {
      // Lands in the integration {1296, 1808}: lengths change from 2320
      write_reg(m, 0, REG_INTEGRATION, 3 | (1 << 8));
      write_reg(m, 0, REG_SPACING, 64);
      command(m, 0, BZ_TM_CMD_SETTINGS, 21, 0);
    }
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);

    // Block 21 spans prompt chips 12 to 27. Only an early tap two chips
    // ahead (spacing 64 from this block) reaches chip 29.
    if (block == 20) {
      check_sum(m, 0, 0, BZ_TM_TAP_DATA_EARLY, 48, -16);
      check_sum(m, 0, 1, BZ_TM_TAP_DATA_EARLY, 144, -48);
    }
    if (block == 21) {
      CHECK_EQ("settings flag", bz_tm_psum(m, 0, BZ_TM_PSUM_SETTINGS), 1);
      check_sum(m, 0, 0, BZ_TM_TAP_DATA_EARLY, 168, -56);
      check_sum(m, 0, 0, BZ_TM_TAP_DATA_PROMPT, 192, -64);
    }
  }

  // Epochs at 272 + 512 j. SYNC from 272 (period 1): data and pilot end at
  // 1296 and 2320 with 2 periods, then data every 3 and pilot every period.
  // Chip 29 takes 4 samples off every data period (1512 instead of 1536).
  const struct {
    uint64_t end;
    int data_length, pilot_length, settings;
  } expected[] = {
      {1296, 2, 2, 1}, {2320, 2, 2, 2}, {2832, 0, 1, 2},
      {3344, 0, 1, 2}, {3856, 3, 1, 2}, {4368, 0, 1, 2},
  };
  for (int n = 0; n < 6; n++) {
    char what[64];
    CHECK_EQ("dump present", bz_tm_dump_next(m, 0), 1);
    snprintf(what, sizeof(what), "dump %d end index", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), expected[n].end);
    snprintf(what, sizeof(what), "dump %d data length", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_LENGTH), expected[n].data_length);
    snprintf(what, sizeof(what), "dump %d pilot length", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_PILOT_LENGTH), expected[n].pilot_length);
    snprintf(what, sizeof(what), "dump %d settings generation", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_SETTINGS_GENERATION), expected[n].settings);
    snprintf(what, sizeof(what), "dump %d data prompt", n);
    CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0),
             1512 * expected[n].data_length);
    snprintf(what, sizeof(what), "dump %d pilot prompt", n);
    CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_PROMPT, 0),
             1536 * expected[n].pilot_length);
  }
  bz_tm_free(m);
}

// SETTINGS shortening both secondary codes below the running indices

static void test_secondary_shorten(void) {
  current_test = "secondary_shorten";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();

  // Epochs at 272 + 512 j. Data integrates 2 periods over 30 chips from
  // index 17, pilot 1 period over 127 chips from index 100.
  cfg.code_chip = 60;
  cfg.integration = 2 | (1 << 8) | (30 << 16) | (127u << 24);
  configure(m, 0, &cfg);
  write_reg(m, 0, REG_SYNC, 100 | (17 << 16));

  // Data chips 1, 2 and 3 and pilot chips 9, 11, 101 and 103 are -1
  bz_tm_write_pattern(m, 0, 0, 0xE, 0xF);
  bz_tm_write_pattern(m, 0, 4, (1u << 9) | (1u << 11), 0xF);
  bz_tm_write_pattern(m, 0, 7, (1u << 5) | (1u << 7), 0xF);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);

  // SETTINGS at block 30 (sample 1920) makes the lengths 4 and 16 from the
  // integrations that start at 2320. The period from 2320 keeps the indices
  // 21 and 104 of the old lengths, and the next ones step modulo the new:
  // data 2, 3, 0, 1, 2 and pilot 9, 10, 11, 12.
  for (int block = 0; block < 90; block++) {
    if (block == 1) command(m, 0, BZ_TM_CMD_SYNC, 2, 0);
    if (block == 28) {
      write_reg(m, 0, REG_INTEGRATION, 2 | (1 << 8) | (4 << 16) | (16u << 24));
      command(m, 0, BZ_TM_CMD_SETTINGS, 30, 0);
    }
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  }

  const struct {
    uint64_t end;
    int data_chips, pilot_chip;
  } expected[] = {
      {784, 0, 1},   {1296, 2, -1}, {1808, 0, 1},  {2320, 2, -1},
      {2832, 0, 1},  {3344, 0, -1}, {3856, 0, 1},  {4368, 0, -1},
      {4880, 0, 1},  {5392, -2, 1},
  };
  for (int n = 0; n < 10; n++) {
    char what[64];
    CHECK_EQ("dump present", bz_tm_dump_next(m, 0), 1);
    snprintf(what, sizeof(what), "dump %d end index", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), expected[n].end);
    snprintf(what, sizeof(what), "dump %d data end", n);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_END), n % 2);
    snprintf(what, sizeof(what), "dump %d data prompt", n);
    CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0),
             1536 * expected[n].data_chips);
    snprintf(what, sizeof(what), "dump %d pilot prompt", n);
    CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_PROMPT, 0),
             1536 * expected[n].pilot_chip);
  }
  bz_tm_free(m);
}

// A second SYNC cuts the data integration in progress and realigns

static void test_resync(void) {
  current_test = "resync";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 60;
  cfg.integration = 3 | (1 << 8);
  configure(m, 0, &cfg);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);
  for (int block = 0; block < 64; block++) {
    if (block == 1) command(m, 0, BZ_TM_CMD_SYNC, 2, 0);
    if (block == 29) command(m, 0, BZ_TM_CMD_SYNC, 30, 0);
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  }

  // Data from 272 over 3 periods, cut at 2320 (first period after sample
  // 1920) after one period, then 3 periods again
  const struct {
    uint64_t end;
    int data_length, settings;
  } expected[] = {{1808, 3, 1}, {2320, 1, 2}, {3856, 3, 2}};
  int found = 0;
  while (bz_tm_dump_next(m, 0)) {
    CHECK_EQ("pilot ends every period", bz_tm_dump(m, BZ_TM_DUMP_PILOT_END), 1);
    if (!bz_tm_dump(m, BZ_TM_DUMP_DATA_END)) continue;
    if (found < 3) {
      char what[64];
      snprintf(what, sizeof(what), "data dump %d end index", found);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), expected[found].end);
      snprintf(what, sizeof(what), "data dump %d length", found);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_LENGTH), expected[found].data_length);
      snprintf(what, sizeof(what), "data dump %d settings generation", found);
      CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_SETTINGS_GENERATION), expected[found].settings);
      snprintf(what, sizeof(what), "data dump %d prompt", found);
      CHECK_EQ(what, (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0),
               1536 * expected[found].data_length);
    }
    found++;
  }
  CHECK_EQ("data dumps", found, 3);
  bz_tm_free(m);
}

// Command results and the write rules of the windows

static void test_commands(void) {
  current_test = "commands";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  int error;
  configure(m, 5, &cfg);
  command(m, 5, BZ_TM_CMD_START, 3, 0);
  CHECK_EQ("pending status", bz_tm_status(m, 5), 0x002);

  CHECK_EQ("shadow write while pending fails",
           bz_tm_write_reg(m, 5, REG_CODE, 200, 0xF), 1);
  CHECK_EQ("shadow unchanged", bz_tm_read_reg(m, 5, REG_CODE, &error), 128);
  CHECK_EQ("code write with START pending fails",
           bz_tm_write_code(m, 5, 0, 1, 0xF), 1);
  CHECK_EQ("pattern write while inactive", bz_tm_write_pattern(m, 5, 0, 1, 0xF), 0);
  CHECK_EQ("second command accepted on the bus",
           bz_tm_write_reg(m, 5, REG_COMMAND, BZ_TM_CMD_STOP, 0xF), 0);
  CHECK_EQ("busy result", bz_tm_status(m, 5), 0x032);
  CHECK_EQ("rejections", bz_tm_events(m, BZ_TM_EV_CMD_REJECTED), 1);

  stage_constant(m, 0, 0);
  for (int block = 0; block < 3; block++)
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("still pending before the target", bz_tm_status(m, 5) & 3, 2);
  bz_tm_block(m, 3, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("started", bz_tm_status(m, 5), 0x111);
  CHECK_EQ("code write while active fails", bz_tm_write_code(m, 5, 0, 1, 0xF), 1);
  CHECK_EQ("pattern write while active fails",
           bz_tm_write_pattern(m, 5, 0, 1, 0xF), 1);
  CHECK_EQ("shadow write while active",
           bz_tm_write_reg(m, 5, REG_CODE, 0x155, 0x2), 0);
  CHECK_EQ("byte strobe", bz_tm_read_reg(m, 5, REG_CODE, &error), 0x180);

  // Late, and inactive when it would apply
  command(m, 5, BZ_TM_CMD_STOP, 2, 0);
  command(m, 6, BZ_TM_CMD_SETTINGS, 4, 0);
  bz_tm_block(m, 4, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("late", bz_tm_status(m, 5), 0x121);
  CHECK_EQ("inactive", bz_tm_status(m, 6), 0x040);
  CHECK_EQ("rejections", bz_tm_events(m, BZ_TM_EV_CMD_REJECTED), 3);

  // Block numbers compare modulo 2^32
  command(m, 5, BZ_TM_CMD_STOP, 5u + 0x7FFFFFFFu, 0);
  bz_tm_block(m, 5, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("far target stays pending", bz_tm_status(m, 5), 0x123);
  bz_tm_free(m);

  m = bz_tm_new(4, 12, 8192);
  configure(m, 5, &cfg);
  command(m, 5, BZ_TM_CMD_START, 5u + 0x80000000u, 0);
  stage_constant(m, 0, 0);
  bz_tm_block(m, 5, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("target half the range back is late", bz_tm_status(m, 5), 0x020);

  // STOP then a restart
  command(m, 5, BZ_TM_CMD_START, 6, 0);
  bz_tm_block(m, 6, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  command(m, 5, BZ_TM_CMD_STOP, 7, 0);
  bz_tm_block(m, 7, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("stopped", bz_tm_status(m, 5), 0x110);
  CHECK_EQ("stop in the record", bz_tm_psum(m, 5, BZ_TM_PSUM_STOP), 1);
  CHECK_EQ("stop record inactive", bz_tm_psum(m, 5, BZ_TM_PSUM_ACTIVE), 0);
  command(m, 5, BZ_TM_CMD_START, 8, 0);
  bz_tm_block(m, 8, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("restarted", bz_tm_status(m, 5), 0x211);

  // Undefined opcodes do nothing, unmapped words and STATUS writes fail
  CHECK_EQ("opcode 6 accepted on the bus", bz_tm_write_reg(m, 4, REG_COMMAND, 6, 0xF), 0);
  CHECK_EQ("opcode 6 ignored", bz_tm_status(m, 4), 0);
  CHECK_EQ("STATUS write fails", bz_tm_write_reg(m, 4, REG_STATUS, 1, 0xF), 1);
  bz_tm_read_reg(m, 4, 0x17, &error);
  CHECK_EQ("unmapped read fails", error, 1);
  CHECK_EQ("COMMAND reads 0", bz_tm_read_reg(m, 5, REG_COMMAND, &error), 0);
  CHECK_EQ("STATUS read", bz_tm_read_reg(m, 5, REG_STATUS, &error), 0x211);
  CHECK_EQ("reserved bits read 0",
           (bz_tm_write_reg(m, 4, REG_SPACING, 0xFFFFFFFFu, 0xF),
            bz_tm_read_reg(m, 4, REG_SPACING, &error)),
           0x007F7F7F);
  bz_tm_free(m);
}

// Coasting, and a time_lost descriptor

static void test_coast(void) {
  current_test = "coast_time_lost";
  void *track = bz_tm_new(4, 12, 8192);
  void *coast = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 124;
  void *models[2] = {track, coast};
  for (int n = 0; n < 2; n++) {
    configure(models[n], 0, &cfg);
    command(models[n], 0, BZ_TM_CMD_START, 0, 0);
    cfg.carrier_rate = 0x12345678u;
    configure(models[n], 1, &cfg);
    command(models[n], 1, BZ_TM_CMD_START, 0, 0);
    cfg.carrier_rate = 0;
    configure(models[n], 2, &cfg);
    stage_constant(models[n], 1, 0);
  }

  // Blocks 3 and 8 coasted; the epoch at 528 falls in block 8
  for (int block = 0; block < 17; block++) {
    int mode = (block == 3 || block == 8) ? BZ_TM_MODE_COAST : BZ_TM_MODE_TRACK;
    bz_tm_block(track, (uint64_t)block, BZ_TM_MODE_TRACK, block == 8, 40, 0, 0);
    bz_tm_block(coast, (uint64_t)block, mode, block == 8, 40, 0, 0);
    for (int channel = 0; channel < 2; channel++)
      for (int field = BZ_TM_NCO_PHASE; field <= BZ_TM_NCO_PERIOD; field++)
        CHECK_EQ("coasting advances like tracking",
                 bz_tm_nco(coast, channel, field),
                 bz_tm_nco(track, channel, field));
    if (mode == BZ_TM_MODE_COAST) {
      CHECK_EQ("coasted flag", bz_tm_psum(coast, 0, BZ_TM_PSUM_COASTED), 1);
      check_sum(coast, 0, 0, BZ_TM_TAP_DATA_PROMPT, 0, 0);
      check_sum(coast, 0, 1, BZ_TM_TAP_DATA_PROMPT, 0, 0);
      check_sum(coast, 0, 0, BZ_TM_TAP_NOISE, 0, 0);
    }
    if (block == 8) {
      CHECK_EQ("latch in a coasted block", bz_tm_latch_valid(coast, 0), 1);
      CHECK_EQ("latch chip", bz_tm_latch(coast, 0, BZ_TM_NCO_CHIP),
               bz_tm_latch(track, 0, BZ_TM_NCO_CHIP));
    }
  }

  // Dump at 528: 512 samples with 64 coasted in block 3 and 16 in block 8
  CHECK_EQ("dump", bz_tm_dump_next(coast, 0), 1);
  CHECK_EQ("end index of a coasted epoch", bz_tm_dump(coast, BZ_TM_DUMP_END_INDEX), 512);
  CHECK_EQ("end coasted", bz_tm_dump(coast, BZ_TM_DUMP_END_COASTED), 1);
  CHECK_EQ("coasted blocks", bz_tm_dump(coast, BZ_TM_DUMP_COASTED), 2);
  CHECK_EQ("prompt", bz_tm_dump_sum(coast, BZ_TM_TAP_DATA_PROMPT, 0), 1536 - 240);
  CHECK_EQ("tracked dump", bz_tm_dump_next(track, 0), 1);
  CHECK_EQ("tracked end index", bz_tm_dump(track, BZ_TM_DUMP_END_INDEX), 528);
  CHECK_EQ("tracked end coasted", bz_tm_dump(track, BZ_TM_DUMP_END_COASTED), 0);

  // The next integration (528 to 1040) holds the rest of block 8
  CHECK_EQ("second dump", bz_tm_dump_next(coast, 0), 1);
  CHECK_EQ("second end index", bz_tm_dump(coast, BZ_TM_DUMP_END_INDEX), 1040);
  CHECK_EQ("second coasted blocks", bz_tm_dump(coast, BZ_TM_DUMP_COASTED), 1);
  CHECK_EQ("second end coasted", bz_tm_dump(coast, BZ_TM_DUMP_END_COASTED), 0);
  CHECK_EQ("second prompt", bz_tm_dump_sum(coast, BZ_TM_TAP_DATA_PROMPT, 0), 1536 - 144);

  // A time_lost run over blocks 17 to 22 stops both active channels at its
  // first block and refuses a START pending for a later block. Channel 1
  // has one pending too, so it shows the refusal rather than the stop. A
  // START written after the first block and applying later in the run
  // stands.
  uint32_t rejected = bz_tm_events(coast, BZ_TM_EV_CMD_REJECTED);
  command(coast, 2, BZ_TM_CMD_START, 20, 0);
  command(coast, 1, BZ_TM_CMD_START, 40, 0);
  bz_tm_block(coast, 17, BZ_TM_MODE_COAST, 0, 0, 1, 0);
  CHECK_EQ("stopped by time_lost", bz_tm_status(coast, 0), 0x150);
  CHECK_EQ("stopped with its START refused", bz_tm_status(coast, 1), 0x160);
  CHECK_EQ("stop in the record", bz_tm_psum(coast, 1, BZ_TM_PSUM_STOP), 1);
  CHECK_EQ("channel stopped events", bz_tm_events(coast, BZ_TM_EV_CHANNEL_STOPPED), 2);
  CHECK_EQ("future START refused", bz_tm_status(coast, 2), 0x060);
  CHECK_EQ("refusals counted as rejections",
           bz_tm_events(coast, BZ_TM_EV_CMD_REJECTED), rejected + 2);
  command(coast, 2, BZ_TM_CMD_START, 20, 0);
  CHECK_EQ("START written after the first block", bz_tm_status(coast, 2), 0x062);
  int dumps = bz_tm_dump_count(coast, 0);
  for (int block = 18; block < 23; block++)
    bz_tm_block(coast, (uint64_t)block, BZ_TM_MODE_COAST, 0, 0, 1, block - 17);
  CHECK_EQ("START inside the run applied", bz_tm_status(coast, 2), 0x111);
  CHECK_EQ("no stop after the first block", bz_tm_events(coast, BZ_TM_EV_CHANNEL_STOPPED), 2);
  CHECK_EQ("started record", bz_tm_psum(coast, 2, BZ_TM_PSUM_ACTIVE), 1);
  CHECK_EQ("coasted record", bz_tm_psum(coast, 2, BZ_TM_PSUM_COASTED), 1);
  stage_constant(coast, 1, 0);
  for (int block = 23; block < 40; block++)
    bz_tm_block(coast, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  CHECK_EQ("no dumps after the stop", bz_tm_dump_count(coast, 0), dumps);
  CHECK_EQ("started channel still active", bz_tm_status(coast, 2), 0x111);
  CHECK_TRUE("started channel dumps", bz_tm_dump_count(coast, 2) > 0);
  bz_tm_free(track);
  bz_tm_free(coast);
}

// Signal generator

static void test_siggen_basics(void) {
  current_test = "siggen_basics";
  void *first = bz_sg_new(7, 4e6, 10.0);
  void *second = bz_sg_new(7, 4e6, 10.0);
  void *other = bz_sg_new(8, 4e6, 10.0);
  void *gens[3] = {first, second, other};
  for (int n = 0; n < 3; n++) {
    int sat = bz_sg_add_sat(gens[n], 1023);
    bz_sg_random_code(gens[n], sat, BZ_SG_DATA);
    bz_sg_set_power(gens[n], sat, 75.0, 0.5, 1);
    bz_sg_set_motion(gens[n], sat, 0.1, 0.001, 3.5, 0.25);
  }
  int same = 1, differs = 0, low = 0, high = 0, in_range = 1;
  for (int k = 0; k < 20000; k++) {
    int i1, q1, i2, q2, i3, q3;
    bz_sg_next(first, &i1, &q1);
    bz_sg_next(second, &i2, &q2);
    bz_sg_next(other, &i3, &q3);
    if (i1 != i2 || q1 != q2) same = 0;
    if (i1 != i3 || q1 != q3) differs = 1;
    if (i1 < -8 || i1 > 7 || q1 < -8 || q1 > 7) in_range = 0;
    if (i1 == -8) low = 1;
    if (i1 == 7) high = 1;
  }
  CHECK_TRUE("same seed gives the same samples", same);
  CHECK_TRUE("another seed gives other samples", differs);
  CHECK_TRUE("samples in -8..7", in_range);
  CHECK_TRUE("clamped at both ends", low && high);
  CHECK_EQ("sample index", bz_sg_index(first), 20000);

  int packing = 1;
  for (int word = 0; word < 32; word++) {
    uint32_t value = bz_sg_code_word(first, 0, BZ_SG_DATA, word);
    for (int bit = 0; bit < 32; bit++)
      if ((int)((value >> bit) & 1u) != bz_sg_code_chip(first, 0, BZ_SG_DATA, 32 * word + bit))
        packing = 0;
  }
  CHECK_TRUE("code words pack chip 32 w + j at bit j", packing);
  CHECK_EQ("chips past the end are 0", bz_sg_code_word(first, 0, BZ_SG_DATA, 31) >> 31, 0);
  bz_sg_free(first);
  bz_sg_free(second);
  bz_sg_free(other);

  // Noise alone: zero mean, variance sigma^2 plus the rounding 1/12
  void *g = bz_sg_new(3, 4e6, 2.0);
  double sum = 0, sum_sq = 0;
  const int count = 200000;
  for (int k = 0; k < count; k++) {
    int i, q;
    bz_sg_next(g, &i, &q);
    sum += i + q;
    sum_sq += (double)i * i + (double)q * q;
  }
  double mean = sum / (2.0 * count);
  double variance = sum_sq / (2.0 * count) - mean * mean;
  CHECK_TRUE("noise mean near 0", fabs(mean) < 0.02);
  CHECK_TRUE("noise variance near 4.08", fabs(variance - 4.083) < 0.1);
  bz_sg_free(g);
}

// Correlate the generator against its own code to check power, phase,
// components, subcarrier, second path and data symbols
static void correlate(void *g, int sat, int component, uint32_t subcarrier,
                      double carrier_rate, double code_rate, int count,
                      double *i_out, double *q_out) {
  double sum_i = 0, sum_q = 0;
  for (int k = 0; k < count; k++) {
    int i, q;
    bz_sg_next(g, &i, &q);
    double code_phase = code_rate * k;
    int chip = (int)floor(code_phase);
    int sub = (int)floor((code_phase - chip) * 32.0);
    chip %= 1023;
    int bit = bz_sg_code_chip(g, sat, component, chip) ^ (int)((subcarrier >> sub) & 1u);
    double sign = bit ? -1.0 : 1.0;
    double angle = 6.283185307179586 * carrier_rate * k;
    sum_i += sign * (i * cos(angle) + q * sin(angle));
    sum_q += sign * (q * cos(angle) - i * sin(angle));
  }
  *i_out = sum_i / count;
  *q_out = sum_q / count;
}

static void *one_sat(uint32_t seed, double cn0, double pilot_fraction,
                     int quadrature, uint32_t data_sub, double carrier_rate) {
  void *g = bz_sg_new(seed, 4e6, 2.0);
  int sat = bz_sg_add_sat(g, 1023);
  bz_sg_random_code(g, sat, BZ_SG_DATA);
  bz_sg_random_code(g, sat, BZ_SG_PILOT);
  bz_sg_set_power(g, sat, cn0, pilot_fraction, quadrature);
  bz_sg_set_subcarrier(g, sat, BZ_SG_DATA, data_sub);
  bz_sg_set_motion(g, sat, 0.0, carrier_rate, 0.0, 0.25);
  return g;
}

static void test_siggen_signal(void) {
  current_test = "siggen_signal";
  // 60 dB-Hz at 4 Msps with sigma 2: C = 2, amplitude sqrt(2)
  const double amplitude = sqrt(2.0);
  double i, q;

  void *g = one_sat(11, 60.0, 0.0, 0, BZ_SG_BPSK, 0.0);
  correlate(g, 0, BZ_SG_DATA, BZ_SG_BPSK, 0.0, 0.25, 200000, &i, &q);
  CHECK_TRUE("data amplitude from C/N0", fabs(i - amplitude) < 0.04);
  CHECK_TRUE("data in phase", fabs(q) < 0.04);
  bz_sg_free(g);

  g = one_sat(12, 60.0, 1.0, 1, BZ_SG_BPSK, 0.0123);
  correlate(g, 0, BZ_SG_PILOT, BZ_SG_BPSK, 0.0123, 0.25, 200000, &i, &q);
  CHECK_TRUE("quadrature pilot on Q with Doppler", fabs(q - amplitude) < 0.04);
  CHECK_TRUE("quadrature pilot not on I", fabs(i) < 0.04);
  bz_sg_free(g);

  g = one_sat(13, 60.0, 0.0, 0, BZ_SG_SINBOC11, 0.0);
  correlate(g, 0, BZ_SG_DATA, BZ_SG_SINBOC11, 0.0, 0.25, 200000, &i, &q);
  CHECK_TRUE("SinBOC(1,1) against its own replica", fabs(i - amplitude) < 0.04);
  bz_sg_free(g);
  g = one_sat(13, 60.0, 0.0, 0, BZ_SG_SINBOC11, 0.0);
  correlate(g, 0, BZ_SG_DATA, BZ_SG_BPSK, 0.0, 0.25, 200000, &i, &q);
  CHECK_TRUE("SinBOC(1,1) against a BPSK replica", fabs(i) < 0.04);
  bz_sg_free(g);

  // A second path in antiphase cancels, in phase doubles
  g = one_sat(14, 60.0, 0.0, 0, BZ_SG_BPSK, 0.0);
  bz_sg_set_path2(g, 0, 0.0, 1.0, 0.5);
  correlate(g, 0, BZ_SG_DATA, BZ_SG_BPSK, 0.0, 0.25, 200000, &i, &q);
  CHECK_TRUE("antiphase second path cancels", fabs(i) < 0.04);
  bz_sg_free(g);
  g = one_sat(14, 54.0, 0.0, 0, BZ_SG_BPSK, 0.0);
  bz_sg_set_path2(g, 0, 0.0, 1.0, 0.0);
  correlate(g, 0, BZ_SG_DATA, BZ_SG_BPSK, 0.0, 0.25, 200000, &i, &q);
  CHECK_TRUE("in-phase second path doubles",
             fabs(i - 2.0 * amplitude * pow(10.0, -6.0 / 20.0)) < 0.04);
  bz_sg_free(g);

  // Data symbols of one period each, and a secondary code on top
  g = one_sat(15, 70.0, 0.0, 0, BZ_SG_BPSK, 0.0);
  bz_sg_set_data(g, 0, 1);
  bz_sg_set_secondary(g, 0, BZ_SG_DATA, 5, 2);
  const int secondary[5] = {1, 0, 0, 1, 1};
  for (int n = 0; n < 5; n++) bz_sg_set_secondary_chip(g, 0, BZ_SG_DATA, n, secondary[n]);
  int wrong = 0;
  for (int period = 0; period < 12; period++) {
    correlate(g, 0, BZ_SG_DATA, BZ_SG_BPSK, 0.0, 0.25, 4092, &i, &q);
    int bit = bz_sg_data_bit(g, 0, period) ^ secondary[(2 + period) % 5];
    if ((i < 0) != (bit == 1)) wrong++;
    if (fabs(i) < 2.0) wrong++;
  }
  CHECK_EQ("periods with the wrong data and secondary sign", wrong, 0);
  bz_sg_free(g);
}

// Expected C/N0 against a Monte Carlo run of the generator: the signal of
// track loop_cn0_gap (128-chip BPSK code, 1 ms periods, 40 dB-Hz, 900 Hz,
// bits of 20 periods), correlated by the carrier table of the tracking core
// specification with a replica that follows it exactly. The ratios of summed
// estimator terms must meet the derivation within 0.2 dB. Over seeds 21 to
// 27 this run scatters by about 0.05 dB around it.
static double window_reading(double *filter_signal, double *filter_wide,
                             double narrow, double wide, int length) {
  *filter_signal += 0.5 * (narrow - *filter_signal);
  *filter_wide += 0.5 * (wide - *filter_wide);
  return 10.0 * log10((*filter_signal - *filter_wide) /
                      (length * *filter_wide - *filter_signal));
}

static void test_siggen_cn0(void) {
  current_test = "siggen_cn0";
  static const int table_cos[8] = {3, 1, -1, -3, -3, -1, 1, 3};
  static const int table_sin[8] = {1, 3, 3, 1, -1, -3, -3, -1};
  const double sample_rate = 8.4e6, chip_rate = 2.046e6, carrier_hz = 900.0;
  const int code_length = 128, bit_periods = 20, bits = 600;
  double period_samples = code_length * sample_rate / chip_rate;
  double code_rate = chip_rate / sample_rate * (1.0 + carrier_hz / 1575.42e6);
  double carrier_rate = carrier_hz / sample_rate;

  void *g = bz_sg_new(21, period_samples / 1.0e-3, 2.0);
  int sat = bz_sg_add_sat(g, code_length);
  bz_sg_random_code(g, sat, BZ_SG_DATA);
  bz_sg_set_subcarrier(g, sat, BZ_SG_DATA, BZ_SG_BPSK);
  bz_sg_set_power(g, sat, 40.0, 0.0, 0);
  bz_sg_set_motion(g, sat, 0.37, carrier_rate, 0.0, code_rate);
  bz_sg_set_data(g, sat, bit_periods);
  double expected_long = bz_sg_cn0_expected(g, sat, BZ_SG_DATA, bit_periods, 2);
  double expected_short = bz_sg_cn0_expected(g, sat, BZ_SG_DATA, 1, 4);

  // Period sums of the prompt
  int periods = bits * bit_periods;
  double *sum_i = calloc((size_t)periods, sizeof(double));
  double *sum_q = calloc((size_t)periods, sizeof(double));
  for (long k = 0;; k++) {
    double code = k * code_rate;
    int period = (int)floor(code / code_length);
    if (period >= periods) break;
    int chip = (int)floor(code) % code_length;
    double phase = 0.37 + k * carrier_rate;
    int sector = (int)floor(8.0 * (phase - floor(phase))) & 7;
    int i, q;
    bz_sg_next(g, &i, &q);
    int sign = bz_sg_code_chip(g, sat, BZ_SG_DATA, chip) ? -1 : 1;
    sum_i[period] += sign * (i * table_cos[sector] + q * table_sin[sector]);
    sum_q[period] += sign * (q * table_cos[sector] - i * table_sin[sector]);
  }

  // Estimator terms of 20-period dumps, and of windows of four one-period
  // dumps inside each bit
  double long_signal = 0.0, long_noise = 0.0, short_signal = 0.0, short_noise = 0.0;
  double long_a = 0.0, long_b = 0.0, short_a = 0.0, short_b = 0.0;
  double long_readings = 0.0, short_readings = 0.0, pair_narrow = 0.0, pair_wide = 0.0;
  int long_count = 0, short_count = 0;
  for (int bit = 0; bit < bits; bit++) {
    double bit_i = 0.0, bit_q = 0.0, bit_wide = 0.0;
    for (int window = 0; window < bit_periods / 4; window++) {
      double window_i = 0.0, window_q = 0.0, window_wide = 0.0;
      for (int m = 0; m < 4; m++) {
        int period = bit * bit_periods + 4 * window + m;
        window_i += sum_i[period];
        window_q += sum_q[period];
        window_wide += sum_i[period] * sum_i[period] + sum_q[period] * sum_q[period];
      }
      double window_narrow = window_i * window_i + window_q * window_q;
      short_signal += window_narrow - window_wide;
      short_noise += 4.0 * window_wide - window_narrow;
      double reading = window_reading(&short_a, &short_b, window_narrow, window_wide, 4);
      if (bit >= 2) {
        short_readings += reading;
        short_count++;
      }
      bit_i += window_i;
      bit_q += window_q;
      bit_wide += window_wide;
    }
    double bit_narrow = bit_i * bit_i + bit_q * bit_q;
    long_signal += bit_narrow - bit_wide;
    long_noise += bit_periods * bit_wide - bit_narrow;
    pair_narrow += bit_narrow;
    pair_wide += bit_wide;
    if (bit % 2 == 1) {
      double reading = window_reading(&long_a, &long_b, pair_narrow, pair_wide, bit_periods);
      if (bit >= 4) {
        long_readings += reading;
        long_count++;
      }
      pair_narrow = 0.0;
      pair_wide = 0.0;
    }
  }
  double measured_long = 10.0 * log10(long_signal / long_noise);
  double measured_short = 10.0 * log10(short_signal / short_noise);
  printf("siggen_cn0: 20-period dumps %.2f dB expected, %.2f dB run, mean reading %.2f dB\n",
         expected_long, measured_long, long_readings / long_count);
  printf("siggen_cn0: windows of four 1-period dumps %.2f dB expected, %.2f dB run, mean reading %.2f dB\n",
         expected_short, measured_short, short_readings / short_count);
  CHECK_TRUE("20-period dumps within 0.2 dB of the derivation",
             fabs(measured_long - expected_long) < 0.2);
  CHECK_TRUE("1-period windows within 0.2 dB of the derivation",
             fabs(measured_short - expected_short) < 0.2);
  free(sum_i);
  free(sum_q);
  bz_sg_free(g);
}

// The generator feeding the model: an E1-like SinBOC(1,1) signal with data
// and pilot, replica aligned to it

// A period share rounded to a step of 4 (tracking core specification,
// Integration and dump)
static int64_t round_share(int32_t share) {
  int64_t value = (int64_t)share + 2;
  int64_t step = value >= 0 ? value / 4 : -((-value + 3) / 4);
  if (step < -(1 << 17)) return -(1 << 17);
  return step > (1 << 17) - 1 ? (1 << 17) - 1 : step;
}

static void test_siggen_model(void) {
  current_test = "siggen_model";
  const int length = 4092;
  void *g = bz_sg_new(21, 4.092e6, 2.0);
  int sat = bz_sg_add_sat(g, length);
  bz_sg_random_code(g, sat, BZ_SG_DATA);
  bz_sg_random_code(g, sat, BZ_SG_PILOT);
  bz_sg_set_subcarrier(g, sat, BZ_SG_DATA, BZ_SG_SINBOC11);
  bz_sg_set_subcarrier(g, sat, BZ_SG_PILOT, BZ_SG_SINBOC11);
  bz_sg_set_power(g, sat, 50.0, 0.5, 0);
  bz_sg_set_data(g, sat, 1);
  const uint32_t carrier_rate = 4294967u;
  bz_sg_set_motion(g, sat, 0.0, carrier_rate / 4294967296.0, 0.0, 0.25);

  void *m = bz_tm_new(4, 12, 8192);
  for (int word = 0; word < 8192 / 32; word++) {
    uint32_t value = 0;
    for (int bit = 0; bit < 32; bit++) {
      int chip = 32 * word + bit;
      int component = chip < length ? BZ_SG_DATA : BZ_SG_PILOT;
      int in_code = chip < length ? chip : chip - length;
      if (in_code < length)
        value |= (uint32_t)bz_sg_code_chip(g, sat, component, in_code) << bit;
    }
    bz_tm_write_code(m, 7, word, value, 0xF);
  }
  chan_cfg_t cfg = default_cfg();
  cfg.code_length = length;
  cfg.pilot_base = length;
  cfg.data_subcarrier = cfg.pilot_subcarrier = BZ_SG_SINBOC11;
  cfg.carrier_rate = carrier_rate;
  cfg.spacing = 8 | (8 << 8) | (16 << 16);
  configure(m, 7, &cfg);
  command(m, 7, BZ_TM_CMD_START, 0, 0);

  const int blocks = 6 * 16368 / 64;
  for (int block = 0; block < blocks; block++) {
    for (int k = 0; k < 64; k++) {
      int i, q;
      bz_sg_next(g, &i, &q);
      bz_tm_sample(m, k, i, q);
    }
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
  }

  // START on chip 0 discards period 0: dumps at 2, 3, 4 and 5 periods
  CHECK_EQ("dumps", bz_tm_dump_count(m, 7), 4);
  int wrong_bits = 0, weak = 0, uneven = 0, shape = 0, wrong_end = 0;
  int wrong_powers = 0;
  for (int n = 0; bz_tm_dump_next(m, 7); n++) {
    int32_t data_prompt = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 0);
    int32_t data_q = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_DATA_PROMPT, 1);
    int32_t early = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_EARLY, 0);
    int32_t late = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_LATE, 0);
    int32_t prompt = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_PROMPT, 0);
    int32_t very_early = (int32_t)bz_tm_dump_sum(m, BZ_TM_TAP_PILOT_VERY_EARLY, 0);
    int period = (int)bz_tm_dump(m, BZ_TM_DUMP_PERIOD);
    if (bz_tm_dump(m, BZ_TM_DUMP_END_INDEX) != (uint64_t)(n + 2) * 16368) wrong_end++;
    if ((data_prompt < 0) != (bz_sg_data_bit(g, sat, period) == 1)) wrong_bits++;
    if (prompt < 8000 || abs(data_prompt) < 8000) weak++;
    if (abs(data_q) > prompt / 4) weak++;
    if (abs(early - late) > prompt / 4) uneven++;
    if (very_early > early || early > prompt) shape++;

    // A dump of one period: its powers are its own prompt, rounded
    for (int c = 0; c < 2; c++) {
      int tap = c ? BZ_TM_TAP_PILOT_PROMPT : BZ_TM_TAP_DATA_PROMPT;
      int64_t i = round_share((int32_t)bz_tm_dump_sum(m, tap, 0));
      int64_t q = round_share((int32_t)bz_tm_dump_sum(m, tap, 1));
      if ((int64_t)bz_tm_dump(m, c ? BZ_TM_DUMP_PILOT_NI : BZ_TM_DUMP_DATA_NI) != i ||
          (int64_t)bz_tm_dump(m, c ? BZ_TM_DUMP_PILOT_NQ : BZ_TM_DUMP_DATA_NQ) != q ||
          bz_tm_dump(m, c ? BZ_TM_DUMP_PILOT_WB : BZ_TM_DUMP_DATA_WB) !=
              (uint64_t)(i * i + q * q))
        wrong_powers++;
    }
  }
  CHECK_EQ("period powers of one-period dumps", wrong_powers, 0);
  CHECK_EQ("end indices one period apart", wrong_end, 0);
  CHECK_EQ("data prompt signs against the data bits", wrong_bits, 0);
  CHECK_EQ("weak or rotated prompts", weak, 0);
  CHECK_EQ("early and late unbalanced", uneven, 0);
  CHECK_EQ("correlation shape not peaked at prompt", shape, 0);
  bz_tm_free(m);
  bz_sg_free(g);
}

// Synchronizer commands through the inject stage

static void run_blocks(void *m, int first, int last) {
  for (int block = first; block <= last; block++)
    bz_tm_block(m, (uint64_t)block, BZ_TM_MODE_TRACK, 0, 0, 0, 0);
}

static void start_pair(void *host, void *sync, const chan_cfg_t *cfg) {
  configure(host, 0, cfg);
  configure(sync, 0, cfg);
  command(host, 0, BZ_TM_CMD_START, 0, 0);
  command(sync, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(host, 1, 0);
  stage_constant(sync, 1, 0);
  run_blocks(host, 0, 0);
  run_blocks(sync, 0, 0);
}

// A sync through the inject stage makes exactly the dumps of a host SYNC
// for the same block, without the slice record's sync flag
static void test_inject_sync(void) {
  current_test = "inject_sync";
  void *host = bz_tm_new(4, 12, 8192);
  void *sync = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 60;
  cfg.integration = 3 | (1 << 8) | (4u << 16) | (5u << 24);
  write_reg(host, 0, REG_SYNC, 3 | (1u << 8) | (2u << 16));
  start_pair(host, sync, &cfg);
  bz_tm_write_pattern(host, 0, 0, 0x5, 0xF);
  bz_tm_write_pattern(sync, 0, 0, 0x5, 0xF);
  bz_tm_write_pattern(host, 0, 4, 0x12, 0xF);
  bz_tm_write_pattern(sync, 0, 4, 0x12, 0xF);

  command(host, 0, BZ_TM_CMD_SYNC, 2, 0);
  bz_tm_sync_cmd(sync, 0, 1, 2, 0, 3, 1, 2, 0);
  run_blocks(host, 1, 2);
  run_blocks(sync, 1, 1);
  CHECK_EQ("nothing applied before the target block",
           bz_tm_events(sync, BZ_TM_EV_SYNC_APPLIED), 0);
  run_blocks(sync, 2, 2);
  CHECK_EQ("applied in the target block", bz_tm_events(sync, BZ_TM_EV_SYNC_APPLIED), 1);
  CHECK_EQ("host SYNC flags the slice record", bz_tm_psum(host, 0, BZ_TM_PSUM_SYNC), 1);
  CHECK_EQ("inject leaves the slice record", bz_tm_psum(sync, 0, BZ_TM_PSUM_SYNC), 0);
  run_blocks(host, 3, 100);
  run_blocks(sync, 3, 100);

  int compared = 0;
  int wiped = 0;
  while (bz_tm_dump_next(host, 0)) {
    uint64_t fields[BZ_TM_DUMP_BLOCK + 1];
    uint32_t sums[BZ_TM_NUM_TAPS][2];
    for (int field = 0; field <= BZ_TM_DUMP_BLOCK; field++) fields[field] = bz_tm_dump(host, field);
    for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
      for (int iq = 0; iq < 2; iq++) sums[tap][iq] = bz_tm_dump_sum(host, tap, iq);
    if (!bz_tm_dump_next(sync, 0)) {
      CHECK_TRUE("as many dumps with the synchronizer's command", 0);
      break;
    }
    for (int field = 0; field <= BZ_TM_DUMP_BLOCK; field++)
      CHECK_EQ("dump field", bz_tm_dump(sync, field), fields[field]);
    for (int tap = 0; tap < BZ_TM_NUM_TAPS; tap++)
      for (int iq = 0; iq < 2; iq++) CHECK_EQ("dump sum", bz_tm_dump_sum(sync, tap, iq), sums[tap][iq]);
    wiped += (int)fields[BZ_TM_DUMP_PILOT_WIPED];
    compared++;
  }
  CHECK_EQ("no extra dumps", bz_tm_dump_next(sync, 0), 0);
  CHECK_TRUE("dumps compared", compared >= 6);
  CHECK_TRUE("wiped dumps among them", wiped >= 3);
  bz_tm_free(host);
  bz_tm_free(sync);
}

// Unsync after sync: the data integration in progress ends at the first
// period from the target block, and both components go back to one period
static void test_inject_unsync(void) {
  current_test = "inject_unsync";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 60;
  cfg.integration = 3 | (2 << 8);
  configure(m, 0, &cfg);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);
  run_blocks(m, 0, 0);
  bz_tm_sync_cmd(m, 0, 1, 2, 0, 0, 0, 0, 0);
  run_blocks(m, 1, 28);
  bz_tm_sync_cmd(m, 0, 1, 30, 1, 0, 0, 0, 0);
  run_blocks(m, 29, 63);

  // Epochs every 512 samples from 272, where the sync applies (the first
  // after sample 128). Pilot 2 and data 3 periods from there, until the
  // unsync at 2320 (the first after 1920) cuts the data integration of
  // 1808 after one period. Then one period each, without wipe-off.
  const struct {
    uint64_t end;
    int data_end, pilot_end, data_length, pilot_length, wiped, settings;
  } expected[] = {
      {1296, 0, 1, 0, 2, 1, 1}, {1808, 1, 0, 3, 0, 1, 1}, {2320, 1, 1, 1, 2, 2, 2},
      {2832, 1, 1, 1, 1, 0, 2}, {3344, 1, 1, 1, 1, 0, 2},
  };
  int found = 0;
  while (bz_tm_dump_next(m, 0) && found < 5) {
    char what[64];
    snprintf(what, sizeof(what), "dump %d end index", found);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_END_INDEX), expected[found].end);
    snprintf(what, sizeof(what), "dump %d ends", found);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_END) * 2 + bz_tm_dump(m, BZ_TM_DUMP_PILOT_END),
             expected[found].data_end * 2 + expected[found].pilot_end);
    snprintf(what, sizeof(what), "dump %d lengths", found);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_LENGTH) * 32 + bz_tm_dump(m, BZ_TM_DUMP_PILOT_LENGTH),
             expected[found].data_length * 32 + expected[found].pilot_length);
    snprintf(what, sizeof(what), "dump %d wiped flags", found);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_DATA_WIPED) + bz_tm_dump(m, BZ_TM_DUMP_PILOT_WIPED),
             expected[found].wiped);
    snprintf(what, sizeof(what), "dump %d settings generation", found);
    CHECK_EQ(what, bz_tm_dump(m, BZ_TM_DUMP_SETTINGS_GENERATION), expected[found].settings);
    found++;
  }
  CHECK_EQ("dumps checked", found, 5);
  CHECK_EQ("two commands applied", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 2);
  bz_tm_free(m);
}

// Dropped commands: old generation, host command in the same block, target
// already passed, inactive channel
static void test_inject_drops(void) {
  current_test = "inject_drops";
  void *m = bz_tm_new(4, 12, 8192);
  chan_cfg_t cfg = default_cfg();
  cfg.code_chip = 60;
  configure(m, 0, &cfg);
  configure(m, 1, &cfg);
  command(m, 0, BZ_TM_CMD_START, 0, 0);
  stage_constant(m, 1, 0);
  run_blocks(m, 0, 0);

  bz_tm_sync_cmd(m, 0, 2, 3, 0, 0, 0, 0, 0);
  run_blocks(m, 1, 4);
  CHECK_EQ("old generation dropped", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 0);

  command(m, 0, BZ_TM_CMD_SETTINGS, 6, 0);
  bz_tm_sync_cmd(m, 0, 1, 6, 0, 0, 0, 0, 0);
  run_blocks(m, 5, 6);
  CHECK_EQ("a SETTINGS in the block does not stop it", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 1);

  command(m, 0, BZ_TM_CMD_SYNC, 8, 0);
  bz_tm_sync_cmd(m, 0, 1, 8, 1, 0, 0, 0, 0);
  run_blocks(m, 7, 8);
  CHECK_EQ("host SYNC in the block wins", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 1);

  bz_tm_sync_cmd(m, 0, 1, 8, 0, 0, 0, 0, 0);
  run_blocks(m, 9, 9);
  CHECK_EQ("passed target counted late", bz_tm_events(m, BZ_TM_EV_SYNC_LATE), 1);
  CHECK_EQ("passed target not applied", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 1);

  bz_tm_sync_cmd(m, 1, 0, 11, 0, 0, 0, 0, 0);
  bz_tm_sync_cmd(m, 0, 1, 11, 0, 0, 0, 0, 0);
  bz_tm_sync_cmd(m, 0, 1, 12, 1, 0, 0, 0, 0);
  run_blocks(m, 10, 12);
  CHECK_EQ("inactive channel dropped, newer command replaces the older",
           bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 2);
  CHECK_EQ("still none late", bz_tm_events(m, BZ_TM_EV_SYNC_LATE), 1);

  // A host SYNC one block before the command's target cancels it
  command(m, 0, BZ_TM_CMD_SYNC, 14, 0);
  bz_tm_sync_cmd(m, 0, 1, 15, 1, 0, 0, 0, 0);
  run_blocks(m, 13, 16);
  CHECK_EQ("cancelled by the earlier host SYNC", bz_tm_events(m, BZ_TM_EV_SYNC_APPLIED), 2);
  CHECK_EQ("and not late", bz_tm_events(m, BZ_TM_EV_SYNC_LATE), 1);
  bz_tm_free(m);
}

int main(int argc, char **argv) {
  const char *only = argc > 1 ? argv[1] : NULL;
  const struct {
    const char *name;
    void (*run)(void);
  } tests[] = {
      {"lfsr_definition", test_lfsr_definition},
      {"replica_block", test_replica_block},
      {"noise_tap", test_noise_tap},
      {"carrier_sectors", test_carrier_sectors},
      {"rate_change_17", test_rate_change},
      {"update_rules", test_update_rules},
      {"period_split", test_period_split},
      {"secondary_straddle", test_secondary_straddle},
      {"settings_mid", test_settings},
      {"secondary_shorten", test_secondary_shorten},
      {"resync", test_resync},
      {"inject_sync", test_inject_sync},
      {"inject_unsync", test_inject_unsync},
      {"inject_drops", test_inject_drops},
      {"commands", test_commands},
      {"coast_time_lost", test_coast},
      {"siggen_basics", test_siggen_basics},
      {"siggen_signal", test_siggen_signal},
      {"siggen_cn0", test_siggen_cn0},
      {"siggen_model", test_siggen_model},
  };
  int ran = 0;
  for (size_t n = 0; n < sizeof(tests) / sizeof(tests[0]); n++) {
    if (only && strcmp(only, tests[n].name) != 0) continue;
    int before = failures;
    tests[n].run();
    ran++;
    printf("%s %s\n", failures == before ? "ok  " : "FAIL", tests[n].name);
  }
  if (ran == 0) {
    printf("ERROR: no test named %s\n", only ? only : "");
    return 1;
  }
  if (failures) {
    printf("ERROR: %d checks failed\n", failures);
    return 1;
  }
  printf("TEST PASSED model %s seed=0\n", only ? only : "all");
  return 0;
}
