// Reference model of the sample input core side and the block buffer
#include "bz_front_model.h"

#include <stdlib.h>
#include <string.h>

#define BLOCK_SAMPLES 64
#define BLANK_DEPTH 8
#define OUT_DEPTH 4096
#define HIST_BINS 9
#define EVENT_KINDS 7
#define DESC_WAIT 4

enum { ENTRY_SAMPLE, ENTRY_GAP };

typedef struct {
  int kind;
  int i, q;
  int start, cont;
  int flagged;
  int count, saturated, epoch, epoch_pos, epoch_sync, first_cont, epoch_lost;
  int reset_before;
} entry_t;

typedef struct {
  uint64_t block;
  int count;
  int flags;
  int epoch_offset;
  int slot;
  int waiting;
} desc_t;

typedef struct {
  uint64_t index;
  int i, q;
  int after_break;
} beat_t;

// Simple ring queues, sized far above anything a bench leaves unread
typedef struct {
  beat_t data[OUT_DEPTH];
  int head, size;
} beat_queue_t;

typedef struct {
  desc_t data[OUT_DEPTH];
  int head, size;
} desc_queue_t;

typedef struct {
  int data[OUT_DEPTH];
  int head, size;
} int_queue_t;

typedef struct {
  // settings
  int dc_enable, dc_shift;
  int blank_enable, blank_threshold, blank_pre, blank_hold;
  uint64_t sync_value;
  int agc_window;

  // AGC
  uint32_t live[2][HIST_BINS];
  uint32_t snap[2][HIST_BINS];
  int agc_count;

  // DC removal
  int64_t dc_estimate[2];

  // blanker
  entry_t line[BLANK_DEPTH];
  int line_fill;
  int hold;
  int reset_pending;

  // counter and time base
  uint64_t counter;
  uint64_t offset, prev_offset, switch_index;
  int sync_armed;
  int time_lost;
  uint32_t dropped, gap_events, blanked, epochs;

  // epoch waiting for the next entry to tell whether it is a sync epoch
  int epoch_waiting;
  uint64_t epoch_index;

  // descriptors being built: the current block and the ones waiting
  desc_t open[DESC_WAIT];
  int open_count;
  int cur_valid;
  desc_t cur;
  // time_lost carried to the block that holds the next sample
  int next_erased, next_time_lost;

  // a core reset, a sample-domain reset or a gap flags the next beat
  int break_pending;
  beat_queue_t beats;
  desc_queue_t descs;
  int_queue_t events;
  uint64_t event_count[EVENT_KINDS];
  // events of one entry leaving the blanker make one pulse per kind
  int leaving;
  int leave_events;

  // block buffer
  int ring;
  int bb_head, bb_held;
  uint32_t lost_blocks;
  int bb_have;
  uint64_t bb_block;
  int bb_state;  // slot, -1 lost, -2 undecided
  desc_queue_t bb_descs;

  // marks
  int mark_pending;
  int mark_prev;
} model_t;

static void push_beat(model_t *m, uint64_t index, int i, int q, int after_break) {
  if (m->beats.size == OUT_DEPTH) return;
  beat_t *b = &m->beats.data[(m->beats.head + m->beats.size) % OUT_DEPTH];
  b->index = index;
  b->i = i;
  b->q = q;
  b->after_break = after_break;
  m->beats.size++;
}

static void push_desc(desc_queue_t *queue, const desc_t *d) {
  if (queue->size == OUT_DEPTH) return;
  queue->data[(queue->head + queue->size) % OUT_DEPTH] = *d;
  queue->size++;
}

static void raise_events(model_t *m, int events) {
  if (m->leaving) {
    m->leave_events |= events;
    return;
  }
  for (int bit = 0; bit < EVENT_KINDS; bit++)
    if (events & (1 << bit)) m->event_count[bit]++;
  if (m->events.size == OUT_DEPTH) return;
  m->events.data[(m->events.head + m->events.size) % OUT_DEPTH] = events;
  m->events.size++;
}

static uint32_t sat_add(uint32_t a, uint32_t b) {
  uint64_t sum = (uint64_t)a + b;
  return sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)sum;
}

