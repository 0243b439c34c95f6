// Double-precision receiver: exact wipe-off and correlation, floating-point loops
#include "bz_dp_rx.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "bz_loop_model.h"
#include "bz_siggen.h"

#define MAX_CODE_LENGTH 16384
#define PILOT_TAPS 5
#define BLOCK_SAMPLES 64
#define APPLY_DELAY 128
#define PROMPT 2
#define SHARE_MAX ((1ll << 17) - 1)

static const double two_pi = 6.283185307179586476925286766559;

// The tracking core's carrier table, indexed by the top three phase bits
static const double table_cos[8] = {3, 1, -1, -3, -3, -1, 1, 3};
static const double table_sin[8] = {1, 3, 3, 1, -1, -3, -3, -1};

typedef struct {
  double code_phase;
  double cn0;
  int valid;
} epoch_t;

typedef struct {
  int code_length;
  uint32_t subcarrier;
  int offset[PILOT_TAPS];
  int data;
  int length;
  int8_t code[MAX_CODE_LENGTH];

  // NCOs, code phase as chip and fraction like the hardware's n and f
  int started;
  long long start_index;
  double phase, rate;
  int chip;
  double fraction, code_rate;

  // Start and sync requests
  int start_pending;
  long long start_at;
  unsigned start_phase;
  int start_rate;
  int start_chip;
  unsigned start_fraction;
  unsigned long long start_code_rate;
  int sync_pending;
  long long sync_at;

  // Integration
  int collecting;
  int synced;
  int periods;
  double sum[PILOT_TAPS][2];
  int dumps;

  // Prompt of each period for C/N0: the prompt sum where the period began,
  // and the exact and rounded period powers of the integration
  double period_mark[2];
  double narrow[2], wide;
  long long fixed_narrow[2], fixed_wide;

  // Update waiting for its sample
  int update_pending;
  long long apply_index;
  double next_rate, next_code_rate;

  epoch_t *epochs;
  int num_epochs, epoch_room;
} channel_t;

typedef struct {
  void *siggen;
  int sat;
  int num_chans;
  channel_t *chan;
  void *loops;
  long long index;
  long long epoch_first;
  int epoch_period;
  int epoch_count;
  int carrier_table;
  void *fixed;
} receiver_t;

void *bz_dp_new(void *siggen, int sat, int num_chans) {
  receiver_t *rx = (receiver_t *)calloc(1, sizeof(receiver_t));
  rx->siggen = siggen;
  rx->sat = sat;
  rx->num_chans = num_chans;
  rx->chan = (channel_t *)calloc((size_t)num_chans, sizeof(channel_t));
  rx->loops = bz_lf_new(num_chans);
  rx->epoch_first = -1;
  return rx;
}

void bz_dp_free(void *handle) {
  receiver_t *rx = (receiver_t *)handle;
  for (int c = 0; c < rx->num_chans; c++) free(rx->chan[c].epochs);
  bz_lf_free(rx->loops);
  if (rx->fixed) bz_lm_free(rx->fixed);
  free(rx->chan);
  free(rx);
}

static void set_channel(receiver_t *rx, int channel, int component,
                        int code_length, uint32_t subcarrier,
                        const int offset[PILOT_TAPS], int length) {
  channel_t *ch = &rx->chan[channel];
  ch->code_length = code_length;
  ch->subcarrier = subcarrier;
  memcpy(ch->offset, offset, sizeof(ch->offset));
  ch->data = component == BZ_SG_DATA;
  ch->length = length;
  for (int chip = 0; chip < code_length; chip++)
    ch->code[chip] =
        bz_sg_code_chip(rx->siggen, rx->sat, component, chip) ? -1 : 1;
}

void bz_dp_channel(void *handle, int channel, int code_length,
                   uint32_t pilot_subcarrier, int pilot_el, int pilot_wide,
                   int pilot_length) {
  int offset[PILOT_TAPS] = {pilot_wide, pilot_el, 0, -pilot_el, -pilot_wide};
  set_channel((receiver_t *)handle, channel, BZ_SG_PILOT, code_length,
              pilot_subcarrier, offset, pilot_length);
}

