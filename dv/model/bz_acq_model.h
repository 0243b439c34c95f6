// Bit-exact model of the FFT acquisition engine
#ifndef BZ_ACQ_MODEL_H
#define BZ_ACQ_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every bz_am_ function takes the handle from bz_am_new and can be imported
// into SystemVerilog as DPI-C. The bench hands the model each register
// access, each beat and each time-lost event in the order the unit sees
// them. Once bz_am_beat reports a full capture, bz_am_code and bz_am_search
// run the rest of the job, and bz_am_handoff and bz_am_handoff_result
// finish it when a handoff is due.

// Register offsets within the unit
#define BZ_AM_ACQ_COMMAND 0x500u
#define BZ_AM_ACQ_STATUS 0x504u
#define BZ_AM_CAPTURE_CTRL 0x508u
#define BZ_AM_CAPTURE_INDEX_LO 0x50Cu
#define BZ_AM_CAPTURE_INDEX_HI 0x510u
#define BZ_AM_MIX_RATE 0x514u
#define BZ_AM_DEC_RATE 0x518u
#define BZ_AM_BIN_CENTER 0x51Cu
#define BZ_AM_BIN_STEP 0x520u
#define BZ_AM_SEARCH_CTRL 0x524u
#define BZ_AM_EXCLUSION 0x528u
#define BZ_AM_THRESHOLD 0x52Cu
#define BZ_AM_CODE_CTRL 0x530u
#define BZ_AM_CODE_RAM_BASE 0x534u
#define BZ_AM_CODE_LFSR_TAPS 0x538u
#define BZ_AM_CODE_LFSR_INIT 0x53Cu
#define BZ_AM_CODE_LFSR_STAGES 0x540u
#define BZ_AM_CODE_SUBCARRIER 0x544u
#define BZ_AM_CODE_RATE_LO 0x548u
#define BZ_AM_CODE_RATE_HI 0x54Cu
#define BZ_AM_CODE_TAG 0x550u
#define BZ_AM_CACHE_CTRL 0x554u
#define BZ_AM_CACHE_STATUS 0x558u
#define BZ_AM_CACHE_TAGS 0x55Cu
#define BZ_AM_HO_CTRL 0x560u
#define BZ_AM_HO_CARRIER_IF 0x564u
#define BZ_AM_HO_CODE_RATE_LO 0x568u
#define BZ_AM_HO_CODE_RATE_HI 0x56Cu
#define BZ_AM_HO_AID_RATIO 0x570u
#define BZ_AM_START_INDEX_LO 0x580u
#define BZ_AM_START_INDEX_HI 0x584u
#define BZ_AM_GRID_MEAN 0x588u
#define BZ_AM_SEARCH_CYCLES 0x58Cu
#define BZ_AM_PEAK_VALUE_0 0x590u
#define BZ_AM_PEAK_POS_0 0x594u
#define BZ_AM_SENT_TARGET 0x5B0u
#define BZ_AM_SENT_CARRIER 0x5B4u
#define BZ_AM_SENT_CODE_RATE_LO 0x5B8u
#define BZ_AM_SENT_CODE_RATE_HI 0x5BCu
#define BZ_AM_SENT_CODE_CHIP 0x5C0u
#define BZ_AM_SENT_CODE_FRACTION 0x5C4u
#define BZ_AM_GRID_SUM_LO 0x5C8u
#define BZ_AM_GRID_SUM_HI 0x5CCu

// Phases, as ACQ_STATUS.PHASE
#define BZ_AM_PHASE_IDLE 0
#define BZ_AM_PHASE_WAIT 1
#define BZ_AM_PHASE_CAPTURE 2
#define BZ_AM_PHASE_CODE 3
#define BZ_AM_PHASE_SEARCH 4
#define BZ_AM_PHASE_RESULT 5
#define BZ_AM_PHASE_HANDOFF 6

// Results, as ACQ_STATUS.RESULT
#define BZ_AM_RESULT_NONE 0
#define BZ_AM_RESULT_PASS 1
#define BZ_AM_RESULT_FAIL 2
#define BZ_AM_RESULT_GAP 3
#define BZ_AM_RESULT_ABORTED 4
#define BZ_AM_RESULT_HO_APPLIED 5
#define BZ_AM_RESULT_HO_LATE 6
#define BZ_AM_RESULT_HO_BUSY 7
#define BZ_AM_RESULT_BAD_CONFIG 8
#define BZ_AM_RESULT_HO_LOST 9
#define BZ_AM_RESULT_HO_ABORTED 10

// Answers of the scheduler (bz_am_handoff_result)
#define BZ_AM_ANSWER_APPLIED 1
#define BZ_AM_ANSWER_LATE 2
#define BZ_AM_ANSWER_BUSY 3
#define BZ_AM_ANSWER_LOST 4
// Answers of the window to a cancel
#define BZ_AM_ANSWER_WITHDRAWN 8
#define BZ_AM_ANSWER_PENDING 9

