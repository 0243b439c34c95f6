// Double-precision receiver for the accuracy campaign
#ifndef BZ_DP_RX_H
#define BZ_DP_RX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Handles and types map to DPI-C as in bz_loop_model.h.
//
// Each channel runs the pilot or the data taps of one satellite of a
// bz_siggen generator with an exact carrier wipe-off and double sums, and
// closes its loops through the floating-point loop model (bz_lf_*). Commands, rates and
// register words are those the host gives the hardware, and samples are
// counted from 0 like the hardware's internal index.

void *bz_dp_new(void *siggen, int sat, int num_chans);
void bz_dp_free(void *handle);

// Replica of a channel: code length, pilot subcarrier pattern (as
// PILOT_SUBCARRIER), SPACING fields in 1/32 chip and PILOT_LENGTH
void bz_dp_channel(void *handle, int channel, int code_length,
                   uint32_t pilot_subcarrier, int pilot_el, int pilot_wide,
                   int pilot_length);

// Replica of a data-only channel: code length, data subcarrier pattern,
// DATA_EL and DATA_LENGTH. Its loops must have LOOP_CTRL.PILOT clear.
void bz_dp_data_channel(void *handle, int channel, int code_length,
                        uint32_t data_subcarrier, int data_el,
                        int data_length);

// Wipe the carrier with the tracking core's carrier table instead of cos
// and sin, to measure what the table alone costs
void bz_dp_carrier_table(void *handle, int on);

// Close the loops through the bit-exact loop model (bz_lm_*) instead, with
// the sums rounded to integers. Called before the loop words are given.
void bz_dp_fixed_loops(void *handle);

// Loop settings word, as written to the channel's loop block
void bz_dp_loop_word(void *handle, int channel, int word, unsigned value);

// START and SYNC at a target block, with the START's shadow values
void bz_dp_start(void *handle, int channel, long long block,
                 unsigned carrier_phase, int carrier_rate, int code_chip,
                 unsigned code_fraction, unsigned long long code_rate);
void bz_dp_sync(void *handle, int channel, long long block);

// Epoch samples: first, first + period, ...
void bz_dp_epochs(void *handle, long long first, int period);

// Next sample, at the next index
void bz_dp_sample(void *handle, int i, int q);

// State at epoch k: code phase in chips within the period (as n + f), CN0
// in 1/256 dB as the loop status shows it, and whether the channel was
// tracking. Returns 0 for an epoch not reached yet.
int bz_dp_epoch(void *handle, int channel, int k, double *code_phase,
                double *cn0);

// Loop dumps taken so far
int bz_dp_dumps(void *handle, int channel);

// Normalized correlation of a chip shape (0 BPSK, 1 SinBOC(1,1)) at an
// offset in chips, for the expected prompt power of a two-path channel
double bz_dp_acf(int shape, double offset);

#ifdef __cplusplus
}
#endif

#endif
