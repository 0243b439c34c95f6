Accuracy campaign
=================

The accuracy target is that the code-tracking RMSE of the block stays within
10% of a double-precision receiver running the same loop, at 30, 40 and
50 dB-Hz, in one-path and two-path channels, and that the C/N0 estimate is
within 1 dB. We measure it on the whole ``bz_gnss_top`` with its loops closed
in hardware, and compare it with a floating-point receiver in C that sees
exactly the same samples. The experiment follows "Galileo E1 and E5a
Link-Level Performances in Single and Multipath Channels" (section 3,
static channel, single and two paths), scaled down in sample rate and code
length so that 500 integrations simulate in about three minutes.

Set-up
------

The testbench (``dv/accuracy``) drives one satellite from the signal
generator of ``dv/model/bz_siggen.c`` into the sample port. Every sample
that goes to the design also goes, in the same call, to the
double-precision receiver (``dv/model/bz_dp_rx.c``), so both work on the
same 4-bit stream with the same noise. Two channels of the block track the
satellite, one with the early-minus-late discriminator and one with HRC.
They share the satellite, so one run gives both figures and neither channel
disturbs the other's stimulus.

The host side is what a driver would do. The bench writes the code RAM, the
channel shadows and the loop words, issues ``START`` near the true code
phase and Doppler, and a few blocks later a ``SYNC`` with no secondary
code, so that the pilot is wiped from then on and the loop runs the pilot
arctangent. The bench strobes ``epoch_i`` every 520 samples, and the
measurement ring is read from the AXI memory model as the DMA fills it. For
every record the code phase ``n + f`` of each channel is compared with the
generator's true code phase of the direct path at the record's epoch
sample. The bench also checks that every record's epoch index is the index
of the strobed sample.

The receiver in C mirrors the hardware's channel from the specifications:
the same ``START`` values, code and fraction NCOs in double precision, an
exact carrier wipe-off with ``cos`` and ``sin`` in place of the 3-level
table, the five pilot taps at the same offsets, sums in double precision,
the same dump boundaries before and after the ``SYNC``, and every rate
update applied 128 samples after the end of its integration. Its loops are
the floating-point loop model (``bz_lf_*`` in ``dv/model/bz_loop_model.c``),
which takes the same settings words as the hardware. It keeps its code
phase and C/N0 at every epoch sample, so the two receivers are compared at
the same samples.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Sample rate (notional), noise
     - 512 ksps complex, 4 bits, noise of 2 LSB per component
   * - Chip rate, code length
     - 125 kchip/s (4.096 samples per chip), 128 chips, so a code period is 1.024 ms
   * - Codes
     - random data and pilot codes from the generator, in the code RAM
   * - E1-like signal
     - SinBOC(1,1) data and pilot, pilot in phase with the data
   * - E5a-like signal
     - BPSK data and pilot, pilot in quadrature
   * - Power split, data
     - half of the power in the pilot, one data symbol every four periods
   * - Integration
     - one code period on the pilot (``PILOT_LENGTH`` 1) and on the data
   * - Correlator spacing
     - 0.25 chip early to late (``PILOT_EL`` and ``DATA_EL`` 4), 0.5 chip very early to very late for HRC (``PILOT_WIDE`` 8)
   * - Loop
     - ``LOOP_CTRL``: ``ENABLE``, ``PILOT``, ``CARRIER_AIDING``, ``CODE_DISC`` 0 or 1, ``LOCK_K`` 4, ``CN0_K`` 3, ``CN0_M`` 3 (windows of 16 dumps)
   * - Carrier loop
     - second-order PLL: ``PLL_K1`` 262,143 with shift 15, ``PLL_K2`` 2,048 with shift 15, no FLL
   * - Code loop
     - first-order DLL: ``DLL_K1`` 262,143 (BPSK) or 62,415 (SinBOC(1,1)) with shift 15
   * - Carrier aiding
     - ``AID_RATIO`` 5,447 (1.023 / 1,575.42 times 2^23) and 72,944 (10.23 / 1,176.45 times 2^23). The generator's code Doppler keeps these ratios to the carrier Doppler although the chip rate is scaled down
   * - Start
     - ``START`` at block 4, 0.01 chip ahead, 1 Hz and 0.02 cycle off, with a Doppler from 500 to 1,499 Hz
   * - Epochs
     - every 520 samples from sample 1,024
   * - Measured records
     - 500, the first at or after 100 code periods from the ``START``
   * - Two-path channel
     - static second path 0.1 chip late, amplitude 0.5, in phase with the direct path
   * - Seed
     - 1 for every point (noise, codes, Doppler and phases)