static int clamp4(int64_t v) {
  if (v < -8) return -8;
  if (v > 7) return 7;
  return (int)v;
}

static int sign_extend4(int v) {
  v &= 0xF;
  return v >= 8 ? v - 16 : v;
}

static int magnitude(int v) { return v < 0 ? -v : v; }

// Arithmetic shift right, rounding down for negative values too
static int64_t shift_floor(int64_t v, int s) {
  if (v >= 0) return v >> s;
  return -((-v + ((int64_t)1 << s) - 1) >> s);
}

void *bz_fm_new(int ring_blocks) {
  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  m->ring = ring_blocks;
  m->break_pending = 1;
  return m;
}

void bz_fm_free(void *handle) { free(handle); }

void bz_fm_core_reset(void *handle) {
  model_t *m = (model_t *)handle;

  // settings live in the host, so they survive
  int keep[7] = {m->dc_enable,       m->dc_shift,   m->blank_enable,
                 m->blank_threshold, m->blank_pre,  m->blank_hold,
                 m->agc_window};
  uint64_t keep_sync = m->sync_value;
  int ring = m->ring;
  int mark_pending = m->mark_pending, mark_prev = m->mark_prev;

  memset(m, 0, sizeof(model_t));
  m->dc_enable = keep[0];
  m->dc_shift = keep[1];
  m->blank_enable = keep[2];
  m->blank_threshold = keep[3];
  m->blank_pre = keep[4];
  m->blank_hold = keep[5];
  m->agc_window = keep[6];
  m->sync_value = keep_sync;
  m->ring = ring;
  m->mark_pending = mark_pending;
  m->mark_prev = mark_prev;
  m->break_pending = 1;
}

void bz_fm_set_cfg(void *handle, int dc_enable, int dc_shift, int blank_enable,
                   int blank_threshold, int blank_pre, int blank_hold,
                   uint64_t sync_value) {
  model_t *m = (model_t *)handle;
  m->dc_enable = dc_enable & 1;
  m->dc_shift = dc_shift & 0xF;
  m->blank_enable = blank_enable & 1;
  m->blank_threshold = blank_threshold & 0xF;
  m->blank_pre = blank_pre & 0x7;
  m->blank_hold = blank_hold & 0xFF;
  m->sync_value = sync_value;
  if (!m->dc_enable) m->dc_estimate[0] = m->dc_estimate[1] = 0;
  if (!m->blank_enable) m->hold = 0;
}

void bz_fm_set_agc_window(void *handle, int window) {
  model_t *m = (model_t *)handle;
  m->agc_window = window & 0xFFFFFF;
  memset(m->live, 0, sizeof(m->live));
  m->agc_count = 0;
}

void bz_fm_sync_cmd(void *handle, int arm, int disarm) {
  model_t *m = (model_t *)handle;
  if (disarm)
    m->sync_armed = 0;
  else if (arm)
    m->sync_armed = 1;
}

// Descriptor bookkeeping

static void flush_open(model_t *m) {
  while (m->open_count > 0 && !m->open[0].waiting) {
    push_desc(&m->descs, &m->open[0]);
    memmove(&m->open[0], &m->open[1], sizeof(desc_t) * (m->open_count - 1));
    m->open_count--;
  }
}

static void close_desc(model_t *m, const desc_t *d) {
  if (m->open_count < DESC_WAIT) m->open[m->open_count++] = *d;
  flush_open(m);
}

static void start_cur(model_t *m, uint64_t block) {
  memset(&m->cur, 0, sizeof(desc_t));
  m->cur.block = block;
  m->cur.count = 1;
  if (m->next_erased) m->cur.flags |= BZ_FM_DESC_ERASED;
  if (m->next_time_lost) m->cur.flags |= BZ_FM_DESC_TIME_LOST;
  m->next_erased = 0;
  m->next_time_lost = 0;
  m->cur_valid = 1;
}

