// Bit-exact model of the tracking core at block granularity
#ifndef BZ_TRACK_MODEL_H
#define BZ_TRACK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every function takes the handle from bz_tm_new and can be imported into
// SystemVerilog as DPI-C (handle = chandle, uint64_t = longint unsigned,
// uint32_t = int unsigned, int = int, pointer = output argument).
//
// The bench calls bz_tm_block once per round, in round order, after staging
// the block's 64 samples with bz_tm_sample. Host accesses made between two
// rounds are given to the model between the two calls. Results of the round
// (partial sums, latches, new dumps, status) can be read after the call.

// Slot modes, as bz_slot_mode_e
#define BZ_TM_MODE_TRACK 1
#define BZ_TM_MODE_COAST 2

// Opcodes and results, as bz_cmd_op_e and bz_cmd_result_e
#define BZ_TM_CMD_START 1
#define BZ_TM_CMD_STOP 2
#define BZ_TM_CMD_SETTINGS 3
#define BZ_TM_CMD_RATES 4
#define BZ_TM_CMD_SYNC 5

// Channel register words, the word offsets of the channel's shadow block
enum {
  REG_CODE = 0x00,
  REG_RAM_BASE = 0x01,
  REG_DATA_LFSR_TAPS = 0x02,
  REG_DATA_LFSR_INIT = 0x03,
  REG_PILOT_LFSR_TAPS = 0x04,
  REG_PILOT_LFSR_INIT = 0x05,
  REG_LFSR_STAGES = 0x06,
  REG_DATA_SUBCARRIER = 0x07,
  REG_PILOT_SUBCARRIER = 0x08,
  REG_SPACING = 0x09,
  REG_CARRIER_RATE = 0x0A,
  REG_CODE_RATE_LO = 0x0B,
  REG_CODE_RATE_HI = 0x0C,
  REG_CARRIER_PHASE = 0x0D,
  REG_CODE_CHIP = 0x0E,
  REG_CODE_FRACTION = 0x0F,
  REG_INTEGRATION = 0x10,
  REG_SYNC = 0x11,
  REG_TARGET_BLOCK = 0x12,
  REG_COMMAND = 0x13,
  REG_STATUS = 0x14,
  REG_DATA_LFSR_STATE = 0x15,
  REG_PILOT_LFSR_STATE = 0x16,
  REG_LAST = REG_PILOT_LFSR_STATE
};

#define BZ_TM_RESULT_NONE 0
#define BZ_TM_RESULT_APPLIED 1
#define BZ_TM_RESULT_LATE 2
#define BZ_TM_RESULT_BUSY 3
#define BZ_TM_RESULT_INACTIVE 4
#define BZ_TM_RESULT_TIME_LOST 5
#define BZ_TM_RESULT_START_LOST 6

// Taps, as bz_tap_e
#define BZ_TM_TAP_DATA_EARLY 0
#define BZ_TM_TAP_DATA_PROMPT 1
#define BZ_TM_TAP_DATA_LATE 2
#define BZ_TM_TAP_PILOT_VERY_EARLY 3
#define BZ_TM_TAP_PILOT_EARLY 4
#define BZ_TM_TAP_PILOT_PROMPT 5
#define BZ_TM_TAP_PILOT_LATE 6
#define BZ_TM_TAP_PILOT_VERY_LATE 7
#define BZ_TM_TAP_NOISE 8
#define BZ_TM_NUM_TAPS 9

// NCO fields, as bz_nco_t (bz_tm_nco and bz_tm_latch)
#define BZ_TM_NCO_PHASE 0
#define BZ_TM_NCO_RATE 1
#define BZ_TM_NCO_CYCLES 2
#define BZ_TM_NCO_CHIP 3
#define BZ_TM_NCO_FRACTION 4
#define BZ_TM_NCO_CODE_RATE 5
#define BZ_TM_NCO_PERIOD 6

// Partial-sum record fields (bz_tm_psum)
#define BZ_TM_PSUM_ACTIVE 0
#define BZ_TM_PSUM_GENERATION 1
#define BZ_TM_PSUM_START 2
#define BZ_TM_PSUM_STOP 3
#define BZ_TM_PSUM_COASTED 4
#define BZ_TM_PSUM_SETTINGS 5
#define BZ_TM_PSUM_SYNC 6
#define BZ_TM_PSUM_CODE_EPOCH 7
#define BZ_TM_PSUM_CODE_EPOCH_OFFSET 8
#define BZ_TM_PSUM_PERIOD 9
#define BZ_TM_PSUM_BLOCK 10

// Dump record fields (bz_tm_dump), as bz_dump_t
#define BZ_TM_DUMP_CHANNEL 0
#define BZ_TM_DUMP_GENERATION 1
#define BZ_TM_DUMP_SETTINGS_GENERATION 2
#define BZ_TM_DUMP_DATA_END 3
#define BZ_TM_DUMP_PILOT_END 4
#define BZ_TM_DUMP_DATA_LENGTH 5
#define BZ_TM_DUMP_PILOT_LENGTH 6
#define BZ_TM_DUMP_DATA_WIPED 7
#define BZ_TM_DUMP_PILOT_WIPED 8
#define BZ_TM_DUMP_COASTED 9
#define BZ_TM_DUMP_END_COASTED 10
#define BZ_TM_DUMP_END_INDEX 11
#define BZ_TM_DUMP_PERIOD 12
// Block whose round made the dump (not a bz_dump_t field)
#define BZ_TM_DUMP_BLOCK 13
// Period powers of the prompt: nI and nQ (23-bit signed, two's complement in
// 64 bits) and wb (40 bits) of each component, 0 for one that did not end
#define BZ_TM_DUMP_DATA_NI 14
#define BZ_TM_DUMP_DATA_NQ 15
#define BZ_TM_DUMP_DATA_WB 16
#define BZ_TM_DUMP_PILOT_NI 17
#define BZ_TM_DUMP_PILOT_NQ 18
#define BZ_TM_DUMP_PILOT_WB 19

