// Unit checks of the synchronizer model against hand-worked cases
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../bz_sync_model.h"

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

#define CHANNEL_BASE 0x09000u
#define PERIOD_SAMPLES 1000

static uint32_t rng_state = 12345;

static uint32_t next_random(void) {
  rng_state = rng_state * 1664525u + 1013904223u;
  return rng_state >> 8;
}

// One dump of a channel, one code period long unless lengths are given
typedef struct {
  int channel, generation;
  int data_end, pilot_end, data_length, pilot_length;
  int data_wiped, pilot_wiped, coasted;
  uint32_t period;
  int32_t data_i, data_q, pilot_i;
} dump_in_t;

static dump_in_t single(int channel, uint32_t period) {
  dump_in_t d;
  memset(&d, 0, sizeof(d));
  d.channel = channel;
  d.generation = 1;
  d.data_end = d.pilot_end = 1;
  d.data_length = d.pilot_length = 1;
  d.period = period;
  d.data_i = d.pilot_i = 100;
  return d;
}

static uint64_t end_index_of(uint32_t period) {
  return (uint64_t)(period + 1) * PERIOD_SAMPLES + 37;
}

static int feed(void *m, const dump_in_t *d) {
  bz_sm_dump_field(m, BZ_SM_DUMP_CHANNEL, (uint64_t)d->channel);
  bz_sm_dump_field(m, BZ_SM_DUMP_GENERATION, (uint64_t)d->generation);
  bz_sm_dump_field(m, BZ_SM_DUMP_DATA_END, (uint64_t)d->data_end);
  bz_sm_dump_field(m, BZ_SM_DUMP_PILOT_END, (uint64_t)d->pilot_end);
  bz_sm_dump_field(m, BZ_SM_DUMP_DATA_LENGTH, (uint64_t)d->data_length);
  bz_sm_dump_field(m, BZ_SM_DUMP_PILOT_LENGTH, (uint64_t)d->pilot_length);
  bz_sm_dump_field(m, BZ_SM_DUMP_DATA_WIPED, (uint64_t)d->data_wiped);
  bz_sm_dump_field(m, BZ_SM_DUMP_PILOT_WIPED, (uint64_t)d->pilot_wiped);
  bz_sm_dump_field(m, BZ_SM_DUMP_COASTED, (uint64_t)d->coasted);
  bz_sm_dump_field(m, BZ_SM_DUMP_END_INDEX, end_index_of(d->period));
  bz_sm_dump_field(m, BZ_SM_DUMP_PERIOD, d->period);
  for (int tap = 0; tap < 9; tap++) {
    bz_sm_dump_sum(m, tap, 0, 0);
    bz_sm_dump_sum(m, tap, 1, 0);
  }
  bz_sm_dump_sum(m, 1, 0, (uint32_t)d->data_i);
  bz_sm_dump_sum(m, 1, 1, (uint32_t)d->data_q);
  bz_sm_dump_sum(m, 5, 0, (uint32_t)d->pilot_i);
  return bz_sm_dump(m);
}

static void write_ok(void *m, int channel, int word, uint32_t value) {
  CHECK_EQ("register write accepted",
           bz_sm_write(m, CHANNEL_BASE + 0x20u * (uint32_t)channel + 4u * (uint32_t)word,
                       value, 0xF),
           0);
}

static uint32_t ctrl_word(int mode, int symbols, int rotation, int tolerance, int confirm,
                          int loss) {
  return (uint32_t)mode | ((uint32_t)symbols << 2) | ((uint32_t)rotation << 4) |
         ((uint32_t)tolerance << 8) | ((uint32_t)confirm << 16) | ((uint32_t)loss << 24);
}

static void load_pilot_pattern(void *m, int channel, const int *chips, int length) {
  uint32_t words[4] = {0, 0, 0, 0};
  for (int k = 0; k < length; k++)
    if (chips[k]) words[k >> 5] |= 1u << (k & 31);
  for (int word = 0; word < 4; word++) bz_sm_pattern_write(m, channel, 4 + word, words[word], 0xF);
}