static desc_t *desc_of_epoch(model_t *m, uint64_t e) {
  uint64_t block = e / BLOCK_SAMPLES;
  for (int k = m->open_count - 1; k >= 0; k--) {
    desc_t *d = &m->open[k];
    if (block >= d->block && block < d->block + d->count) return d;
  }
  if (m->cur_valid && m->cur.block == block) return &m->cur;
  return 0;
}

// Decide sync for the waiting epoch once the next entry is known
static void resolve_epoch(model_t *m, int sync) {
  if (!m->epoch_waiting) return;
  m->epoch_waiting = 0;
  desc_t *d = desc_of_epoch(m, m->epoch_index);
  int applied = 0;
  if (sync) {
    if (m->sync_armed) {
      m->prev_offset = m->offset;
      m->offset = m->sync_value - m->epoch_index;
      m->switch_index = m->epoch_index;
      m->sync_armed = 0;
      m->time_lost = 0;
      applied = 1;
      raise_events(m, BZ_FM_EV_SYNC_DONE);
    } else {
      raise_events(m, BZ_FM_EV_SYNC_UNARMED);
    }
  }
  if (d && d->waiting) {
    d->waiting = 0;
    if (applied) d->flags |= BZ_FM_DESC_SYNC;
  }
  flush_open(m);
}

// Epoch start at index e; sync = 0/1 known, -1 decided by the next entry.
// A start that finds its descriptor already holding one is dropped whole,
// so it neither applies a time sync nor raises SYNC_UNARMED. EPOCHS counts
// starts as they leave the blanker, like the sample counter.
static void epoch_start(model_t *m, uint64_t e, int sync) {
  desc_t *d = desc_of_epoch(m, e);
  m->epochs = sat_add(m->epochs, 1);
  if (!d) return;
  if (d->flags & BZ_FM_DESC_EPOCH) {
    raise_events(m, BZ_FM_EV_EPOCH_LOST);
    return;
  }
  d->flags |= BZ_FM_DESC_EPOCH;
  d->epoch_offset = (int)(e - d->block * BLOCK_SAMPLES);
  d->waiting = 1;
  m->epoch_waiting = 1;
  m->epoch_index = e;
  if (sync >= 0) resolve_epoch(m, sync);
}

// Entry leaving the blanker

static void leave_sample(model_t *m, const entry_t *entry) {
  if (entry->reset_before) {
    m->next_erased = 1;
    m->next_time_lost = 1;
    if (m->cur_valid) {
      m->cur.flags |= BZ_FM_DESC_ERASED | BZ_FM_DESC_TIME_LOST;
      m->next_erased = 0;
      m->next_time_lost = 0;
    }
  }

  resolve_epoch(m, entry->cont);

  uint64_t x = m->counter;
  int i = entry->i, q = entry->q;
  if (entry->flagged) {
    i = 0;
    q = 0;
    m->blanked = sat_add(m->blanked, 1);
  }
  push_beat(m, x, i, q, m->break_pending || entry->reset_before);
  m->break_pending = 0;
  m->counter++;

  if (!m->cur_valid) start_cur(m, x / BLOCK_SAMPLES);
  if (entry->start) epoch_start(m, x, -1);
  if (x % BLOCK_SAMPLES == BLOCK_SAMPLES - 1) {
    m->cur_valid = 0;
    close_desc(m, &m->cur);
  }
}

static void leave_gap(model_t *m, const entry_t *entry) {
  resolve_epoch(m, entry->first_cont);
  m->break_pending = 1;

  uint64_t n = m->counter;
  uint64_t c = (uint64_t)entry->count;
  uint64_t first = n / BLOCK_SAMPLES;
  uint64_t end = n + c;
  int lost_time = entry->saturated ? BZ_FM_DESC_TIME_LOST : 0;

  if (!m->cur_valid) start_cur(m, first);
  m->cur.flags |= BZ_FM_DESC_ERASED | lost_time;
  if (entry->reset_before) m->cur.flags |= BZ_FM_DESC_TIME_LOST;

  // blocks that end inside the gap go out as one run
  if (end / BLOCK_SAMPLES > first) {
    m->cur.count = (int)(end / BLOCK_SAMPLES - first);
    if (m->open_count < DESC_WAIT) m->open[m->open_count++] = m->cur;
    m->cur_valid = 0;
    if (end % BLOCK_SAMPLES != 0) {
      m->next_erased = 1;
      m->next_time_lost = lost_time ? 1 : 0;
      start_cur(m, end / BLOCK_SAMPLES);
    }
  }
  m->counter = end;

  if (entry->epoch) epoch_start(m, n + (uint64_t)entry->epoch_pos, entry->epoch_sync);

  // the starts dropped with the gap after its first one count once
  if (entry->epoch_lost) {
    m->epochs = sat_add(m->epochs, 1);
    raise_events(m, BZ_FM_EV_EPOCH_LOST);
  }
  flush_open(m);
}