// Handoff fields (bz_am_handoff_field)
#define BZ_AM_HO_CHANNEL 0
#define BZ_AM_HO_TARGET 1
#define BZ_AM_HO_CARRIER 2
#define BZ_AM_HO_CODE_RATE 3
#define BZ_AM_HO_CODE_CHIP 4
#define BZ_AM_HO_CODE_FRACTION 5

#define BZ_AM_MAX_POINTS 16384
#define BZ_AM_MAX_PERIODS 4
#define BZ_AM_MAX_BINS 41
#define BZ_AM_NUM_PEAKS 4
#define BZ_AM_CODE_RAM_WORDS 256
#define BZ_AM_CHANNELS 64

// Transform pieces, free of any handle
void bz_am_twiddle(uint32_t exponent, uint32_t points, int inverse, int32_t *re, int32_t *im);
void bz_am_fft(uint32_t points, int inverse, int32_t *re, int32_t *im);
uint32_t bz_am_lane(uint32_t index, uint32_t points);
uint32_t bz_am_lane_addr(uint32_t index, uint32_t points);

// One transform on a scratch vector, point by point for the bench
void bz_am_scratch_set(uint32_t index, int32_t re, int32_t im);
void bz_am_scratch_fft(uint32_t points, int inverse);
void bz_am_scratch_get(uint32_t index, int32_t *re, int32_t *im);

// Unit
void *bz_am_new(uint32_t points, uint32_t periods);
void bz_am_free(void *handle);
void bz_am_reset(void *handle);
// Channels of the build (48 unless set), for the configuration check at START
void bz_am_set_channels(void *handle, uint32_t channels);
// Chips in each channel's code RAM (8,192 unless set, a power of two up to
// that), the modulus of a RAM code's chip addresses
void bz_am_set_code_ram_chips(void *handle, uint32_t chips);

// Register access. A write returns 1 when the unit answers PSLVERR, and
// bz_am_write_strobe writes only the bytes whose strobe bit is set. A read
// of a register the model cannot know (SEARCH_CYCLES) returns the value
// from bz_am_set_cycles.
int bz_am_write(void *handle, uint32_t address, uint32_t data);
int bz_am_write_strobe(void *handle, uint32_t address, uint32_t data, uint32_t strobe);
int bz_am_read(void *handle, uint32_t address, uint32_t *data);
void bz_am_set_cycles(void *handle, uint32_t cycles);
void bz_am_set_time_base(void *handle, uint64_t offset, uint64_t prev_offset, uint64_t switch_index);
void bz_am_code_ram(void *handle, uint32_t channel, uint32_t word, uint32_t data);

// Capture. A beat returns the phase after it. A gap ends the job, and so
// does a time-lost event while the capture waits or runs. A time-lost event
// after the capture and before bz_am_handoff makes the handoff end the job
// with RESULT 3 instead of sending. A beat and a time-lost event of one cycle
// are given in that order. bz_am_break comes just before a beat that carries
// after_break, which ends a running capture and starts a waiting one as usual.
int bz_am_beat(void *handle, uint64_t index, int32_t i, int32_t q);
void bz_am_break(void *handle);
void bz_am_time_lost(void *handle);
int bz_am_busy(void *handle);
int bz_am_phase(void *handle);
int bz_am_result(void *handle);

// Code spectrum and search, in this order after a full capture. bz_am_code
// returns 1 on a cache hit. bz_am_search returns the phase that follows
// (idle or handoff).
int bz_am_code(void *handle);
int bz_am_search(void *handle);

// Host abort, with the phase the unit was in. An offered START that the
// window has not taken is withdrawn and the job ends as aborted. Once it is
// taken (bz_am_handoff_taken), the job ends on the window's answer.
void bz_am_abort(void *handle);

// Handoff. bz_am_handoff takes the block number at the result and returns 1
// when a START is sent, 0 when the job ended as late or, after time lost, as
// a gap.
int bz_am_handoff(void *handle, uint64_t block);
uint64_t bz_am_handoff_field(void *handle, int field);
void bz_am_handoff_taken(void *handle);
void bz_am_handoff_result(void *handle, int answer);

// Results and internals
int bz_am_peak(void *handle, int rank, uint32_t *value, uint32_t *tau, uint32_t *bin);
uint64_t bz_am_grid_sum(void *handle);
uint32_t bz_am_grid_mean(void *handle);
uint32_t bz_am_grid(void *handle, uint32_t bin, uint32_t tau);
int bz_am_sample(void *handle, uint32_t j, int32_t *i, int32_t *q);
int bz_am_replica(void *handle, uint32_t j);
void bz_am_spectrum(void *handle, uint32_t k, int32_t *re, int32_t *im);
int bz_am_cache_hit(void *handle);
int bz_am_cache_entry(void *handle);

#ifdef __cplusplus
}
#endif

#endif