static uint32_t state_of(void *m, int channel) {
  return bz_sm_status(m, channel, BZ_SM_ST_STATE);
}

// Registers

static void test_registers(void) {
  current_test = "registers";
  void *m = bz_sm_new(48);
  uint32_t data;
  CHECK_EQ("SYNC_CTRL read", bz_sm_read(m, 0x09000, &data), 0);
  CHECK_EQ("SYNC_CTRL reset", data, 0);
  bz_sm_read(m, 0x09004, &data);
  CHECK_EQ("SYNC_ALIGN reset", data, 0x100);
  bz_sm_read(m, 0x09008, &data);
  CHECK_EQ("BIT_SYNC reset", data, 20 | (1 << 8) | (8 << 16));
  CHECK_EQ("SYNC_CTRL write", bz_sm_write(m, 0x09020, 0xFFFFFFFFu, 0xF), 0);
  bz_sm_read(m, 0x09020, &data);
  CHECK_EQ("SYNC_CTRL reserved bits", data, 0x0F0F7F37u);
  CHECK_EQ("byte strobe", bz_sm_write(m, 0x09020, 0, 0x2), 0);
  bz_sm_read(m, 0x09020, &data);
  CHECK_EQ("only byte 1 written", data, 0x0F0F0037u);
  CHECK_EQ("SYMBOL_PERIODS 0 refused", bz_sm_write(m, 0x09024, 0, 0xF), 1);
  CHECK_EQ("SYMBOL_PERIODS 21 refused", bz_sm_write(m, 0x09024, 21 << 8, 0xF), 1);
  CHECK_EQ("SYMBOL_PERIODS 20 taken", bz_sm_write(m, 0x09024, (20 << 8) | 0xFF, 0xF), 0);
  bz_sm_read(m, 0x09024, &data);
  CHECK_EQ("SYNC_ALIGN value", data, (20 << 8) | 0x7F);
  CHECK_EQ("byte 0 alone keeps SYMBOL_PERIODS", bz_sm_write(m, 0x09024, 3, 0x1), 0);
  bz_sm_read(m, 0x09024, &data);
  CHECK_EQ("SYNC_ALIGN after byte 0", data, (20 << 8) | 3);
  CHECK_EQ("BIT_PERIODS 1 refused", bz_sm_write(m, 0x09028, 1 | (5 << 8), 0xF), 1);
  CHECK_EQ("BIT_PERIODS 21 refused", bz_sm_write(m, 0x09028, 21 | (5 << 8), 0xF), 1);
  CHECK_EQ("BIT_COUNT 0 refused", bz_sm_write(m, 0x09028, 10, 0xF), 1);
  bz_sm_read(m, 0x09028, &data);
  CHECK_EQ("BIT_SYNC unchanged", data, 20 | (1 << 8) | (8 << 16));
  CHECK_EQ("SYNC_STATUS read-only", bz_sm_write(m, 0x0902C, 1, 0xF), 1);
  CHECK_EQ("SYMBOLS read-only", bz_sm_write(m, 0x09030, 1, 0xF), 1);
  CHECK_EQ("offset 0x14", bz_sm_read(m, 0x09034, &data), 1);
  CHECK_EQ("offset 0x1C", bz_sm_write(m, 0x0903C, 1, 0xF), 1);
  CHECK_EQ("channel 47", bz_sm_read(m, 0x095E0, &data), 0);
  CHECK_EQ("channel 48", bz_sm_read(m, 0x09600, &data), 1);
  CHECK_EQ("last address", bz_sm_write(m, 0x09FFC, 1, 0xF), 1);
  CHECK_EQ("SYNCED_LO", bz_sm_read(m, 0x00800, &data), 0);
  CHECK_EQ("SYNCED_HI", bz_sm_read(m, 0x00804, &data), 0);
  CHECK_EQ("SYNC_ERROR", bz_sm_read(m, 0x00808, &data), 0);
  CHECK_EQ("SYNC_ERROR clear", data, 0);
  bz_sm_late(m);
  bz_sm_read(m, 0x00808, &data);
  CHECK_EQ("SYNC_LATE sticky", data, 1);
  CHECK_EQ("SYNCED_LO write", bz_sm_write(m, 0x00800, 1, 0xF), 1);
  CHECK_EQ("0x80C", bz_sm_read(m, 0x0080C, &data), 1);
  CHECK_EQ("0x8FC", bz_sm_read(m, 0x008FC, &data), 1);
  bz_sm_free(m);
}