static void leave(model_t *m, const entry_t *entry) {
  m->leaving = 1;
  m->leave_events = 0;
  if (entry->kind == ENTRY_SAMPLE)
    leave_sample(m, entry);
  else
    leave_gap(m, entry);
  m->leaving = 0;
  if (m->leave_events) raise_events(m, m->leave_events);
}

// Entry arriving at the blanker

static void enter(model_t *m, entry_t *entry) {
  entry->reset_before = m->reset_pending;
  m->reset_pending = 0;

  if (m->line_fill == BLANK_DEPTH) {
    entry_t out = m->line[0];
    memmove(&m->line[0], &m->line[1], sizeof(entry_t) * (BLANK_DEPTH - 1));
    m->line_fill--;
    leave(m, &out);
  }

  if (entry->kind == ENTRY_GAP) {
    m->hold = 0;
  } else if (m->blank_enable) {
    int level = magnitude(entry->i) > magnitude(entry->q) ? magnitude(entry->i) : magnitude(entry->q);
    if (level >= m->blank_threshold) {
      entry->flagged = 1;
      for (int k = 0; k < m->blank_pre && k < m->line_fill; k++) {
        entry_t *before = &m->line[m->line_fill - 1 - k];
        if (before->kind == ENTRY_SAMPLE) before->flagged = 1;
      }
      m->hold = m->blank_hold;
    } else if (m->hold > 0) {
      entry->flagged = 1;
      m->hold--;
    }
  } else {
    m->hold = 0;
  }

  m->line[m->line_fill++] = *entry;
}

void bz_fm_sample(void *handle, int i, int q, int start, int cont) {
  model_t *m = (model_t *)handle;
  int x[2] = {sign_extend4(i), sign_extend4(q)};
  int y[2];

  // histogram of the raw sample
  if (m->agc_window != 0) {
    for (int k = 0; k < 2; k++) m->live[k][magnitude(x[k])]++;
    m->agc_count++;
    if (m->agc_count == m->agc_window) {
      memcpy(m->snap, m->live, sizeof(m->snap));
      memset(m->live, 0, sizeof(m->live));
      m->agc_count = 0;
      raise_events(m, BZ_FM_EV_AGC_DONE);
    }
  }

  // DC removal
  for (int k = 0; k < 2; k++) {
    if (!m->dc_enable) {
      y[k] = x[k];
      m->dc_estimate[k] = 0;
      continue;
    }
    int64_t e = (int64_t)x[k] * 65536 - m->dc_estimate[k];
    m->dc_estimate[k] += shift_floor(e, m->dc_shift);
    y[k] = clamp4(shift_floor(e + 32768, 16));
  }

  entry_t entry;
  memset(&entry, 0, sizeof(entry));
  entry.kind = ENTRY_SAMPLE;
  entry.i = y[0];
  entry.q = y[1];
  entry.start = start & 1;
  entry.cont = cont & 1;
  enter(m, &entry);
}

void bz_fm_gap(void *handle, int count, int saturated, int epoch, int epoch_pos,
               int epoch_sync, int first_cont) {
  bz_fm_gap_lost(handle, count, saturated, epoch, epoch_pos, epoch_sync,
                 first_cont, 0);
}