The spacing follows the rule of the reference, spacing near chip rate over
front-end bandwidth. The generator has no filter, so the bandwidth is the
complex sample rate and the rule gives 0.244 chip. The second path's delay
is the multipath distance of the reference's Table 3. The reference does
not give the amplitude, and we take 0.5.

The loop gains give a PLL of about 6 Hz with a damping near 0.7 and a DLL
of about 2 Hz. The largest gain of the loop processor specification moves
the carrier rate by 2^-15 of the phase error per sample, so at 524 samples
per dump the PLL corrects about 1/63 of its error per dump. The SinBOC(1,1) early-minus-late
slope is about four times the BPSK one, hence the smaller ``DLL_K1``.

The sample rate is deliberately not a multiple of the chip rate. At exactly
four samples per chip the sample grid stays put against the chips, and both
receivers tracked with the same bias of 0.007 chip from that alone.

Figures and pass rule
---------------------

The RMSE is taken over the 500 records against the true direct-path delay,
so a multipath bias counts in it. The C/N0 estimate is the record's ``CN0``
averaged in dB over the same records, plus ``-10 log10(Tc)`` for the
1.024 ms period and 3.01 dB for the pilot's half of the power, so it is
compared with the whole signal's C/N0. With two paths the estimator sees the
power of both paths in the prompt, so its reference is the generator's C/N0
plus ``20 log10(R(e) + 0.5 R(e + 0.1))``, where ``R`` is the chip shape's
autocorrelation and ``e`` the receiver's mean code error.

A point passes when the hardware RMSE is at most 1.10 times the model's and
the C/N0 error is within 1 dB. A point that misses is printed as ``FAIL``
and fails its run.

``make accuracy`` builds the bench and runs all twelve runs (E1-like and
E5a-like, three C/N0 levels, one and two paths, each with both
discriminators) on ``JOBS`` cores. It prints one table and exits with 1 when
a point misses and with 2 when a run gives no figures (build failure, crash,
time-out or a missing line). The CI runs ``accuracy e1_40_one`` and
``accuracy e5a_40_one`` from ``dv/accuracy/tests.list``, which check the
same rule on both discriminators. The second misses on its HRC channel
(ratio 1.31) and is marked as a known failure.

Results
-------

Twenty of the 24 points meet the target and four miss it, all four on the
RMSE ratio. Every C/N0 estimate is within 1 dB of the generator's. A point is named
by signal, C/N0, channel and discriminator, so ``e1_30_one_eml`` is the
E1-like signal at 30 dB-Hz in one path with early-minus-late. The column of
hardware minus model is the RMS of the difference between the two
receivers' code errors, record by record.