void bz_dp_data_channel(void *handle, int channel, int code_length,
                        uint32_t data_subcarrier, int data_el,
                        int data_length) {
  int offset[PILOT_TAPS] = {0, data_el, 0, -data_el, 0};
  set_channel((receiver_t *)handle, channel, BZ_SG_DATA, code_length,
              data_subcarrier, offset, data_length);
}

void bz_dp_carrier_table(void *handle, int on) {
  ((receiver_t *)handle)->carrier_table = on;
}

void bz_dp_fixed_loops(void *handle) {
  receiver_t *rx = (receiver_t *)handle;
  if (!rx->fixed) rx->fixed = bz_lm_new(rx->num_chans);
}

void bz_dp_loop_word(void *handle, int channel, int word, unsigned value) {
  receiver_t *rx = (receiver_t *)handle;
  bz_lf_settings(rx->loops, channel, word, value);
  if (rx->fixed)
    bz_lm_write(rx->fixed,
                BZ_LM_CHAN_BASE + BZ_LM_CHAN_STRIDE * (unsigned)channel +
                    4u * (unsigned)word,
                value, 0xF, 0);
}

void bz_dp_start(void *handle, int channel, long long block,
                 unsigned carrier_phase, int carrier_rate, int code_chip,
                 unsigned code_fraction, unsigned long long code_rate) {
  channel_t *ch = &((receiver_t *)handle)->chan[channel];
  ch->start_pending = 1;
  ch->start_at = block * BLOCK_SAMPLES;
  ch->start_phase = carrier_phase;
  ch->start_rate = carrier_rate;
  ch->start_chip = code_chip;
  ch->start_fraction = code_fraction;
  ch->start_code_rate = code_rate;
}

void bz_dp_sync(void *handle, int channel, long long block) {
  channel_t *ch = &((receiver_t *)handle)->chan[channel];
  ch->sync_pending = 1;
  ch->sync_at = block * BLOCK_SAMPLES;
}

void bz_dp_epochs(void *handle, long long first, int period) {
  receiver_t *rx = (receiver_t *)handle;
  rx->epoch_first = first;
  rx->epoch_period = period;
}

static void clear_sums(channel_t *ch) {
  memset(ch->sum, 0, sizeof(ch->sum));
  memset(ch->period_mark, 0, sizeof(ch->period_mark));
  memset(ch->narrow, 0, sizeof(ch->narrow));
  memset(ch->fixed_narrow, 0, sizeof(ch->fixed_narrow));
  ch->wide = 0;
  ch->fixed_wide = 0;
}

// A period's prompt as the tracking core rounds it for the C/N0 powers
static long long round_share(double share) {
  long long value = llround(share) + 2;
  value = value >= 0 ? value / 4 : -((-value + 3) / 4);
  if (value < -SHARE_MAX - 1) return -SHARE_MAX - 1;
  return value > SHARE_MAX ? SHARE_MAX : value;
}

static void end_period(channel_t *ch) {
  for (int iq = 0; iq < 2; iq++) {
    double share = ch->sum[PROMPT][iq] - ch->period_mark[iq];
    long long rounded = round_share(share);
    ch->narrow[iq] += share;
    ch->wide += share * share;
    ch->fixed_narrow[iq] += rounded;
    ch->fixed_wide += rounded * rounded;
    ch->period_mark[iq] = ch->sum[PROMPT][iq];
  }
}