void bz_fm_gap_lost(void *handle, int count, int saturated, int epoch,
                    int epoch_pos, int epoch_sync, int first_cont,
                    int epoch_lost) {
  model_t *m = (model_t *)handle;

  m->dropped = sat_add(m->dropped, (uint32_t)count);
  m->gap_events = sat_add(m->gap_events, 1);
  int events = BZ_FM_EV_OVERFLOW;
  if (saturated) {
    m->time_lost = 1;
    events |= BZ_FM_EV_TIME_LOST;
  }
  raise_events(m, events);
  entry_t entry;
  memset(&entry, 0, sizeof(entry));
  entry.kind = ENTRY_GAP;
  entry.count = count;
  entry.saturated = saturated & 1;
  entry.epoch = epoch & 1;
  entry.epoch_pos = epoch_pos;
  entry.epoch_sync = epoch_sync;
  entry.first_cont = first_cont & 1;
  entry.epoch_lost = epoch_lost & 1;
  enter(m, &entry);
}

void bz_fm_sample_reset(void *handle) {
  model_t *m = (model_t *)handle;
  m->reset_pending = 1;
  m->time_lost = 1;
  raise_events(m, BZ_FM_EV_TIME_LOST | BZ_FM_EV_SAMPLE_RESET);
}

int bz_fm_pop_beat(void *handle, uint64_t *index, int *i, int *q, int *after_break) {
  model_t *m = (model_t *)handle;
  if (m->beats.size == 0) return 0;
  beat_t *b = &m->beats.data[m->beats.head];
  *index = b->index;
  *i = b->i;
  *q = b->q;
  *after_break = b->after_break;
  m->beats.head = (m->beats.head + 1) % OUT_DEPTH;
  m->beats.size--;
  return 1;
}

static int pop_desc(desc_queue_t *queue, desc_t *d) {
  if (queue->size == 0) return 0;
  *d = queue->data[queue->head];
  queue->head = (queue->head + 1) % OUT_DEPTH;
  queue->size--;
  return 1;
}

int bz_fm_pop_desc(void *handle, uint64_t *block, int *count, int *flags,
                   int *epoch_offset) {
  model_t *m = (model_t *)handle;
  desc_t d;
  if (!pop_desc(&m->descs, &d)) return 0;
  *block = d.block;
  *count = d.count;
  *flags = d.flags;
  *epoch_offset = d.epoch_offset;
  return 1;
}

int bz_fm_pop_event(void *handle, int *events) {
  model_t *m = (model_t *)handle;
  if (m->events.size == 0) return 0;
  *events = m->events.data[m->events.head];
  m->events.head = (m->events.head + 1) % OUT_DEPTH;
  m->events.size--;
  return 1;
}

uint64_t bz_fm_counter(void *handle, int which) {
  model_t *m = (model_t *)handle;
  if (which >= BZ_FM_CNT_HIST_I && which < BZ_FM_CNT_HIST_I + HIST_BINS)
    return m->snap[0][which - BZ_FM_CNT_HIST_I];
  if (which >= BZ_FM_CNT_HIST_Q && which < BZ_FM_CNT_HIST_Q + HIST_BINS)
    return m->snap[1][which - BZ_FM_CNT_HIST_Q];
  if (which >= BZ_FM_CNT_EVENTS && which < BZ_FM_CNT_EVENTS + EVENT_KINDS)
    return m->event_count[which - BZ_FM_CNT_EVENTS];
  switch (which) {
    case BZ_FM_CNT_SAMPLE_COUNT: return m->counter;
    case BZ_FM_CNT_OFFSET: return m->offset;
    case BZ_FM_CNT_PREV_OFFSET: return m->prev_offset;
    case BZ_FM_CNT_SWITCH_INDEX: return m->switch_index;
    case BZ_FM_CNT_DROPPED: return m->dropped;
    case BZ_FM_CNT_GAP_EVENTS: return m->gap_events;
    case BZ_FM_CNT_BLANKED: return m->blanked;
    case BZ_FM_CNT_EPOCHS: return m->epochs;
    case BZ_FM_CNT_SYNC_ARMED: return (uint64_t)m->sync_armed;
    case BZ_FM_CNT_TIME_LOST: return (uint64_t)m->time_lost;
    case BZ_FM_CNT_LOST_BLOCKS: return m->lost_blocks;
    case BZ_FM_CNT_OCCUPANCY: return (uint64_t)m->bb_held;
    default: return 0;
  }
}

