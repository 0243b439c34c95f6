// Transaction-level model of the sample input core side and the block buffer
#ifndef BZ_FRONT_MODEL_H
#define BZ_FRONT_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every function takes the handle returned by bz_fm_new and is callable
// from SystemVerilog as a DPI-C import (handle = chandle, uint64_t =
// longint unsigned, int = int, pointers = output arguments).

// Descriptor flags packed into one int by bz_fm_pop_desc and bz_fm_bb_pop_desc
#define BZ_FM_DESC_ERASED 0x01
#define BZ_FM_DESC_EPOCH 0x02
#define BZ_FM_DESC_SYNC 0x04
#define BZ_FM_DESC_TIME_LOST 0x08
#define BZ_FM_DESC_SLOT_VALID 0x10
#define BZ_FM_DESC_LOST 0x20

// Event bits, same order as bz_si_event_t from bit 0 upwards
#define BZ_FM_EV_SAMPLE_RESET 0x01
#define BZ_FM_EV_EPOCH_LOST 0x02
#define BZ_FM_EV_SYNC_UNARMED 0x04
#define BZ_FM_EV_SYNC_DONE 0x08
#define BZ_FM_EV_AGC_DONE 0x10
#define BZ_FM_EV_TIME_LOST 0x20
#define BZ_FM_EV_OVERFLOW 0x40

// Counter selectors for bz_fm_counter
#define BZ_FM_CNT_SAMPLE_COUNT 0
#define BZ_FM_CNT_OFFSET 1
#define BZ_FM_CNT_PREV_OFFSET 2
#define BZ_FM_CNT_SWITCH_INDEX 3
#define BZ_FM_CNT_DROPPED 4
#define BZ_FM_CNT_GAP_EVENTS 5
#define BZ_FM_CNT_BLANKED 6
#define BZ_FM_CNT_EPOCHS 7
#define BZ_FM_CNT_SYNC_ARMED 8
#define BZ_FM_CNT_TIME_LOST 9
#define BZ_FM_CNT_LOST_BLOCKS 10
#define BZ_FM_CNT_OCCUPANCY 11
// Histogram snapshot bins: BZ_FM_CNT_HIST_I + k and BZ_FM_CNT_HIST_Q + k
#define BZ_FM_CNT_HIST_I 16
#define BZ_FM_CNT_HIST_Q 32
// Number of events of one kind raised so far (selector = 48 + bit number)
#define BZ_FM_CNT_EVENTS 48

// Lifetime
void *bz_fm_new(int ring_blocks);
void bz_fm_free(void *handle);

// Core reset clears all core state. Settings and the mark decoder are kept.
void bz_fm_core_reset(void *handle);

// Settings, applied to the entries that follow
void bz_fm_set_cfg(void *handle, int dc_enable, int dc_shift, int blank_enable,
                   int blank_threshold, int blank_pre, int blank_hold,
                   uint64_t sync_value);

// Window change or cmd_i.agc_restart: restart the window with zero counts
void bz_fm_set_agc_window(void *handle, int window);

// Sync commands (disarm wins)
void bz_fm_sync_cmd(void *handle, int arm, int disarm);

// FIFO entries in read order. epoch_sync is the mark of the accepted sample
// after the gap's first start (-1 when that sample is not known yet, that is
// the start is the last sample of the gap).
void bz_fm_sample(void *handle, int i, int q, int start, int cont);
void bz_fm_gap(void *handle, int count, int saturated, int epoch, int epoch_pos,
               int epoch_sync, int first_cont);
// Same with the gap's epoch_lost flag (later starts among the dropped samples)
void bz_fm_gap_lost(void *handle, int count, int saturated, int epoch,
                    int epoch_pos, int epoch_sync, int first_cont,
                    int epoch_lost);

// The core side sees a sample-domain reset between two entries
void bz_fm_sample_reset(void *handle);

// Outputs of the sample input, oldest first. Each returns 1 if one was popped.
int bz_fm_pop_beat(void *handle, uint64_t *index, int *i, int *q, int *after_break);
int bz_fm_pop_desc(void *handle, uint64_t *block, int *count, int *flags,
                   int *epoch_offset);
int bz_fm_pop_event(void *handle, int *events);

// Status and counters (see selectors above)
uint64_t bz_fm_counter(void *handle, int which);

// Number of entries waiting in the blanker delay line
int bz_fm_blank_fill(void *handle);

// Block buffer slot rule. bz_fm_bb_beat is called for every beat that
// reaches the block buffer and bz_fm_bb_desc for every descriptor from the
// sample input, in the order they reach it. Releases are applied as they are
// issued. recent_release counts the releases close enough to a block start
// that the buffer may not have seen them yet. If the start then depends on
// them, the block is undecided until bz_fm_bb_settle. bz_fm_bb_beat returns
// the slot (0 to ring-1), -1 for a lost block, -2 for an undecided block and
// -3 when the beat gets no slot (not offset 0 and no slot held for its block).
int bz_fm_bb_beat(void *handle, uint64_t index, int recent_release);
void bz_fm_bb_desc(void *handle, uint64_t block, int count, int flags,
                   int epoch_offset);
// Settle an undecided block from what the buffer did (lost = 1 or 0)
void bz_fm_bb_settle(void *handle, int lost);
// Release the oldest held slot. Returns 0 if slot is not the oldest held.
int bz_fm_bb_release(void *handle, int slot);
int bz_fm_bb_pop_desc(void *handle, uint64_t *block, int *count, int *flags,
                      int *epoch_offset, int *slot);
// Oldest held slot, or -1 when none is held
int bz_fm_bb_oldest(void *handle);

// Epoch strobe to marks, one call per sample-clock edge in the sample
// domain. Returns 1 if the accepted sample of this edge is marked and fills
// start and cont for it. accepted = 0 only counts the strobe.
void bz_fm_mark_reset(void *handle);
int bz_fm_mark_edge(void *handle, int accepted, int strobe, int *start,
                    int *cont);

#ifdef __cplusplus
}
#endif

#endif
