// GNSS signal generator for the tracking benches, and host-side LFSR helpers
#ifndef BZ_SIGGEN_H
#define BZ_SIGGEN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Handles and types map to DPI-C as in bz_track_model.h (double = real).
//
// The output is the sum of every satellite plus complex Gaussian noise,
// rounded to the nearest integer and clamped to -8..7. A satellite is
// I + jQ = a * exp(j 2 pi phase) * code * subcarrier * secondary * data,
// so the tracking carrier table wipes it with a positive CARRIER_RATE.
// Everything is a pure function of the seed and the calls made.

#define BZ_SG_DATA 0
#define BZ_SG_PILOT 1

// Subcarrier patterns, in the layout of DATA_SUBCARRIER
#define BZ_SG_BPSK 0x00000000u
#define BZ_SG_SINBOC11 0xFFFF0000u

// noise_sigma is the standard deviation of I and of Q in LSB. The sample
// rate is only used to turn C/N0 into an amplitude.
void *bz_sg_new(uint32_t seed, double sample_rate_hz, double noise_sigma);
void bz_sg_free(void *handle);

// Add a satellite with all-zero codes of code_length chips, no signal
// power and no secondary code. Returns its number (0, 1, ...).
int bz_sg_add_sat(void *handle, int code_length);

// Codes. Chip values are bits (0 maps to +1). bz_sg_random_code draws from
// the generator's own code stream. bz_sg_lfsr_code takes the values of the
// LFSR registers a host writes (TAPS and INIT words, and the component's
// 8-bit LFSR_STAGES field with A in [3:0] and B in [7:4]).
void bz_sg_set_code_chip(void *handle, int sat, int component, int chip,
                         int bit);
void bz_sg_random_code(void *handle, int sat, int component);
void bz_sg_lfsr_code(void *handle, int sat, int component, uint32_t taps,
                     uint32_t init, uint32_t stages);
int bz_sg_code_chip(void *handle, int sat, int component, int chip);
// Code RAM word: bit j is chip 32 * word + j (chips past the end are 0)
uint32_t bz_sg_code_word(void *handle, int sat, int component, int word);

// Power. pilot_fraction is the share of the power in the pilot (0 for a
// data-only signal). pilot_quadrature puts the pilot on Q (times j).
void bz_sg_set_power(void *handle, int sat, double cn0_dbhz,
                     double pilot_fraction, int pilot_quadrature);
void bz_sg_set_subcarrier(void *handle, int sat, int component,
                          uint32_t pattern);

// Carrier phase in cycles and code phase in chips at sample 0 of the
// generator, and their rates per sample. Code phase 0 is chip 0 of
// period 0. Periods count from there and pick the secondary chips and
// data symbols. A path is silent while its code phase is negative.
void bz_sg_set_motion(void *handle, int sat, double carrier_phase,
                      double carrier_rate, double code_phase,
                      double code_rate);

// Secondary code: period j uses chip (first_index + j) mod length of the
// pattern (length 0 for none)
void bz_sg_set_secondary(void *handle, int sat, int component, int length,
                         int first_index);
void bz_sg_set_secondary_chip(void *handle, int sat, int component,
                              int index, int bit);

// Data symbols of periods_per_symbol periods on the data component, random
// from the code stream (0 turns data off). Symbol s covers periods
// periods_per_symbol * s onwards.
void bz_sg_set_data(void *handle, int sat, int periods_per_symbol);
int bz_sg_data_bit(void *handle, int sat, int symbol);

// Second path: delay in chips (code and data delayed), amplitude relative
// to the direct path and an extra carrier phase in cycles
void bz_sg_set_path2(void *handle, int sat, double delay, double amplitude,
                     double phase);

// Next sample, and the index of the sample the next call returns
void bz_sg_next(void *handle, int *i, int *q);
uint64_t bz_sg_index(void *handle);

// C/N0 the correlators should read for one component of a satellite, in
// dB per code period, for dumps of dump_periods periods and, for one-period
// dumps, coherent windows of window_dumps dumps. It assumes ideal code and
// carrier tracking and dumps and windows that stay inside one data bit, and
// takes in the 4-bit rounding and clamp and the phase steps of the tracking
// carrier table. It is the ratio of the expected signal and noise terms of
// the narrowband-to-wideband estimator, without the bias of its logarithm.
// Other satellites and the other component are left out. Returns -1000 for
// a silent component or a coherent span outside 2 to 64 periods.
double bz_sg_cn0_expected(void *handle, int sat, int component,
                          int dump_periods, int window_dumps);

// Host helpers for LFSR codes, taking register values as above.
// bz_sg_lfsr_chip is chip `chip` of the code by its definition.
// bz_sg_lfsr_state is the DATA_LFSR_STATE (or PILOT_LFSR_STATE) value for
// a START at code_chip: the states that produce chip
// (code_chip - 2) mod code_length, register B in [31:16].
int bz_sg_lfsr_chip(uint32_t taps, uint32_t init, uint32_t stages, int chip);
uint32_t bz_sg_lfsr_state(uint32_t taps, uint32_t init, uint32_t stages,
                          int code_chip, int code_length);
// One step of one register of `stages` stages (1 to 16)
uint32_t bz_sg_lfsr_step(uint32_t state, uint32_t taps, int stages);

#ifdef __cplusplus
}
#endif

#endif