// Pilot search, L = 25: the signs follow the pattern with polarity 1 and
// the first dump has pilot index 7
static void test_pilot_search(void) {
  current_test = "pilot_search";
  void *m = bz_sm_new(48);
  const int length = 25;
  const int first_index = 7;
  int chips[25];
  for (int k = 0; k < length; k++) chips[k] = (int)(next_random() & 1u);
  chips[0] = 0;
  chips[1] = 1;
  load_pilot_pattern(m, 3, chips, length);
  write_ok(m, 3, 0, ctrl_word(1, 1, 0, 2, 2, 4));
  write_ok(m, 3, 1, 9 | (1 << 8));
  bz_sm_job(m, 3, 1, 0, 0, 1, length);
  CHECK_EQ("search after the start", state_of(m, 3), BZ_SM_SEARCH);

  // The first dump of the search with index 24 after 25 dumps is dump 42
  // (index 7 + 42 = 49 = 24 mod 25); index 24 first appears at dump 17, too
  // early for a full history.
  int match_dump = -1, align_dump = -1, command_dump = -1;
  uint32_t period = 1;
  for (int n = 0; n < 140 && command_dump < 0; n++, period++) {
    dump_in_t d = single(3, period);
    int index = (first_index + n) % length;
    d.pilot_i = (chips[index] ^ 1) ? -500 : 500;
    int out = feed(m, &d);
    uint32_t state = state_of(m, 3);
    if (match_dump < 0 && state == BZ_SM_CONFIRM) match_dump = n;
    if (align_dump < 0 && state == BZ_SM_ALIGN) align_dump = n;
    if (out & BZ_SM_OUT_CMD) {
      command_dump = n;
      CHECK_EQ("issued at pilot index 23", index, length - 2);
      CHECK_EQ("target", bz_sm_cmd(m, BZ_SM_CMD_TARGET), end_index_of(period) / 64 + 2);
      CHECK_EQ("channel", bz_sm_cmd(m, BZ_SM_CMD_CHANNEL), 3);
      CHECK_EQ("generation", bz_sm_cmd(m, BZ_SM_CMD_GENERATION), 1);
      CHECK_EQ("sync", bz_sm_cmd(m, BZ_SM_CMD_UNSYNC), 0);
      CHECK_EQ("pilot index", bz_sm_cmd(m, BZ_SM_CMD_PILOT_INDEX), 0);
      CHECK_EQ("pilot polarity", bz_sm_cmd(m, BZ_SM_CMD_PILOT_POLARITY), 1);
      CHECK_EQ("data index", bz_sm_cmd(m, BZ_SM_CMD_DATA_INDEX), 9);
      CHECK_EQ("data polarity", bz_sm_cmd(m, BZ_SM_CMD_DATA_POLARITY), 1);
      CHECK_EQ("pending", state, BZ_SM_PENDING);
    }
  }
  CHECK_EQ("first match", match_dump, 42);
  CHECK_EQ("aligned two pattern periods later", align_dump, 92);
  CHECK_EQ("command at the next index 23", command_dump, 116);
  CHECK_EQ("metric of a clean match", bz_sm_status(m, 3, BZ_SM_ST_METRIC), length);
  CHECK_EQ("polarity in the status", bz_sm_status(m, 3, BZ_SM_ST_POLARITY), 1);

  // Outcome: the period two above is the first wiped one
  dump_in_t d = single(3, period);
  CHECK_EQ("nothing before the sync period", feed(m, &d), 0);
  CHECK_EQ("still pending", state_of(m, 3), BZ_SM_PENDING);
  d = single(3, period + 1);
  d.pilot_wiped = d.data_wiped = 1;
  feed(m, &d);
  CHECK_EQ("synced", state_of(m, 3), BZ_SM_SYNCED);
  uint32_t word;
  bz_sm_read(m, 0x00800, &word);
  CHECK_EQ("SYNCED_LO", word, 1u << 3);
  bz_sm_free(m);
}

