// Bit-exact and floating-point models of the loop processor
#ifndef BZ_LOOP_MODEL_H
#define BZ_LOOP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every function takes the handle from bz_lm_new (or bz_lf_new) and can be
// imported into SystemVerilog as DPI-C (handle = chandle, unsigned long long
// = longint unsigned, unsigned = int unsigned, int = int, double = real,
// pointer = output argument).
//
// The bench gives the model each job, dump and host access at the cycle it
// drives it. The model applies a dump at once, so its results stand for
// what the design shows once the dump has left the pipeline.

// Channel loop register words (offset / 4 in the channel's block)
enum {
  BZ_LM_REG_LOOP_CTRL = 0x0,
  BZ_LM_REG_PLL_K1 = 0x1,
  BZ_LM_REG_PLL_K2 = 0x2,
  BZ_LM_REG_PLL_K3 = 0x3,
  BZ_LM_REG_FLL_K1 = 0x4,
  BZ_LM_REG_FLL_K2 = 0x5,
  BZ_LM_REG_DLL_K1 = 0x6,
  BZ_LM_REG_DLL_K2 = 0x7,
  BZ_LM_REG_AID_RATIO = 0x8,
  BZ_LM_REG_EXT_AIDING = 0x9,
  BZ_LM_REG_LOCK_THRESH = 0xA,
  BZ_LM_REG_CN0_THRESH = 0xB,
  BZ_LM_REG_LOOP_STATUS = 0xC,
  BZ_LM_REG_LOOP_RATE = 0xD,
  BZ_LM_REG_LOOP_CODE_RATE_LO = 0xE,
  BZ_LM_REG_LOOP_CODE_RATE_HI = 0xF,
  BZ_LM_NUM_SETTINGS = 12
};

// Register window
#define BZ_LM_GLOBAL_BASE 0x00400u
#define BZ_LM_CHAN_BASE 0x08000u
#define BZ_LM_CHAN_STRIDE 0x40u

// LOOP_CTRL fields
#define BZ_LM_CTRL_ENABLE (1u << 0)
#define BZ_LM_CTRL_PILOT (1u << 1)
#define BZ_LM_CTRL_CODE_DISC_SHIFT 2
#define BZ_LM_CTRL_PLL_THIRD (1u << 4)
#define BZ_LM_CTRL_FLL_EN (1u << 5)
#define BZ_LM_CTRL_DLL_SECOND (1u << 6)
#define BZ_LM_CTRL_CARRIER_AIDING (1u << 7)
#define BZ_LM_CTRL_LOCK_K_SHIFT 8
#define BZ_LM_CTRL_CN0_K_SHIFT 12
#define BZ_LM_CTRL_CN0_M_SHIFT 16
#define BZ_LM_CTRL_CN0_BIT_SHIFT 18

// Dump taps, as bz_tap_e
#define BZ_LM_TAP_DATA_EARLY 0
#define BZ_LM_TAP_DATA_PROMPT 1
#define BZ_LM_TAP_DATA_LATE 2
#define BZ_LM_TAP_PILOT_VERY_EARLY 3
#define BZ_LM_TAP_PILOT_EARLY 4
#define BZ_LM_TAP_PILOT_PROMPT 5
#define BZ_LM_TAP_PILOT_LATE 6
#define BZ_LM_TAP_PILOT_VERY_LATE 7
#define BZ_LM_NUM_TAPS 9

// Dump record fields (bz_lm_dump_field), as bz_dump_t
#define BZ_LM_DUMP_CHANNEL 0
#define BZ_LM_DUMP_GENERATION 1
#define BZ_LM_DUMP_DATA_END 2
#define BZ_LM_DUMP_PILOT_END 3
#define BZ_LM_DUMP_DATA_LENGTH 4
#define BZ_LM_DUMP_PILOT_LENGTH 5
#define BZ_LM_DUMP_DATA_WIPED 6
#define BZ_LM_DUMP_PILOT_WIPED 7
#define BZ_LM_DUMP_COASTED 8
#define BZ_LM_DUMP_END_INDEX 9
// Period powers of each component: nI, nQ (23-bit signed, two's complement
// in 64 bits) and wb (40 bits)
#define BZ_LM_DUMP_DATA_NI 10
#define BZ_LM_DUMP_DATA_NQ 11
#define BZ_LM_DUMP_DATA_WB 12
#define BZ_LM_DUMP_PILOT_NI 13
#define BZ_LM_DUMP_PILOT_NQ 14
#define BZ_LM_DUMP_PILOT_WB 15
#define BZ_LM_NUM_DUMP_FIELDS 16

// Outcome of bz_lm_dump
#define BZ_LM_IGNORED 0
#define BZ_LM_UPDATE 1
#define BZ_LM_HELD 2

// Rate update fields (bz_lm_update), as bz_rate_update_t
#define BZ_LM_UPD_CHANNEL 0
#define BZ_LM_UPD_GENERATION 1
#define BZ_LM_UPD_APPLY_INDEX 2
#define BZ_LM_UPD_RATE 3
#define BZ_LM_UPD_CODE_RATE 4

// Discriminators of the last dump (bz_lm_disc), signed values as two's
// complement in 64 bits
#define BZ_LM_DISC_SHIFT 0
#define BZ_LM_DISC_CODE 1
#define BZ_LM_DISC_PHASE 2
#define BZ_LM_DISC_FREQ_VALID 3
#define BZ_LM_DISC_FREQ 4
#define BZ_LM_DISC_PROMPT_I 5
#define BZ_LM_DISC_PROMPT_Q 6