.. list-table:: Seed 1, measured by ``make accuracy``
   :header-rows: 1

   * - Point
     - Hardware RMSE (chip)
     - Model RMSE (chip)
     - Ratio
     - Hardware minus model (chip RMS)
     - C/N0 (dB-Hz)
     - Reference (dB-Hz)
     - Error (dB)
     - Result
   * - ``e1_30_one_eml``
     - 0.01494
     - 0.00893
     - 1.673
     - 0.00905
     - 29.61
     - 30.00
     - -0.39
     - FAIL
   * - ``e1_30_one_hrc``
     - 0.01418
     - 0.00956
     - 1.482
     - 0.00995
     - 29.94
     - 30.00
     - -0.06
     - FAIL
   * - ``e1_30_two_eml``
     - 0.01680
     - 0.02161
     - 0.778
     - 0.00511
     - 32.72
     - 32.41
     - +0.31
     - PASS
   * - ``e1_30_two_hrc``
     - 0.02110
     - 0.02108
     - 1.001
     - 0.00236
     - 32.51
     - 32.41
     - +0.10
     - PASS
   * - ``e1_40_one_eml``
     - 0.00358
     - 0.00392
     - 0.913
     - 0.00106
     - 39.91
     - 40.00
     - -0.09
     - PASS
   * - ``e1_40_one_hrc``
     - 0.00414
     - 0.00524
     - 0.790
     - 0.00184
     - 39.90
     - 40.00
     - -0.10
     - PASS
   * - ``e1_40_two_eml``
     - 0.03018
     - 0.02980
     - 1.013
     - 0.00093
     - 42.26
     - 42.32
     - -0.05
     - PASS
   * - ``e1_40_two_hrc``
     - 0.02777
     - 0.02639
     - 1.052
     - 0.00164
     - 42.27
     - 42.35
     - -0.08
     - PASS
   * - ``e1_50_one_eml``
     - 0.00196
     - 0.00215
     - 0.911
     - 0.00029
     - 49.82
     - 50.00
     - -0.18
     - PASS
   * - ``e1_50_one_hrc``
     - 0.00346
     - 0.00376
     - 0.921
     - 0.00035
     - 49.83
     - 50.00
     - -0.17
     - PASS
   * - ``e1_50_two_eml``
     - 0.02986
     - 0.02976
     - 1.003
     - 0.00030
     - 52.02
     - 52.32
     - -0.30
     - PASS
   * - ``e1_50_two_hrc``
     - 0.02594
     - 0.02537
     - 1.022
     - 0.00061
     - 52.01
     - 52.36
     - -0.35
     - PASS
   * - ``e5a_30_one_eml``
     - 0.00762
     - 0.00846
     - 0.901
     - 0.00225
     - 29.71
     - 30.00
     - -0.29
     - PASS
   * - ``e5a_30_one_hrc``
     - 0.01616
     - 0.01713
     - 0.943
     - 0.01665
     - 29.41
     - 30.00
     - -0.59
     - PASS
   * - ``e5a_30_two_eml``
     - 0.01763
     - 0.02399
     - 0.735
     - 0.00700
     - 32.99
     - 33.17
     - -0.17
     - PASS
   * - ``e5a_30_two_hrc``
     - 0.01204
     - 0.02564
     - 0.470
     - 0.02465
     - 32.97
     - 33.17
     - -0.20
     - PASS
   * - ``e5a_40_one_eml``
     - 0.00279
     - 0.00352
     - 0.794
     - 0.00170
     - 39.71
     - 40.00
     - -0.29
     - PASS
   * - ``e5a_40_one_hrc``
     - 0.00773
     - 0.00591
     - 1.307
     - 0.00422
     - 39.71
     - 40.00
     - -0.29
     - FAIL
   * - ``e5a_40_two_eml``
     - 0.02245
     - 0.02286
     - 0.982
     - 0.00070
     - 42.79
     - 43.16
     - -0.37
     - PASS
   * - ``e5a_40_two_hrc``
     - 0.01711
     - 0.01773
     - 0.965
     - 0.00108
     - 42.84
     - 43.18
     - -0.34
     - PASS
   * - ``e5a_50_one_eml``
     - 0.00298
     - 0.00276
     - 1.078
     - 0.00056
     - 49.40
     - 50.00
     - -0.60
     - PASS
   * - ``e5a_50_one_hrc``
     - 0.00497
     - 0.00417
     - 1.192
     - 0.00118
     - 49.42
     - 50.00
     - -0.58
     - FAIL
   * - ``e5a_50_two_eml``
     - 0.02223
     - 0.02256
     - 0.985
     - 0.00039
     - 52.35
     - 53.16
     - -0.81
     - PASS
   * - ``e5a_50_two_hrc``
     - 0.01944
     - 0.02019
     - 0.963
     - 0.00084
     - 52.38
     - 53.17
     - -0.79
     - PASS

C/N0 at 30 dB-Hz
~~~~~~~~~~~~~~~~