// With CONFIRM = 0 a match aligns at once, and a failed compare in CONFIRM
// goes back to the search. A wrong sign at the first confirmation costs one
// pattern period.
static void test_confirm_rules(void) {
  current_test = "confirm_rules";
  void *m = bz_sm_new(48);
  const int length = 5;
  int chips[5] = {0, 0, 1, 0, 1};
  load_pilot_pattern(m, 0, chips, length);
  load_pilot_pattern(m, 1, chips, length);
  write_ok(m, 0, 0, ctrl_word(1, 0, 0, 0, 0, 0));
  write_ok(m, 1, 0, ctrl_word(1, 0, 0, 0, 1, 0));
  bz_sm_job(m, 0, 1, 0, 0, 1, length);
  bz_sm_job(m, 1, 1, 0, 0, 1, length);
  int aligned[2] = {-1, -1};
  for (int n = 0; n < 30; n++) {
    for (int channel = 0; channel < 2; channel++) {
      dump_in_t d = single(channel, (uint32_t)n + 1);
      d.pilot_i = chips[n % length] ? -1 : 1;
      if (channel == 1 && n == 9) d.pilot_i = -d.pilot_i;
      feed(m, &d);
      if (aligned[channel] < 0 && state_of(m, channel) == BZ_SM_ALIGN) aligned[channel] = n;
    }
  }
  CHECK_EQ("CONFIRM 0 aligns on the first match", aligned[0], 4);
  CHECK_EQ("a failed confirmation costs a pattern period", aligned[1], 19);
  bz_sm_free(m);
}

// Coasted dumps, gaps in the period count, old generations, a host SYNC
static void test_search_breaks(void) {
  current_test = "search_breaks";
  void *m = bz_sm_new(48);
  const int length = 4;
  int chips[4] = {0, 1, 1, 1};
  load_pilot_pattern(m, 2, chips, length);
  write_ok(m, 2, 0, ctrl_word(1, 0, 0, 0, 0, 0));
  bz_sm_job(m, 2, 1, 0, 0, 5, length);

  uint32_t period = 10;
  for (int n = 0; n < 3; n++, period++) {
    dump_in_t d = single(2, period);
    d.generation = 5;
    d.pilot_i = chips[n] ? -1 : 1;
    feed(m, &d);
  }
  dump_in_t gap = single(2, period + 1);
  gap.generation = 5;
  gap.pilot_i = chips[3] ? -1 : 1;
  feed(m, &gap);
  CHECK_EQ("gap clears the history", state_of(m, 2), BZ_SM_SEARCH);
  period += 2;
  for (int n = 0; n < 4; n++, period++) {
    dump_in_t d = single(2, period);
    d.generation = 5;
    d.pilot_i = chips[n] ? -1 : 1;
    if (n == 3) d.coasted = 1;
    feed(m, &d);
  }
  CHECK_EQ("coasted dump clears the history", state_of(m, 2), BZ_SM_SEARCH);
  for (int n = 0; n < 4; n++, period++) {
    dump_in_t d = single(2, period);
    d.generation = 4;
    d.pilot_i = chips[n] ? -1 : 1;
    feed(m, &d);
  }
  CHECK_EQ("old generation ignored", state_of(m, 2), BZ_SM_SEARCH);
  period -= 4;
  for (int n = 0; n < 4; n++, period++) {
    dump_in_t d = single(2, period);
    d.generation = 5;
    d.pilot_i = chips[n] ? -1 : 1;
    feed(m, &d);
  }
  CHECK_EQ("four clean dumps align", state_of(m, 2), BZ_SM_ALIGN);
  dump_in_t host = single(2, period);
  host.generation = 5;
  host.data_wiped = 1;
  feed(m, &host);
  CHECK_EQ("host SYNC takes the channel to SYNCED", state_of(m, 2), BZ_SM_SYNCED);
  bz_sm_job(m, 2, 0, 1, 0, 5, length);
  CHECK_EQ("stop", state_of(m, 2), BZ_SM_IDLE);
  bz_sm_free(m);
}

