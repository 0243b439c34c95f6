// Bit-exact model of the secondary-code and bit synchronizer
#ifndef BZ_SYNC_MODEL_H
#define BZ_SYNC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every function takes the handle from bz_sm_new and can be imported into
// SystemVerilog as DPI-C. The bench gives the model the slot jobs that
// carry start, stop or settings, the pattern writes the integration unit
// takes, the host accesses and every dump record, each in the order the
// design sees them. A dump returns what it caused, to be read with
// bz_sm_cmd and bz_sm_symbol before the next dump.

// States, as SYNC_STATUS.STATE
#define BZ_SM_IDLE 0
#define BZ_SM_SEARCH 1
#define BZ_SM_CONFIRM 2
#define BZ_SM_ALIGN 3
#define BZ_SM_PENDING 4
#define BZ_SM_SYNCED 5
#define BZ_SM_LOSING 6

// Modes, as SYNC_CTRL.MODE
#define BZ_SM_MODE_OFF 0
#define BZ_SM_MODE_PILOT 1
#define BZ_SM_MODE_BIT 2

// Dump fields (bz_sm_dump_field), numbered as the track model's
#define BZ_SM_DUMP_CHANNEL 0
#define BZ_SM_DUMP_GENERATION 1
#define BZ_SM_DUMP_DATA_END 3
#define BZ_SM_DUMP_PILOT_END 4
#define BZ_SM_DUMP_DATA_LENGTH 5
#define BZ_SM_DUMP_PILOT_LENGTH 6
#define BZ_SM_DUMP_DATA_WIPED 7
#define BZ_SM_DUMP_PILOT_WIPED 8
#define BZ_SM_DUMP_COASTED 9
#define BZ_SM_DUMP_END_INDEX 11
#define BZ_SM_DUMP_PERIOD 12
#define BZ_SM_DUMP_FIELDS 13

// What a dump caused (bits of the bz_sm_dump result)
#define BZ_SM_OUT_CMD 1
#define BZ_SM_OUT_SYMBOL 2
#define BZ_SM_OUT_LOST 4

// Command fields (bz_sm_cmd), as bz_sync_cmd_t
#define BZ_SM_CMD_CHANNEL 0
#define BZ_SM_CMD_GENERATION 1
#define BZ_SM_CMD_TARGET 2
#define BZ_SM_CMD_UNSYNC 3
#define BZ_SM_CMD_PILOT_INDEX 4
#define BZ_SM_CMD_PILOT_POLARITY 5
#define BZ_SM_CMD_DATA_INDEX 6
#define BZ_SM_CMD_DATA_POLARITY 7

// Symbol fields (bz_sm_symbol), as bz_symbol_t
#define BZ_SM_SYM_CHANNEL 0
#define BZ_SM_SYM_GENERATION 1
#define BZ_SM_SYM_POLARITY 2
#define BZ_SM_SYM_COASTED 3
#define BZ_SM_SYM_COUNT 4
#define BZ_SM_SYM_END_INDEX 5
#define BZ_SM_SYM_I 6
#define BZ_SM_SYM_Q 7

// Channel fields (bz_sm_status)
#define BZ_SM_ST_STATE 0
#define BZ_SM_ST_LOST 1
#define BZ_SM_ST_POLARITY 2
#define BZ_SM_ST_BIT_OFFSET 3
#define BZ_SM_ST_METRIC 4
#define BZ_SM_ST_SYMBOLS 5
#define BZ_SM_ST_SECONDARY_LENGTH 6

// Options for readings the specification leaves open (bz_sm_set_option)
// ENTRY_UNUSED: 1 leaves the dump that moves a channel to SYNCED out of the
// symbol and the loss check. Default 0: the sum clears on entering SYNCED
// and that dump, the first wiped one, is the symbol's first.
#define BZ_SM_OPT_ENTRY_UNUSED 0

void *bz_sm_new(int num_chans);
void bz_sm_set_option(void *handle, int option, int value);
void bz_sm_free(void *handle);
void bz_sm_reset(void *handle);

// Host access at byte address `address` (0x00800 to 0x008FF, 0x09000 to
// 0x09FFF). Each returns 1 for PSLVERR, else 0.
int bz_sm_write(void *handle, uint32_t address, uint32_t data, int strobe);
int bz_sm_read(void *handle, uint32_t address, uint32_t *data);

// A command that bz_sync_inject dropped because its block had passed
// (SYNC_ERROR.SYNC_LATE)
void bz_sm_late(void *handle);

// A pattern write that the integration unit took
void bz_sm_pattern_write(void *handle, int channel, int word, uint32_t data,
                         int strobe);

// A slot job with start, stop or settings. generation is the job's, and
// pilot_secondary_length the one in its integ_cfg.
void bz_sm_job(void *handle, int channel, int start, int stop, int settings,
               int generation, int pilot_secondary_length);

// A dump record: its fields and sums, then bz_sm_dump
void bz_sm_dump_field(void *handle, int field, uint64_t value);
void bz_sm_dump_sum(void *handle, int tap, int iq, uint32_t value);
int bz_sm_dump(void *handle);

// Results of the last dump
uint64_t bz_sm_cmd(void *handle, int field);
uint64_t bz_sm_symbol(void *handle, int field);

// Channel state now
uint32_t bz_sm_status(void *handle, int channel, int field);

#ifdef __cplusplus
}
#endif

#endif