int bz_fm_blank_fill(void *handle) {
  model_t *m = (model_t *)handle;
  return m->line_fill;
}

// Block buffer

int bz_fm_bb_beat(void *handle, uint64_t index, int recent_release) {
  model_t *m = (model_t *)handle;
  uint64_t block = index / BLOCK_SAMPLES;

  if (index % BLOCK_SAMPLES != 0) {
    if (m->bb_have && m->bb_block == block) return m->bb_state;
    return -3;
  }

  m->bb_have = 1;
  m->bb_block = block;
  if (m->bb_held + recent_release < m->ring) {
    m->bb_state = (m->bb_head + m->bb_held) % m->ring;
    m->bb_held++;
  } else if (m->bb_held >= m->ring) {
    m->bb_state = -1;
    m->lost_blocks = sat_add(m->lost_blocks, 1);
  } else {
    m->bb_state = -2;
  }
  return m->bb_state;
}

void bz_fm_bb_settle(void *handle, int lost) {
  model_t *m = (model_t *)handle;
  if (!m->bb_have || m->bb_state != -2) return;
  if (lost) {
    m->bb_state = -1;
    m->lost_blocks = sat_add(m->lost_blocks, 1);
  } else {
    m->bb_state = (m->bb_head + m->bb_held) % m->ring;
    m->bb_held++;
  }
}

void bz_fm_bb_desc(void *handle, uint64_t block, int count, int flags,
                   int epoch_offset) {
  model_t *m = (model_t *)handle;
  desc_t d;
  memset(&d, 0, sizeof(d));
  d.block = block;
  d.count = count;
  d.flags = flags & ~(BZ_FM_DESC_SLOT_VALID | BZ_FM_DESC_LOST);
  d.epoch_offset = epoch_offset;

  int mine = m->bb_have && m->bb_block == block;
  if (mine && m->bb_state == -1) d.flags |= BZ_FM_DESC_LOST;
  if (mine && m->bb_state >= 0) {
    if (flags & BZ_FM_DESC_ERASED) {
      // the erased block is the newest held one
      m->bb_held--;
    } else {
      d.flags |= BZ_FM_DESC_SLOT_VALID;
      d.slot = m->bb_state;
    }
  }
  if (mine) m->bb_have = 0;
  push_desc(&m->bb_descs, &d);
}

int bz_fm_bb_release(void *handle, int slot) {
  model_t *m = (model_t *)handle;
  if (m->bb_held == 0 || slot != m->bb_head) return 0;
  m->bb_head = (m->bb_head + 1) % m->ring;
  m->bb_held--;
  return 1;
}

int bz_fm_bb_pop_desc(void *handle, uint64_t *block, int *count, int *flags,
                      int *epoch_offset, int *slot) {
  model_t *m = (model_t *)handle;
  desc_t d;
  if (!pop_desc(&m->bb_descs, &d)) return 0;
  *block = d.block;
  *count = d.count;
  *flags = d.flags;
  *epoch_offset = d.epoch_offset;
  *slot = d.slot;
  return 1;
}

int bz_fm_bb_oldest(void *handle) {
  model_t *m = (model_t *)handle;
  return m->bb_held == 0 ? -1 : m->bb_head;
}

// Marks

void bz_fm_mark_reset(void *handle) {
  model_t *m = (model_t *)handle;
  m->mark_pending = 0;
  m->mark_prev = 0;
}

int bz_fm_mark_edge(void *handle, int accepted, int strobe, int *start,
                    int *cont) {
  model_t *m = (model_t *)handle;
  int waiting = m->mark_pending + (strobe ? 1 : 0);
  int marked = 0;
  *start = 0;
  *cont = 0;

  if (accepted) {
    if (waiting > 0) {
      marked = 1;
      waiting--;
    }
    *start = marked && !m->mark_prev;
    *cont = marked && m->mark_prev;
    m->mark_prev = marked;
  }
  m->mark_pending = waiting > 2 ? 2 : waiting;
  return marked;
}