// Symbols: 4 periods from two-period dumps, rotation 1, saturation and the
// negation of the most negative value
static void test_symbols(void) {
  current_test = "symbols";
  void *m = bz_sm_new(48);
  write_ok(m, 7, 0, ctrl_word(1, 1, 1, 0, 0, 0));
  write_ok(m, 7, 1, 4 << 8);
  bz_sm_job(m, 7, 1, 0, 0, 1, 0);
  dump_in_t d = single(7, 100);
  d.data_wiped = d.pilot_wiped = 1;
  d.data_length = 2;
  d.data_i = 1000;
  d.data_q = -30;
  CHECK_EQ("host SYNC entry dump starts a symbol", feed(m, &d), 0);
  d.period = 102;
  d.data_i = 24;
  d.data_q = -70;
  d.coasted = 2;
  CHECK_EQ("second dump completes it", feed(m, &d), BZ_SM_OUT_SYMBOL);
  CHECK_EQ("I is -Q", (int32_t)bz_sm_symbol(m, BZ_SM_SYM_I), 100);
  CHECK_EQ("Q is I", (int32_t)bz_sm_symbol(m, BZ_SM_SYM_Q), 1024);
  CHECK_EQ("count from 0", bz_sm_symbol(m, BZ_SM_SYM_COUNT), 0);
  CHECK_EQ("coasted", bz_sm_symbol(m, BZ_SM_SYM_COASTED), 1);
  CHECK_EQ("end index", bz_sm_symbol(m, BZ_SM_SYM_END_INDEX), end_index_of(102));
  CHECK_EQ("channel", bz_sm_symbol(m, BZ_SM_SYM_CHANNEL), 7);

  d.coasted = 0;
  d.data_i = 0;
  d.data_q = -2147483647 - 1;
  d.period = 104;
  feed(m, &d);
  d.data_q = -5;
  d.period = 106;
  feed(m, &d);
  CHECK_EQ("saturated Q negated to the largest value", (int32_t)bz_sm_symbol(m, BZ_SM_SYM_I),
           2147483647);
  CHECK_EQ("count 1", bz_sm_symbol(m, BZ_SM_SYM_COUNT), 1);
  CHECK_EQ("not coasted", bz_sm_symbol(m, BZ_SM_SYM_COASTED), 0);

  // A pilot-only dump adds nothing, and one of three periods overshoots
  d.data_end = 0;
  d.data_i = 999;
  d.period = 107;
  CHECK_EQ("pilot-only dump", feed(m, &d), 0);
  d.data_end = 1;
  d.data_length = 3;
  d.data_i = 7;
  d.data_q = 0;
  d.period = 110;
  feed(m, &d);
  d.data_length = 1;
  d.data_i = 5;
  d.period = 111;
  CHECK_EQ("four periods or more", feed(m, &d), BZ_SM_OUT_SYMBOL);
  CHECK_EQ("sum of the two", (int32_t)bz_sm_symbol(m, BZ_SM_SYM_Q), 12);
  CHECK_EQ("SYMBOLS", bz_sm_status(m, 7, BZ_SM_ST_SYMBOLS), 3);
  bz_sm_free(m);
}