// Event counters (bz_tm_events)
#define BZ_TM_EV_CMD_REJECTED 0
#define BZ_TM_EV_CHANNEL_STOPPED 1
#define BZ_TM_EV_LATE_UPDATE 2
// Synchronizer commands dropped because their block had passed, and those
// applied to a record
#define BZ_TM_EV_SYNC_LATE 3
#define BZ_TM_EV_SYNC_APPLIED 4

// Options for readings the specification leaves open (bz_tm_set_option)
// START_EPOCH: 1 makes a START whose first sample is at chip 0 with a zero
// fraction begin integrating at that sample. Default 0: that period is
// discarded like any other partial period.
#define BZ_TM_OPT_START_EPOCH 0

// Lifetime. Sizes as in bz_cfg_t (4, 12, 8192 for BZ_CFG_DEFAULT).
void *bz_tm_new(int num_slices, int chans_per_slice, int code_ram_chips);
void bz_tm_free(void *handle);
void bz_tm_set_option(void *handle, int option, int value);

// Core reset: every channel inactive, generation 0, registers, code RAM,
// patterns and queues cleared
void bz_tm_reset(void *handle);

// Host writes into the channel window (word = offset / 4 in the channel's
// 128-byte block, COMMAND included), the pattern window (word 0 to 7) and
// the code RAM window (word 0 to code_ram_chips / 32 - 1). strobe is pstrb.
// Each returns 1 where the access ends with PSLVERR (nothing changes), else 0.
int bz_tm_write_reg(void *handle, int channel, int word, uint32_t value,
                    int strobe);
int bz_tm_write_pattern(void *handle, int channel, int word, uint32_t value,
                        int strobe);
int bz_tm_write_code(void *handle, int channel, int word, uint32_t value,
                     int strobe);

// Channel window read: the value and the PSLVERR flag
uint32_t bz_tm_read_reg(void *handle, int channel, int word, int *error);

// Stage sample offset (0 to 63) of the next block
void bz_tm_sample(void *handle, int offset, int i, int q);

// Run one round. epoch and epoch_offset are the block's epoch strobe,
// time_lost is the descriptor flag and run_index the block's place in the
// descriptor's run (0 for its first block). Returns the number of dumps it
// made.
int bz_tm_block(void *handle, uint64_t block, int mode, int epoch,
                int epoch_offset, int time_lost, int run_index);

// Rate update from the loop processor, applied from sample apply_index if
// generation still matches. An update whose block has already had its round
// is dropped and counted as late, and one that meets a RATES command in its
// block is dropped.
void bz_tm_rate_update(void *handle, int channel, int generation,
                       uint64_t apply_index, uint32_t rate,
                       uint64_t code_rate);

// Synchronizer command into the inject stage, to apply to the record of
// block `target`. A newer command replaces the one waiting, and a record
// with a host START, STOP or SYNC drops it whatever its target. A sync acts as
// a SYNC command with the given indices and polarities; an unsync ends the
// secondary wipe-off from the first period that begins at or after the
// block's first sample, and ends the integration in progress there. Neither
// sets the sync flag of the slice's record (bz_tm_psum).
void bz_tm_sync_cmd(void *handle, int channel, int generation, uint32_t target,
                    int unsync, int pilot_index, int pilot_polarity,
                    int data_index, int data_polarity);

// Partial-sum record of the last round. set 0 is the current period
// (before the code epoch), set 1 the next period. iq 0 is I, 1 is Q.
uint64_t bz_tm_psum(void *handle, int channel, int field);
int bz_tm_psum_sum(void *handle, int channel, int set, int tap, int iq);

// Latch of the last round: 1 when the channel captured its state
int bz_tm_latch_valid(void *handle, int channel);
uint64_t bz_tm_latch(void *handle, int channel, int field);

// NCO state the next block's first sample will use
uint64_t bz_tm_nco(void *handle, int channel, int field);

// STATUS register value and event counts since reset
uint32_t bz_tm_status(void *handle, int channel);
uint32_t bz_tm_events(void *handle, int which);

// Dumps. The queue holds every dump in the order the integration unit
// makes them (round order, then slot, then slice). bz_tm_dump_next pops the
// oldest dump of one channel (channel >= 0) or of any channel (channel < 0)
// into the read buffer and returns 1, or returns 0 when there is none.
int bz_tm_dump_count(void *handle, int channel);
int bz_tm_dump_next(void *handle, int channel);
uint64_t bz_tm_dump(void *handle, int field);
uint32_t bz_tm_dump_sum(void *handle, int tap, int iq);

// DATA_LFSR_STATE (or PILOT_LFSR_STATE) for a START at code_chip: the
// states of registers A and B (B in [31:16]) that produce chip
// (code_chip - 2) mod code_length. taps and init are register words and
// stages the component's 8-bit LFSR_STAGES field.
uint32_t bz_tm_lfsr_state(uint32_t taps, uint32_t init, uint32_t stages,
                          int code_chip, int code_length);

#ifdef __cplusplus
}
#endif

#endif