static void start_channel(receiver_t *rx, int channel) {
  channel_t *ch = &rx->chan[channel];
  ch->start_pending = 0;
  ch->started = 1;
  ch->start_index = rx->index;
  ch->phase = ch->start_phase / 4294967296.0;
  ch->rate = ch->start_rate / 4294967296.0;
  ch->chip = ch->start_chip;
  ch->fraction = ch->start_fraction / 4294967296.0;
  ch->code_rate = (double)ch->start_code_rate / 1099511627776.0;
  ch->collecting = 0;
  ch->synced = 0;
  ch->periods = 0;
  ch->update_pending = 0;
  clear_sums(ch);
  bz_lf_start(rx->loops, channel, (double)ch->start_rate,
              (double)ch->start_code_rate,
              (unsigned long long)(rx->index / BLOCK_SAMPLES));
  if (rx->fixed)
    bz_lm_job(rx->fixed, channel, 1, 0, 0, 1, (unsigned)ch->start_rate,
              ch->start_code_rate,
              (unsigned long long)(rx->index / BLOCK_SAMPLES));
}

// The same dump through the bit-exact loop model, with the sums rounded to
// the hardware's 32-bit accumulators
static void dump_fixed(receiver_t *rx, int channel, long long end_index,
                       int length) {
  channel_t *ch = &rx->chan[channel];
  void *lm = rx->fixed;
  unsigned long long fields[BZ_LM_NUM_DUMP_FIELDS] = {0};

  fields[BZ_LM_DUMP_CHANNEL] = (unsigned long long)channel;
  fields[BZ_LM_DUMP_GENERATION] = 1;
  fields[BZ_LM_DUMP_DATA_END] = (unsigned long long)ch->data;
  fields[BZ_LM_DUMP_PILOT_END] = (unsigned long long)!ch->data;
  fields[BZ_LM_DUMP_DATA_LENGTH] = (unsigned long long)(ch->data ? length : 0);
  fields[BZ_LM_DUMP_PILOT_LENGTH] = (unsigned long long)(ch->data ? 0 : length);
  fields[BZ_LM_DUMP_DATA_WIPED] = (unsigned long long)(ch->data && ch->synced);
  fields[BZ_LM_DUMP_PILOT_WIPED] =
      (unsigned long long)(!ch->data && ch->synced);
  fields[BZ_LM_DUMP_END_INDEX] = (unsigned long long)end_index;
  fields[ch->data ? BZ_LM_DUMP_DATA_NI : BZ_LM_DUMP_PILOT_NI] =
      (unsigned long long)ch->fixed_narrow[0];
  fields[ch->data ? BZ_LM_DUMP_DATA_NQ : BZ_LM_DUMP_PILOT_NQ] =
      (unsigned long long)ch->fixed_narrow[1];
  fields[ch->data ? BZ_LM_DUMP_DATA_WB : BZ_LM_DUMP_PILOT_WB] =
      (unsigned long long)ch->fixed_wide;
  for (int f = 0; f < BZ_LM_NUM_DUMP_FIELDS; f++)
    bz_lm_dump_field(lm, f, fields[f]);
  for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
    bz_lm_dump_sum(lm, t, 0, 0);
    bz_lm_dump_sum(lm, t, 1, 0);
  }
  for (int t = 0; t < PILOT_TAPS; t++) {
    int tap = ch->data ? BZ_LM_TAP_DATA_EARLY + t - 1
                       : BZ_LM_TAP_PILOT_VERY_EARLY + t;
    if (ch->data && (t == 0 || t == PILOT_TAPS - 1)) continue;
    bz_lm_dump_sum(lm, tap, 0, (unsigned)(long long)llround(ch->sum[t][0]));
    bz_lm_dump_sum(lm, tap, 1, (unsigned)(long long)llround(ch->sum[t][1]));
  }
  if (bz_lm_dump(lm) == BZ_LM_UPDATE) {
    ch->update_pending = 1;
    ch->apply_index = end_index + APPLY_DELAY;
    ch->next_rate =
        (int32_t)(uint32_t)bz_lm_update(lm, BZ_LM_UPD_RATE) / 4294967296.0;
    ch->next_code_rate =
        (double)bz_lm_update(lm, BZ_LM_UPD_CODE_RATE) / 1099511627776.0;
  }
}