// Loss: LOSS = 3 negative prompts in a row, a positive one clears the count
static void test_loss(void) {
  current_test = "loss";
  void *m = bz_sm_new(48);
  write_ok(m, 40, 0, ctrl_word(1, 0, 0, 0, 0, 3));
  bz_sm_job(m, 40, 1, 0, 0, 2, 25);
  dump_in_t d = single(40, 50);
  d.generation = 2;
  d.data_wiped = d.pilot_wiped = 1;
  feed(m, &d);
  CHECK_EQ("synced", state_of(m, 40), BZ_SM_SYNCED);
  const int32_t prompts[] = {-1, -1, 1, -1, -1};
  for (int k = 0; k < 5; k++) {
    d.period++;
    d.pilot_i = prompts[k];
    CHECK_EQ("no drop yet", feed(m, &d), 0);
  }
  d.period++;
  d.pilot_i = 5;
  d.coasted = 1;
  CHECK_EQ("coasted dump not checked", feed(m, &d), 0);
  d.coasted = 0;
  d.pilot_i = -5;
  d.pilot_end = 0;
  d.period++;
  CHECK_EQ("data-only dump not checked", feed(m, &d), 0);
  d.pilot_end = 1;
  d.period++;
  CHECK_EQ("third mismatch drops", feed(m, &d), BZ_SM_OUT_CMD | BZ_SM_OUT_LOST);
  CHECK_EQ("unsync", bz_sm_cmd(m, BZ_SM_CMD_UNSYNC), 1);
  CHECK_EQ("target", bz_sm_cmd(m, BZ_SM_CMD_TARGET), end_index_of(d.period) / 64 + 2);
  CHECK_EQ("losing", state_of(m, 40), BZ_SM_LOSING);
  CHECK_EQ("LOST", bz_sm_status(m, 40, BZ_SM_ST_LOST), 1);
  d.period++;
  feed(m, &d);
  CHECK_EQ("still losing before the period", state_of(m, 40), BZ_SM_LOSING);
  d.period++;
  d.data_wiped = d.pilot_wiped = 0;
  feed(m, &d);
  CHECK_EQ("search again", state_of(m, 40), BZ_SM_SEARCH);
  CHECK_EQ("LOST stays", bz_sm_status(m, 40, BZ_SM_ST_LOST), 1);
  uint32_t word;
  bz_sm_read(m, 0x09000 + 0x20 * 40 + 0xC, &word);
  CHECK_EQ("SYNC_STATUS", word & 0xF, 0x9);
  bz_sm_job(m, 40, 1, 0, 0, 3, 25);
  CHECK_EQ("LOST cleared by a start", bz_sm_status(m, 40, BZ_SM_ST_LOST), 0);
  bz_sm_free(m);
}

// A settings job that changes L restarts the search, keeping LOST and the
// symbol counts, and a host SYNC then brings polarity 0
static void test_settings_restart(void) {
  current_test = "settings_restart";
  void *m = bz_sm_new(48);
  write_ok(m, 12, 0, ctrl_word(1, 1, 0, 0, 0, 1));
  bz_sm_job(m, 12, 1, 0, 0, 1, 4);
  dump_in_t d = single(12, 10);
  d.data_wiped = d.pilot_wiped = 1;
  feed(m, &d);
  d.period++;
  d.pilot_i = -1;
  CHECK_EQ("loss", feed(m, &d), BZ_SM_OUT_CMD | BZ_SM_OUT_LOST | BZ_SM_OUT_SYMBOL);
  bz_sm_job(m, 12, 0, 0, 1, 1, 4);
  CHECK_EQ("same L changes nothing", state_of(m, 12), BZ_SM_LOSING);
  bz_sm_job(m, 12, 0, 0, 1, 1, 5);
  CHECK_EQ("new L restarts the search", state_of(m, 12), BZ_SM_SEARCH);
  CHECK_EQ("LOST kept", bz_sm_status(m, 12, BZ_SM_ST_LOST), 1);
  CHECK_EQ("SYMBOLS kept", bz_sm_status(m, 12, BZ_SM_ST_SYMBOLS), 2);
  CHECK_EQ("L", bz_sm_status(m, 12, BZ_SM_ST_SECONDARY_LENGTH), 5);
  d.period = 40;
  d.pilot_i = 3;
  CHECK_EQ("wiped dump after the restart", feed(m, &d), BZ_SM_OUT_SYMBOL);
  CHECK_EQ("synced again", state_of(m, 12), BZ_SM_SYNCED);
  CHECK_EQ("host SYNC polarity", bz_sm_status(m, 12, BZ_SM_ST_POLARITY), 0);
  CHECK_EQ("symbol count runs on", bz_sm_symbol(m, BZ_SM_SYM_COUNT), 2);
  bz_sm_free(m);
}