The first run of the campaign read 0.8 to 1.4 dB low at 30 dB-Hz in one
path. Our dump sums stay below 2^14, so the estimator shifted every prompt
right by 5 bits before summing it, and the shift rounded down. That left an
offset of half an LSB in I and Q, which adds up coherently in the
narrowband sum, and at 30 dB-Hz the pilot prompt is only about 4.5 LSB
after the shift. The estimator now rounds to nearest (loop processor
specification, C/N0 estimator), and the worst error at 30 dB-Hz is -0.59 dB.
The 3-level carrier table still costs about 0.25 dB at every level.

The RMSE ratio spreads widely
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ratios run from 0.47 to 1.67, on both sides of 1. The two receivers see
the same noise, but the hardware wipes the carrier with the 3-level table,
so about a quarter of its noise is its own. At 40 and 50 dB-Hz the
difference between the receivers stays between a tenth and about half of
the RMSE. At 30 dB-Hz the noncoherent discriminators turn it
into nearly independent code errors (a difference as large as the RMSE
itself). The code loop of about 2 Hz holds an error for about 100 dumps, so
500 dumps give only about five independent values and one run cannot
resolve 10%. The misses on the ratio (``e1_30_one`` at 1.67 and 1.48,
``e5a_40_one_hrc`` at 1.31, ``e5a_50_one_hrc`` at 1.19) sit among points
where the hardware does much better than the model (0.47, 0.74, 0.78), which
points to this spread rather than to a loss in the hardware. The BPSK code
loop already runs at the largest gain of the loop processor specification,
so it cannot be made faster to gain more independent values.

.. list-table:: Seeds 1 to 5 of two points (500 records each), before the C/N0 rounding
   :header-rows: 1

   * - Point
     - Ratio per seed
     - Pooled ratio
     - C/N0 error per seed (dB)
     - Mean C/N0 error, hardware and model (dB)
   * - ``e1_30_one_eml``
     - 1.67, 0.53, 0.75, 1.82, 1.11
     - 1.16
     - -1.04, -1.35, -1.12, -1.97, -0.98
     - -1.29 and -0.38
   * - ``e1_30_one_hrc``
     - 1.48, 1.30, 0.88, 1.08, 1.13
     - 1.13
     - -0.77, -1.35, -1.27, -2.02, -1.07
     - -1.30 and -0.40
   * - ``e5a_40_one_eml``
     - 0.79, 0.72, 0.98, 0.89, 0.87
     - 0.86
     - -0.61, -1.22, -0.97, -1.08, -1.39
     - -1.05 and -0.58
   * - ``e5a_40_one_hrc``
     - 1.31, 1.01, 1.20, 1.26, 1.04
     - 1.12
     - -0.53, -1.19, -0.97, -1.16, -1.32
     - -1.03 and -0.58

The pooled ratio is the square root of the summed squared errors of the
hardware over those of the model. Even over 2,500 records it moves by more
than 10% between neighbouring cases (0.86 and 1.12 on the same samples), so
we read the table as showing no hardware loss larger than the spread, and
not as a pass. The C/N0 columns of this table were measured before the
estimator rounded to nearest and have not been measured again since. The
C/N0 errors were steadier: at 30 dB-Hz the hardware reads
0.9 dB below the model on average, and at 40 dB-Hz 0.5 dB below it. The
model itself reads 0.4 to 0.6 dB low at these points. We take that to be
the 128-chip codes, whose data code leaks into the pilot prompt, but have
not shown it. Seeds other than 1 run with
``python3 scripts/accuracy.py --seed N --points e1_30_one``.

Other limits
~~~~~~~~~~~~

* The codes are 128 chips long, so the data and pilot codes cross-correlate
  at about 9%. Both receivers show the same small biases from it in one
  path, up to a few thousandths of a chip with HRC.
* The normalization only shifts down, so taps of a few hundred, as ours at
  30 dB-Hz, go through the CORDIC with every step truncating, and their
  magnitudes lose precision at the percent level. We have not found this to
  cause a miss, since early and late see nearly the same error.
* The two-path reference C/N0 rests on the model's mean code error, so a
  hardware bias that differs from the model's shows up as a C/N0 error.