// Integration that ends at end_index goes to the loops. A data channel
// sends its E, P and L sums as data taps and no pilot, so the loops run
// Costas on it.
static void dump(receiver_t *rx, int channel, long long end_index) {
  channel_t *ch = &rx->chan[channel];
  void *lf = rx->loops;
  int length = ch->synced ? ch->length : 1;

  bz_lf_dump_field(lf, BZ_LM_DUMP_CHANNEL, (unsigned long long)channel);
  bz_lf_dump_field(lf, BZ_LM_DUMP_GENERATION, 1);
  bz_lf_dump_field(lf, BZ_LM_DUMP_DATA_END, (unsigned long long)ch->data);
  bz_lf_dump_field(lf, BZ_LM_DUMP_PILOT_END, (unsigned long long)!ch->data);
  bz_lf_dump_field(lf, BZ_LM_DUMP_DATA_LENGTH,
                   (unsigned long long)(ch->data ? length : 0));
  bz_lf_dump_field(lf, BZ_LM_DUMP_PILOT_LENGTH,
                   (unsigned long long)(ch->data ? 0 : length));
  bz_lf_dump_field(lf, BZ_LM_DUMP_DATA_WIPED,
                   (unsigned long long)(ch->data && ch->synced));
  bz_lf_dump_field(lf, BZ_LM_DUMP_PILOT_WIPED,
                   (unsigned long long)(!ch->data && ch->synced));
  bz_lf_dump_field(lf, BZ_LM_DUMP_COASTED, 0);
  bz_lf_dump_field(lf, BZ_LM_DUMP_END_INDEX, (unsigned long long)end_index);
  for (int t = 0; t < BZ_LM_NUM_TAPS; t++) {
    bz_lf_dump_sum(lf, t, 0, 0.0);
    bz_lf_dump_sum(lf, t, 1, 0.0);
  }
  if (ch->data) {
    for (int t = 1; t < 4; t++) {
      bz_lf_dump_sum(lf, BZ_LM_TAP_DATA_EARLY + t - 1, 0, ch->sum[t][0]);
      bz_lf_dump_sum(lf, BZ_LM_TAP_DATA_EARLY + t - 1, 1, ch->sum[t][1]);
    }
  } else {
    for (int t = 0; t < PILOT_TAPS; t++) {
      bz_lf_dump_sum(lf, BZ_LM_TAP_PILOT_VERY_EARLY + t, 0, ch->sum[t][0]);
      bz_lf_dump_sum(lf, BZ_LM_TAP_PILOT_VERY_EARLY + t, 1, ch->sum[t][1]);
    }
  }
  bz_lf_dump_power(lf, ch->narrow[0], ch->narrow[1], ch->wide);
  if (rx->fixed) {
    dump_fixed(rx, channel, end_index, length);
    clear_sums(ch);
    ch->dumps++;
    return;
  }
  clear_sums(ch);
  ch->dumps++;

  if (bz_lf_dump(lf) == BZ_LM_UPDATE) {
    ch->update_pending = 1;
    ch->apply_index = end_index + APPLY_DELAY;
    ch->next_rate =
        bz_lf_result(lf, channel, BZ_LF_RESULT_UPDATE, BZ_LM_UPD_RATE) /
        4294967296.0;
    ch->next_code_rate =
        bz_lf_result(lf, channel, BZ_LF_RESULT_UPDATE, BZ_LM_UPD_CODE_RATE) /
        1099511627776.0;
  }
}

static void keep_epoch(receiver_t *rx, int channel) {
  channel_t *ch = &rx->chan[channel];
  if (ch->num_epochs == ch->epoch_room) {
    ch->epoch_room = ch->epoch_room ? 2 * ch->epoch_room : 1024;
    ch->epochs =
        (epoch_t *)realloc(ch->epochs, (size_t)ch->epoch_room * sizeof(epoch_t));
  }
  ch->epochs[ch->num_epochs].code_phase = ch->chip + ch->fraction;
  ch->epochs[ch->num_epochs].cn0 =
      rx->fixed ? (double)(int16_t)bz_lm_status(rx->fixed, channel, BZ_LM_ST_CN0)
                : bz_lf_result(rx->loops, channel, BZ_LF_RESULT_STATUS,
                               BZ_LM_ST_CN0);
  ch->epochs[ch->num_epochs].valid = ch->started;
  ch->num_epochs++;
}