// Bit search: 20 periods a bit, the boundary at offset 13 of the search
static void test_bit_search(void) {
  current_test = "bit_search";
  void *m = bz_sm_new(48);
  const int boundary = 13;
  write_ok(m, 9, 0, ctrl_word(2, 0, 0, 0, 0, 0));
  write_ok(m, 9, 2, 20 | (16 << 8) | (8 << 16));
  bz_sm_job(m, 9, 1, 0, 0, 1, 0);
  int bit = 0, command_dump = -1, align_dump = -1;
  for (int n = 0; n < 20 * 40 && command_dump < 0; n++) {
    if (n % 20 == boundary) bit = (n == boundary) ? 1 : (int)(next_random() & 1u);
    dump_in_t d = single(9, (uint32_t)n + 3);
    d.data_i = bit ? -300 : 300;
    int out = feed(m, &d);
    if (align_dump < 0 && state_of(m, 9) == BZ_SM_ALIGN) align_dump = n;
    if (out & BZ_SM_OUT_CMD) {
      command_dump = n;
      CHECK_EQ("all sync fields 0", bz_sm_cmd(m, BZ_SM_CMD_PILOT_POLARITY) +
                                        bz_sm_cmd(m, BZ_SM_CMD_DATA_INDEX) +
                                        bz_sm_cmd(m, BZ_SM_CMD_DATA_POLARITY),
               0);
    }
  }
  CHECK_EQ("search of 16 bits ends at dump 319", align_dump, 319);
  CHECK_EQ("bit offset", bz_sm_status(m, 9, BZ_SM_ST_BIT_OFFSET), boundary);
  CHECK_TRUE("c1 at most one change a bit", bz_sm_status(m, 9, BZ_SM_ST_METRIC) <= 16);
  CHECK_EQ("command two periods before a bit", command_dump % 20, boundary - 2);
  CHECK_EQ("first such dump", command_dump, 331);
  bz_sm_free(m);
}

// Random signs never confirm a pilot sync, and a bit search on noise fails
static void test_noise(void) {
  current_test = "noise";
  void *m = bz_sm_new(48);
  int chips[25];
  for (int k = 0; k < 25; k++) chips[k] = (int)(next_random() & 1u);
  load_pilot_pattern(m, 0, chips, 25);
  write_ok(m, 0, 0, ctrl_word(1, 0, 0, 2, 2, 0));
  write_ok(m, 1, 0, ctrl_word(2, 0, 0, 0, 0, 0));
  write_ok(m, 1, 2, 20 | (40 << 8) | (8 << 16));
  bz_sm_job(m, 0, 1, 0, 0, 1, 25);
  bz_sm_job(m, 1, 1, 0, 0, 1, 0);
  int commands = 0, matches = 0;
  for (int n = 0; n < 50000; n++) {
    for (int channel = 0; channel < 2; channel++) {
      dump_in_t d = single(channel, (uint32_t)n + 1);
      d.pilot_i = (next_random() & 1u) ? -9 : 9;
      d.data_i = (next_random() & 1u) ? -9 : 9;
      if (feed(m, &d) & BZ_SM_OUT_CMD) commands++;
    }
    if (state_of(m, 0) == BZ_SM_CONFIRM) matches++;
  }
  CHECK_EQ("no command from noise", commands, 0);
  printf("noise: %d dumps in CONFIRM\n", matches);
  bz_sm_free(m);
}

int main(int argc, char **argv) {
  const char *only = argc > 1 ? argv[1] : NULL;
  const struct {
    const char *name;
    void (*run)(void);
  } tests[] = {
      {"registers", test_registers},   {"pilot_search", test_pilot_search},
      {"confirm_rules", test_confirm_rules}, {"search_breaks", test_search_breaks},
      {"symbols", test_symbols},       {"loss", test_loss},
      {"bit_search", test_bit_search}, {"noise", test_noise},
      {"settings_restart", test_settings_restart},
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
  printf("TEST PASSED sync model %s seed=0\n", only ? only : "all");
  return 0;
}