// Channel status fields (bz_lm_status), as bz_loop_status_t. STARTED tells
// that a START has applied since the core reset and END_VALID that a dump
// has changed the status since the last START or STOP.
#define BZ_LM_ST_PHASE_LOCK 0
#define BZ_LM_ST_FREQ_LOCK 1
#define BZ_LM_ST_CODE_LOCK 2
#define BZ_LM_ST_CN0 3
#define BZ_LM_ST_END_INDEX 4
#define BZ_LM_ST_STARTED 5
#define BZ_LM_ST_END_VALID 6
#define BZ_LM_ST_RATE_VALID 7
#define BZ_LM_ST_CN0_VALID 8

// Global counters (bz_lm_counter)
#define BZ_LM_CNT_UPDATES 0
#define BZ_LM_CNT_HELD 1
#define BZ_LM_CNT_LOCK_LOST 2

// Bit-exact model
void *bz_lm_new(int num_chans);
void bz_lm_free(void *handle);

// Core reset: settings, loop state and counters cleared
void bz_lm_reset(void *handle);

// Host accesses. address is paddr (low 20 bits decoded), strobe is pstrb
// and pending is STATUS.PENDING of the addressed channel. Each returns 1
// where the access ends with PSLVERR (a failed read gives 0).
int bz_lm_write(void *handle, unsigned address, unsigned data, int strobe,
                int pending);
int bz_lm_read(void *handle, unsigned address, unsigned *data);

// A slot job for a channel with its flags. generation, rate, code_rate and
// block are the job's ctx.generation, ctx.nco.rate, ctx.nco.code_rate and
// block. Only a start uses the first three, and a start or stop moves the
// status end index to the block's first sample.
void bz_lm_job(void *handle, int channel, int start, int stop, int settings,
               int generation, unsigned rate, unsigned long long code_rate,
               unsigned long long block);

// A slot job that applies a host RATES, with the command's rates (the
// job's new_rate and new_code_rate)
void bz_lm_rates(void *handle, int channel, unsigned rate,
                 unsigned long long code_rate);

// A dump record: the fields first (bz_lm_dump_field, bz_lm_dump_sum for tap
// and iq 0 = I, 1 = Q), then bz_lm_dump. Returns BZ_LM_IGNORED, BZ_LM_UPDATE
// or BZ_LM_HELD.
void bz_lm_dump_field(void *handle, int field, unsigned long long value);
void bz_lm_dump_sum(void *handle, int tap, int iq, unsigned value);
int bz_lm_dump(void *handle);

// Results of the last dump: the update, the discriminators and whether the
// dump made CODE_LOCK fall
unsigned long long bz_lm_update(void *handle, int field);
unsigned long long bz_lm_disc(void *handle, int field);
int bz_lm_lock_lost(void *handle);

unsigned long long bz_lm_status(void *handle, int channel, int field);
unsigned bz_lm_counter(void *handle, int which);

// Arithmetic blocks, for the self-test and the bench's unit checks.
// bz_lm_cordic returns the magnitude, atan or atan2 (what = 0, 1, 2).
int bz_lm_cordic(int x, int y, int what);
int bz_lm_div(long long numerator, unsigned long long denominator);
int bz_lm_lg(unsigned long long x);
int bz_lm_norm_shift(unsigned long long largest);

// Floating-point loop model. It has the channel state and equations of the
// bit-exact model with exact discriminators: magnitudes by hypot, angles by
// atan and atan2, no normalization, no divider saturation other than the
// limit at one, and no wrapping or truncation in the filters. Rates come out
// in the units of the registers (cycles per sample times 2^32, chips per
// sample times 2^40) as doubles, and apply 128 samples after the dump's end
// like the bit-exact ones.
void *bz_lf_new(int num_chans);
void bz_lf_free(void *handle);

// Active settings of a channel, the register words as in bz_lm_write
void bz_lf_settings(void *handle, int channel, int word, unsigned value);

// START: rates in register units
void bz_lf_start(void *handle, int channel, double rate, double code_rate,
                 unsigned long long block);

// Generation of the START just given. Dumps of any other generation are
// then ignored, and until it is given every generation is taken.
void bz_lf_generation(void *handle, int channel, int generation);

// A dump: fields as for the bit-exact model, sums as doubles. The period
// powers of the loop component (nI, nQ and wb of a dump of two or more
// periods) are given by bz_lf_dump_power and count only for such a dump.
void bz_lf_dump_field(void *handle, int field, unsigned long long value);
void bz_lf_dump_sum(void *handle, int tap, int iq, double value);
void bz_lf_dump_power(void *handle, double sum_i, double sum_q, double power);
int bz_lf_dump(void *handle);

// Results of the last dump. Fields as BZ_LM_UPD_* (channel, generation and
// apply index as doubles) and BZ_LM_DISC_* in their integer units, plus the
// status as BZ_LM_ST_* (CN0 in 1/256 dB).
#define BZ_LF_RESULT_UPDATE 0
#define BZ_LF_RESULT_DISC 1
#define BZ_LF_RESULT_STATUS 2
double bz_lf_result(void *handle, int channel, int group, int field);

#ifdef __cplusplus
}
#endif

#endif