static void step_channel(receiver_t *rx, int channel, double i, double q) {
  channel_t *ch = &rx->chan[channel];
  double c, s;
  if (rx->carrier_table) {
    int k = (int)floor(ch->phase * 8.0) & 7;
    c = table_cos[k];
    s = table_sin[k];
  } else {
    c = cos(two_pi * ch->phase);
    s = sin(two_pi * ch->phase);
  }
  double wiped_i = i * c + q * s;
  double wiped_q = q * c - i * s;

  // Correlation
  if (ch->collecting) {
    for (int t = 0; t < PILOT_TAPS; t++) {
      int sub32 = (int)floor(ch->fraction * 32.0) + ch->offset[t];
      int m = ch->chip + (int)floor(sub32 / 32.0);
      int u = sub32 - 32 * (int)floor(sub32 / 32.0);
      if (m < 0) m += ch->code_length;
      if (m >= ch->code_length) m -= ch->code_length;
      double v = ch->code[m] * (((ch->subcarrier >> u) & 1u) ? -1.0 : 1.0);
      ch->sum[t][0] += v * wiped_i;
      ch->sum[t][1] += v * wiped_q;
    }
  }

  // Rates of an update apply to the advance of their own sample
  if (ch->update_pending && rx->index >= ch->apply_index) {
    ch->update_pending = 0;
    ch->rate = ch->next_rate;
    ch->code_rate = ch->next_code_rate;
  }

  ch->phase += ch->rate;
  ch->phase -= floor(ch->phase);
  ch->fraction += ch->code_rate;
  if (ch->fraction >= 1.0) {
    ch->fraction -= 1.0;
    ch->chip++;
  }
  if (ch->chip < ch->code_length) return;

  // Code epoch: the next sample starts a period
  ch->chip = 0;
  if (ch->collecting) {
    end_period(ch);
    ch->periods++;
    if (!ch->synced || ch->periods == ch->length) {
      dump(rx, channel, rx->index + 1);
      ch->periods = 0;
    }
  }
  ch->collecting = 1;
  if (ch->sync_pending && rx->index + 1 >= ch->sync_at) {
    ch->sync_pending = 0;
    ch->synced = 1;
    ch->periods = 0;
    clear_sums(ch);
  }
}

void bz_dp_sample(void *handle, int i, int q) {
  receiver_t *rx = (receiver_t *)handle;
  int epoch = rx->epoch_first >= 0 && rx->index >= rx->epoch_first &&
              (rx->index - rx->epoch_first) % rx->epoch_period == 0;

  for (int c = 0; c < rx->num_chans; c++) {
    channel_t *ch = &rx->chan[c];
    if (ch->start_pending && rx->index == ch->start_at) start_channel(rx, c);
    if (epoch) keep_epoch(rx, c);
    if (ch->started) step_channel(rx, c, (double)i, (double)q);
  }
  if (epoch) rx->epoch_count++;
  rx->index++;
}

int bz_dp_epoch(void *handle, int channel, int k, double *code_phase,
                double *cn0) {
  channel_t *ch = &((receiver_t *)handle)->chan[channel];
  if (k < 0 || k >= ch->num_epochs) return 0;
  *code_phase = ch->epochs[k].code_phase;
  *cn0 = ch->epochs[k].cn0;
  return ch->epochs[k].valid;
}

int bz_dp_dumps(void *handle, int channel) {
  return ((receiver_t *)handle)->chan[channel].dumps;
}

double bz_dp_acf(int shape, double offset) {
  double x = fabs(offset);
  if (x >= 1.0) return 0.0;
  if (shape == 0) return 1.0 - x;
  return x <= 0.5 ? 1.0 - 3.0 * x : x - 1.0;
}
