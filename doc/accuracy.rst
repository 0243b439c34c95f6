Accuracy campaign
=================

The accuracy target is that the code-tracking RMSE of the block stays within
10% of a double-precision receiver running the same loop, at 30, 40 and
50 dB-Hz, in one-path and two-path channels, and that the C/N0 estimate is
within 1 dB. We measure it on ``bz_gnss_top`` with its loops closed in
hardware and compare it with a floating-point receiver in C that sees
exactly the same samples. The experiment follows "Galileo E1 and E5a
Link-Level Performances in Single and Multipath Channels" (section 3,
static channel, single and two paths), scaled down in sample rate and code
length so that it simulates in minutes. A data-only signal like GPS C/A,
tracked with 1 ms and 20 ms integrations, is measured the same way.

One run gives one seed of one point, and the campaign pools several seeds
of every point. A figure that comes from one short run is not worth much,
because the two receivers' code errors are only partly alike and each stays
correlated over the loop's time constant. So we measure many loop time
constants and print a 95% confidence interval beside every pooled ratio.
The code loop has one setting per C/N0 level (Loop gains), and both the
RMSE ratio and the C/N0 error of a point are measured with it.

Set-up
------

The testbench (``dv/accuracy``) drives one satellite from the signal
generator of ``dv/model/bz_siggen.c`` into the sample port. Every sample
that goes to the design also goes, in the same call, to the
double-precision receiver (``dv/model/bz_dp_rx.c``), so both work on the
same 4-bit stream with the same noise. Two channels of the block track the
satellite and see the same samples, so neither disturbs the other's
stimulus:

* a pilot point (E1-like or E5a-like) has one channel with the
  early-minus-late discriminator and one with HRC, both on the pilot;
* a long-dump pilot point has two early-minus-late channels on the pilot,
  one with 2 ms and one with 4 ms dumps (E5a-like), or one
  early-minus-late and one HRC channel, both with 20 ms dumps (E1-like);
* a data-only point has two early-minus-late channels on the data, one
  with 1 ms and one with 20 ms integrations after bit sync. Their carrier
  loops run the Costas discriminator.

The block is instantiated with one slice of twelve channels, which
simulates faster than the four slices of the full block. Each channel has
the same datapath and the same loop processor in both.

The host side is what a driver would do. The bench writes the code RAM, the
channel shadows and the loop words, and issues ``START`` near the true code
phase and Doppler. A pilot point then gets a ``SYNC`` with no secondary
code a few blocks later, so that the pilot is wiped and the loop runs the
pilot arctangent. A data-only point gets its ``SYNC`` at a data bit start,
which the bench takes from the generator. This stands for a driver that
has found the bit timing with its own bit search, or with synchronizer mode
``BIT`` (``doc/sync.rst``), which would need some 800 more dumps per run.
From that bit on, one channel integrates one period and the other 20
(``DATA_LENGTH``), and ``CN0_BIT`` = 20 keeps the C/N0 windows of the 1 ms
channel inside a bit.

The bench strobes ``epoch_i`` every 520 samples, and the measurement ring
is read from the AXI memory model as the DMA fills it. For every record the
code phase ``n + f`` of each channel is compared with the generator's true
code phase of the direct path at the record's epoch sample. The bench also
checks that every record's epoch index is the index of the strobed sample.

The receiver in C mirrors the hardware's channel from the specifications:
the same ``START`` values, code and fraction NCOs in double precision, an
exact carrier wipe-off with ``cos`` and ``sin`` in place of the carrier
table, the taps of the tracked component at the same offsets, sums in
double precision, the same dump boundaries before and after the ``SYNC``,
and every rate update applied 128 samples after the end of its
integration. Its loops are the floating-point loop model (``bz_lf_*`` in
``dv/model/bz_loop_model.c``), which takes the same settings words as the
hardware. It keeps its code phase and C/N0 at every epoch sample, so the
two receivers are compared at the same samples.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Sample rate (notional), noise
     - 512 ksps complex, 4 bits, noise of 2 LSB per component
   * - Chip rate, code length
     - 125 kchip/s (4.096 samples per chip), 128 chips, so a code period is 1.024 ms and 524.288 samples
   * - Codes
     - a random data and pilot pair per seed, drawn until the cross-correlation at lags -1, 0 and 1 and each code's autocorrelation at lag 1 are at most 2 chips in 128
   * - E1-like signal
     - SinBOC(1,1) data and pilot, pilot in phase with the data, half of the power in the pilot, one data symbol every four periods
   * - E5a-like signal
     - BPSK data and pilot, pilot in quadrature, otherwise as E1
   * - Data-only signal (C/A-like)
     - BPSK data, no pilot, one data bit every 20 periods
   * - Points
     - E1-like and E5a-like, one and two paths, at 30, 40 and 50 dB-Hz (``e1_40_two``, ...), the long-dump points ``e5a_30_long``, ``e5a_50_long`` and ``e1_40_long``, and the data-only points ``ca_30_one``, ``ca_40_one`` and ``ca_50_one``
   * - Integration
     - one period before the ``SYNC``. After it one period on the pilot, 2 and 4 periods on the pilot of ``e5a_*_long``, 20 periods on the pilot of ``e1_40_long``, and one or 20 periods on the data of a data-only point
   * - Correlator spacing
     - 0.25 chip early to late (``PILOT_EL`` and ``DATA_EL`` 4), 0.5 chip very early to very late for HRC (``PILOT_WIDE`` 8)
   * - Loop control
     - ``ENABLE``, ``PILOT`` (pilot points only), ``CARRIER_AIDING``, ``LOCK_K`` 4, ``CN0_K`` 3 and ``CN0_M`` from the dump length (Loop gains). ``CN0_BIT`` 20 on data-only points
   * - Carrier loop
     - second-order PLL: ``PLL_K1`` 131,071 with shift 16, ``PLL_K2`` 2,048 with shift 15, no FLL
   * - Code loop
     - first-order DLL, one setting per C/N0 level (Loop gains)
   * - Carrier aiding
     - ``AID_RATIO`` 5,447 (1.023 / 1,575.42 times 2^23) for E1 and the data-only signal, 72,944 (10.23 / 1,176.45 times 2^23) for E5a. The generator's code Doppler keeps these ratios to the carrier Doppler although the chip rate is scaled down
   * - Start
     - ``START`` at block 4, 0.01 chip ahead, 1 Hz and 0.02 cycle off, with a Doppler from 500 to 1,499 Hz
   * - Sync
     - pilot points a few blocks after the ``START``. Data-only points at the first bit start at least 20 periods after the ``START``
   * - Epochs
     - every 520 samples from sample 1,024
   * - Measured records
     - see Records, segments and seeds
   * - Two-path channel
     - static second path 0.1 chip late, amplitude 0.5, in phase with the direct path
   * - Seeds
     - 1 to 3 for every point (noise, codes, Doppler and phases), more for points near the limit

The spacing follows the rule of the reference, spacing near chip rate over
front-end bandwidth. The generator has no filter, so the bandwidth is the
complex sample rate and the rule gives 0.244 chip. The second path's delay
is the multipath distance of the reference's Table 3. The reference does
not give the amplitude, and we take 0.5.

The sample rate is deliberately not a multiple of the chip rate. At exactly
four samples per chip the sample grid stays put against the chips, and both
receivers track with the same bias of a few thousandths of a chip from that
alone. With 128-chip random codes the data code leaked about 9% into the
pilot prompt, and the model read C/N0 about 0.5 dB low from it, which is
why the codes are now drawn with small cross-correlation.

Loop gains
----------

We give the code loop one setting per C/N0 level and use it for every
channel at that level, for the RMSE ratio and for the C/N0 error alike.
With the gains of ``doc/loops.rst`` (Choosing the gains), ``DLL_K1`` moves
the code by ``K 2^(G-49) N`` chips per dump for a discriminator of 1, and
near the peak a discriminator reads the code error times its slope ``s``.
So the loop corrects the share ``a = K 2^(G-49) N s`` of the error per
dump, its time constant is ``1 / a`` dumps, and its noise bandwidth times
the dump length is ``B_L T = a / (2 (2 - a))``.

.. list-table::
   :header-rows: 1

   * - C/N0
     - Share per 1 ms period
     - ``B_L T`` per period
     - ``B_L``
     - Time constant
     - Share per dump of 2, 4 and 20 periods
   * - 30 dB-Hz
     - 0.0125
     - 0.0031
     - 3.1 Hz
     - 80 periods
     - 0.025, 0.05 and 0.25
   * - 40 and 50 dB-Hz
     - 0.05
     - 0.0128
     - 12.5 Hz
     - 20 periods
     - 0.1, 0.2 and 0.5 (``B_L T`` 0.167, 8.1 Hz)

The loop is carrier aided, so it only follows the small code-carrier
divergence, and a receiver sets its bandwidth by the noise. It narrows the
loop as C/N0 falls, so that the code jitter stays a small part of the
0.25-chip spacing and well inside the main peak of SinBOC(1,1), and it can
afford a wider loop on a strong signal. Longer dumps keep the same
bandwidth in hertz. Since ``N`` grows with the dump length ``L``, the same
gain words already give ``L`` times the share per dump, and only a share
above 0.5 is halved (by a shift one lower), because the loop's delay of
about one dump would otherwise take too much of its phase margin. That
happens only for 20 ms dumps at 40 and 50 dB-Hz, whose time constant is
then 40 periods.

The gains below correct 0.1 of the error per period. The bench lowers the
shift by three at 30 dB-Hz and by one at 40 and 50 dB-Hz, and once more
where the cap applies.

.. list-table::
   :header-rows: 1

   * - Channel
     - Slope ``s`` near the peak
     - ``DLL_K1`` (gain, shift) for 0.1 per period
   * - BPSK, early-minus-late (E5a-like, data-only)
     - 2 / 1.75 = 1.14
     - 89,600, 20
   * - BPSK, HRC
     - 1
     - 102,400, 20
   * - SinBOC(1,1), early-minus-late
     - 6 / 1.25 = 4.8
     - 85,333, 18
   * - SinBOC(1,1), HRC
     - 3
     - 68,267, 19

For example, the 20 ms data channel at 40 dB-Hz runs 89,600 with shift 18,
which corrects 0.025 of the error per period before the bit sync and 0.5
per dump after it. At 30 dB-Hz it runs shift 17, so 0.0125 before and 0.25
after.

The C/N0 windows span 16 periods for dumps of 1, 2 and 4 periods
(``CN0_M`` 3, 2 and 1) and 40 periods for 20 ms dumps (``CN0_M`` 0, two
dumps per window). ``CN0_K`` is 3 for every channel.

The earlier campaigns ran faster code loops, with a time constant of 10 to
40 dumps. With SinBOC(1,1) those lose prompt power, and ``e1_30_one`` read
-1.06 and -1.29 dB of C/N0 error with them against -0.39 and -0.06 dB with
slower loops. Judging C/N0 at a slower loop than the ratio would move the
target, so both now use the setting above. The carrier loop corrects 1/63
of the phase error per 1 ms dump with a damping of about 0.7, and ``L``
times that with the same damping at ``L`` periods per dump (0.32 at 20).

Records, segments and seeds
---------------------------

A code error stays correlated over about one time constant, so the records
of a run are grouped in segments of five time constants, which are nearly
independent of each other. With about one record per period, that is 400
records at 30 dB-Hz, 100 at 40 and 50 dB-Hz, and 200 for a 20 ms channel
at 40 and 50 dB-Hz. Measurement starts three time constants of the slowest
channel after the ``START`` on pilot points (240 periods at 30 dB-Hz, 60 at
40 and 50 dB-Hz, and 120 on ``e1_40_long``), which is ample for a start
error of 0.01 chip. On data-only points it starts five time constants
after the bit sync (400 periods at 30 dB-Hz, 200 at 40 and 50 dB-Hz), so
that the 20 ms channel's C/N0 filter has seen several windows after the
length change. Each run prints its segments, and the campaign pools the
segments of every seed.

Every run measures two segments of its slowest channel. That is 800
records at 30 dB-Hz, 400 on ``e1_40_long`` and on the data-only points at
40 and 50 dB-Hz, and 200 on the other points. A faster channel gets more
segments from the same records, for example four for the 1 ms channel of
``ca_40_one``. The bench fails a run when a measured record has
``CN0_VALID`` clear.

The campaign is about 5.5 million samples per seed of all 18 points, 60%
of them at 30 dB-Hz, where one run is 540,000 to 640,000 samples. The bench
simulates about 1,500 to 1,800 samples per CPU second, so three seeds take
about three hours of CPU, or an hour on three free cores.

For segment ``j`` with sums of squared errors ``H_j`` (hardware) and
``M_j`` (model), the pooled ratio is ``R = sqrt(sum H / sum M)``. The
variance of ``R^2`` is estimated from the spread of the segments about it,
``k / (k - 1) * sum (H_j - R^2 M_j)^2 / (sum M)^2`` for ``k`` segments,
and the interval is ``R^2`` plus or minus Student's ``t`` (97.5%, ``k - 1``
degrees of freedom) times its square root, mapped back by the square root.

Figures and pass rule
---------------------

The RMSE is taken over the records against the true direct-path delay, so
a multipath bias counts in it. The C/N0 estimate is the record's ``CN0``
averaged in dB over the same records, plus ``-10 log10(Tc)`` for the
1.024 ms period, plus 3.01 dB on pilot points for the pilot's half of the
power, so it is compared with the whole signal's C/N0. With two paths the
estimator sees the power of both paths in the prompt, so its reference is
the generator's C/N0 plus ``20 log10(R(e) + 0.5 R(e + 0.1))``, where ``R``
is the chip shape's autocorrelation and ``e`` the model's mean code error.

A point passes when its pooled ratio is at most 1.10 and its C/N0 error is
within 1 dB. A point that misses is listed with its figures, whatever its
interval says. The interval says whether the miss, or the pass, is
resolved.

``make accuracy`` builds the bench and runs every point on seeds 1 to 3 on
``JOBS`` cores. It prints one table with the interval beside every ratio
and exits with 1 when a point misses and with 2 when a run gives no figures
(build failure, crash, time-out or a missing line). One run applies the
same rule to its own segments, and fails when its own point misses. The CI
runs ``accuracy e1_40_two 1`` and ``accuracy ca_40_one 1`` from
``dv/accuracy/tests.list``, one pilot point with both discriminators and
one data-only point with both integrations. The double receiver can take
the hardware's carrier table (``+dp_table``) or the bit-exact loop model
(``+dp_fixed``) in place of its own steps, which is how a loss is traced to
one step, for example
``python3 scripts/accuracy.py --points e1_30_one --plusargs dp_table``.

Results
-------

The campaign on this RTL used the code-loop rule above but did not reach
three seeds of every point. It was started with ``make accuracy
BUILD=build_acc JOBS=3 TEST_TIMEOUT=3600`` on a machine shared with
synthesis and other simulations at a load of 25 to 31 on eight cores (11 to
14 in its last half hour), where each run got about 30% of a core and a 30 dB-Hz run took up to 21 minutes
of wall time for 300 to 435 s of CPU. After its first three runs
(``ca_30_one``, seeds 1 to 3) we queued the remaining runs ourselves with
the script's own command line, three at once, giving every point its first
seed before any point got a second, and stopped the queue when the time
set for the campaign ran out. The logs are pooled with ``python3
scripts/accuracy.py --build build_acc/accuracy --logs --seeds 1 2 ... 16``,
and the Seeds column gives what each point got. Seed 1 of ``e1_40_two`` and
``ca_40_one`` comes from the CI runs of ``scripts/bench.py`` (its coverage
build of the same bench). Seed 1 of ``e1_40_long`` and ``e5a_50_long``
comes from a trial build one commit before the bench hid the first core
edge from its memory model, which changes nothing in a run whose first
edge is idle.

32 of the 36 channels meet the target, with ratios of 0.83 to 1.22 and C/N0
errors of -1.01 to -0.03 dB, so the pooled run exits with 1 (and with 2
while seeds 4 to 16 of most points have no log). No ratio interval lies
wholly above 1.10, so none of the four misses is resolved:

* ``e5a_30_two_hrc`` at 1.145 (0.935 to 1.322) on eight segments. The
  early-minus-late channel of the same point, one of the two points that
  were to get more seeds, now passes with 0.891 (0.747 to 1.015).
* ``e5a_30_long_4ms`` at 1.216 (0.983 to 1.411), model RMSE 0.0307 chip.
* ``ca_30_one_1ms`` at 1.136 (0.896 to 1.333) on five seeds, model RMSE
  0.0241 chip.
* ``e1_40_one_hrc`` on C/N0 at -1.01 dB, where the model reads -0.69 dB.

C/N0 of 20 ms data dumps, which read -1.42 to -7.37 dB before the
estimator took the code periods inside each dump, now reads -0.56, -0.35
and -0.38 dB at 30, 40 and 50 dB-Hz, and the 2, 4 and 20 ms pilot dumps
read -0.03 to -0.89 dB. With the slower loop ``e1_30_one`` reads -0.80 and
-0.89 dB (-1.06 and -1.29 dB with the loop of 40 dumps). The E1-like
points still read 0.45 to 1.01 dB low at every level, and the model reads
0.2 to 0.35 dB less low, so most of that loss is shared by both receivers
and the rest is the carrier table below. The E1-like one-period points at 40
and 50 dB-Hz and the 1 ms data channels there keep the setting of the
earlier campaign, and on seeds 1 to 3 they give exactly its figures.

Tracing the misses
~~~~~~~~~~~~~~~~~~

The points that lay above 1.10 on their first seeds (``ca_30_one``,
``e1_40_long`` and ``e5a_30_long``) were run again on one seed each with
the double receiver's steps swapped for the hardware's. ``e1_40_long``
passes on three seeds. The hardware's figures do not
change, because the seed fixes its samples. With the hardware's carrier
table (``+dp_table``) the model's RMSE and C/N0 come close to the hardware's, and
the difference between the two receivers' code errors falls by a factor of
two to four. With the bit-exact loops (``+dp_fixed``) they do not move
towards it. So the loss is in the carrier wipe-off, not in the loop
arithmetic.

.. list-table:: Traced runs, ratio of hardware to model RMSE and model C/N0, measured by single runs of the bench with ``+dp_table`` and ``+dp_fixed``
   :header-rows: 1

   * - Channel, seed
     - Hardware RMSE (chip), C/N0 (dB-Hz)
     - Model as built
     - ``+dp_table``
     - ``+dp_fixed``
   * - ``ca_30_one_1ms``, 3
     - 0.02380, 29.65
     - 1.181, 29.93
     - 1.066, 29.65
     - 1.314, 29.88
   * - ``e1_40_long_eml``, 1
     - 0.01110, 39.01
     - 1.186, 39.25
     - 1.019, 39.01
     - 1.216, 39.28
   * - ``e1_40_long_hrc``, 1
     - 0.01218, 39.15
     - 1.071, 39.35
     - 1.003, 39.11
     - 0.992, 39.35
   * - ``e5a_30_long_4ms``, 1
     - 0.03670, 29.16
     - 1.339, 29.52
     - 0.912, 29.12
     - not run

The tracking core wipes the carrier with the table of eight phase sectors
and values 3 and 1 (tracking core specification, Replica and correlation).
Its efficiency against an exact wipe-off is ``|mean(c(phi) e^(-j phi))|^2 /
mean(|c|^2)`` = 0.945, a loss of 0.25 dB, and the traced runs read 0.24 to
0.40 dB. That loss is part of the hardware, so the points it pushes above
1.10 are misses. At 30 dB-Hz, about 0 dB per 1 ms dump, the squaring loss
of the discriminators makes the code jitter more sensitive to a small loss
of signal than at 40 dB-Hz, which is where the ratio suffers most. A table
with more phase sectors would recover most of the loss, but we have not
tried one.


.. list-table:: Pilot points, one period per dump, measured by ``make accuracy`` runs pooled with ``scripts/accuracy.py --logs``
   :header-rows: 1

   * - Point
     - Seeds
     - Segments
     - Hardware RMSE (chip)
     - Model RMSE (chip)
     - Ratio
     - 95% interval
     - Hardware minus model (chip RMS)
     - C/N0 (dB-Hz)
     - Model C/N0 (dB-Hz)
     - Reference (dB-Hz)
     - Error (dB)
     - Result
   * - ``e1_30_one_eml``
     - 1 to 3
     - 6
     - 0.01458
     - 0.01396
     - 1.045
     - 0.695 to 1.303
     - 0.00535
     - 29.20
     - 29.53
     - 30.00
     - -0.80
     - PASS
   * - ``e1_30_one_hrc``
     - 1 to 3
     - 6
     - 0.02312
     - 0.02799
     - 0.826
     - 0.577 to 1.016
     - 0.01530
     - 29.11
     - 29.32
     - 30.00
     - -0.89
     - PASS
   * - ``e1_30_two_eml``
     - 1 to 2
     - 4
     - 0.03083
     - 0.03440
     - 0.896
     - 0.677 to 1.072
     - 0.00592
     - 31.82
     - 32.05
     - 32.31
     - -0.49
     - PASS
   * - ``e1_30_two_hrc``
     - 1 to 2
     - 4
     - 0.03833
     - 0.04225
     - 0.907
     - 0.534 to 1.167
     - 0.01104
     - 31.57
     - 31.85
     - 32.22
     - -0.65
     - PASS
   * - ``e1_40_one_eml``
     - 1 to 3
     - 6
     - 0.01067
     - 0.01169
     - 0.913
     - 0.840 to 0.981
     - 0.00284
     - 39.14
     - 39.42
     - 40.00
     - -0.86
     - PASS
   * - ``e1_40_one_hrc``
     - 1 to 3
     - 6
     - 0.01280
     - 0.01551
     - 0.825
     - 0.655 to 0.966
     - 0.00815
     - 38.99
     - 39.31
     - 40.00
     - -1.01
     - FAIL
   * - ``e1_40_two_eml``
     - 1 to 3
     - 6
     - 0.03006
     - 0.03028
     - 0.993
     - 0.963 to 1.022
     - 0.00256
     - 41.87
     - 42.04
     - 42.32
     - -0.45
     - PASS
   * - ``e1_40_two_hrc``
     - 1 to 3
     - 6
     - 0.03202
     - 0.03120
     - 1.026
     - 0.983 to 1.068
     - 0.00362
     - 41.75
     - 42.03
     - 42.32
     - -0.56
     - PASS
   * - ``e1_50_one_eml``
     - 1 to 3
     - 6
     - 0.00425
     - 0.00419
     - 1.015
     - 0.946 to 1.079
     - 0.00076
     - 49.37
     - 49.57
     - 50.00
     - -0.63
     - PASS
   * - ``e1_50_one_hrc``
     - 1 to 3
     - 6
     - 0.00471
     - 0.00486
     - 0.969
     - 0.868 to 1.060
     - 0.00168
     - 49.37
     - 49.55
     - 50.00
     - -0.63
     - PASS
   * - ``e1_50_two_eml``
     - 1 to 3
     - 6
     - 0.03205
     - 0.03204
     - 1.001
     - 0.991 to 1.010
     - 0.00053
     - 51.56
     - 51.86
     - 52.29
     - -0.73
     - PASS
   * - ``e1_50_two_hrc``
     - 1 to 3
     - 6
     - 0.03219
     - 0.03219
     - 1.000
     - 0.982 to 1.017
     - 0.00098
     - 51.51
     - 51.86
     - 52.29
     - -0.78
     - PASS
   * - ``e5a_30_one_eml``
     - 1 to 2
     - 4
     - 0.02578
     - 0.02804
     - 0.919
     - 0.000 to 1.310
     - 0.01663
     - 29.72
     - 29.89
     - 30.00
     - -0.28
     - PASS
   * - ``e5a_30_one_hrc``
     - 1 to 2
     - 4
     - 0.04776
     - 0.05647
     - 0.846
     - 0.304 to 1.157
     - 0.06411
     - 29.38
     - 29.71
     - 30.00
     - -0.62
     - PASS
   * - ``e5a_30_two_eml``
     - 1 to 4
     - 8
     - 0.03448
     - 0.03869
     - 0.891
     - 0.747 to 1.015
     - 0.01065
     - 32.93
     - 33.10
     - 33.13
     - -0.20
     - PASS
   * - ``e5a_30_two_hrc``
     - 1 to 4
     - 8
     - 0.04540
     - 0.03965
     - 1.145
     - 0.935 to 1.322
     - 0.02916
     - 32.88
     - 33.11
     - 33.16
     - -0.28
     - FAIL
   * - ``e5a_40_one_eml``
     - 1 to 2
     - 4
     - 0.02573
     - 0.02523
     - 1.020
     - 0.791 to 1.207
     - 0.00811
     - 39.65
     - 39.87
     - 40.00
     - -0.35
     - PASS
   * - ``e5a_40_one_hrc``
     - 1 to 2
     - 4
     - 0.02826
     - 0.02764
     - 1.023
     - 0.676 to 1.278
     - 0.01497
     - 39.64
     - 39.89
     - 40.00
     - -0.36
     - PASS
   * - ``e5a_40_two_eml``
     - 1 to 2
     - 4
     - 0.03316
     - 0.03510
     - 0.945
     - 0.881 to 1.004
     - 0.00361
     - 42.94
     - 43.27
     - 43.13
     - -0.19
     - PASS
   * - ``e5a_40_two_hrc``
     - 1 to 2
     - 4
     - 0.03365
     - 0.03543
     - 0.950
     - 0.833 to 1.054
     - 0.00673
     - 42.92
     - 43.23
     - 43.14
     - -0.22
     - PASS
   * - ``e5a_50_one_eml``
     - 1 to 2
     - 4
     - 0.00761
     - 0.00729
     - 1.044
     - 0.971 to 1.111
     - 0.00197
     - 49.79
     - 50.07
     - 50.00
     - -0.21
     - PASS
   * - ``e5a_50_one_hrc``
     - 1 to 2
     - 4
     - 0.00951
     - 0.00891
     - 1.068
     - 0.922 to 1.195
     - 0.00253
     - 49.83
     - 50.10
     - 50.00
     - -0.17
     - PASS
   * - ``e5a_50_two_eml``
     - 1 to 2
     - 4
     - 0.03196
     - 0.03235
     - 0.988
     - 0.966 to 1.009
     - 0.00090
     - 52.72
     - 53.09
     - 53.13
     - -0.41
     - PASS
   * - ``e5a_50_two_hrc``
     - 1 to 2
     - 4
     - 0.03188
     - 0.03181
     - 1.002
     - 0.979 to 1.024
     - 0.00155
     - 52.74
     - 53.13
     - 53.13
     - -0.39
     - PASS

.. list-table:: Long-dump pilot points, measured by ``make accuracy`` runs pooled with ``scripts/accuracy.py --logs``
   :header-rows: 1

   * - Point
     - Seeds
     - Segments
     - Hardware RMSE (chip)
     - Model RMSE (chip)
     - Ratio
     - 95% interval
     - Hardware minus model (chip RMS)
     - C/N0 (dB-Hz)
     - Model C/N0 (dB-Hz)
     - Reference (dB-Hz)
     - Error (dB)
     - Result
   * - ``e1_40_long_eml``
     - 1 to 3
     - 6
     - 0.00977
     - 0.00909
     - 1.074
     - 0.890 to 1.231
     - 0.00231
     - 39.11
     - 39.35
     - 40.00
     - -0.89
     - PASS
   * - ``e1_40_long_hrc``
     - 1 to 3
     - 6
     - 0.01139
     - 0.01040
     - 1.095
     - 0.919 to 1.246
     - 0.00433
     - 39.14
     - 39.40
     - 40.00
     - -0.86
     - PASS
   * - ``e5a_30_long_2ms``
     - 1 to 4
     - 8
     - 0.02911
     - 0.03093
     - 0.941
     - 0.796 to 1.067
     - 0.01322
     - 29.97
     - 30.24
     - 30.00
     - -0.03
     - PASS
   * - ``e5a_30_long_4ms``
     - 1 to 4
     - 8
     - 0.03736
     - 0.03073
     - 1.216
     - 0.983 to 1.411
     - 0.02307
     - 29.81
     - 29.98
     - 30.00
     - -0.19
     - FAIL
   * - ``e5a_50_long_2ms``
     - 1 to 3
     - 6
     - 0.00709
     - 0.00687
     - 1.032
     - 0.966 to 1.094
     - 0.00182
     - 49.79
     - 50.20
     - 50.00
     - -0.21
     - PASS
   * - ``e5a_50_long_4ms``
     - 1 to 3
     - 6
     - 0.00734
     - 0.00698
     - 1.051
     - 0.943 to 1.148
     - 0.00159
     - 49.65
     - 49.96
     - 50.00
     - -0.35
     - PASS

.. list-table:: Data-only points, measured by ``make accuracy`` runs pooled with ``scripts/accuracy.py --logs``
   :header-rows: 1

   * - Point
     - Seeds
     - Segments
     - Hardware RMSE (chip)
     - Model RMSE (chip)
     - Ratio
     - 95% interval
     - Hardware minus model (chip RMS)
     - C/N0 (dB-Hz)
     - Model C/N0 (dB-Hz)
     - Reference (dB-Hz)
     - Error (dB)
     - Result
   * - ``ca_30_one_1ms``
     - 1 to 5
     - 10
     - 0.02740
     - 0.02413
     - 1.136
     - 0.896 to 1.333
     - 0.01375
     - 29.41
     - 29.67
     - 30.00
     - -0.59
     - FAIL
   * - ``ca_30_one_20ms``
     - 1 to 5
     - 10
     - 0.02449
     - 0.02405
     - 1.018
     - 0.912 to 1.114
     - 0.00673
     - 29.44
     - 29.72
     - 30.00
     - -0.56
     - PASS
   * - ``ca_40_one_1ms``
     - 1 to 3
     - 12
     - 0.01426
     - 0.01360
     - 1.048
     - 0.974 to 1.118
     - 0.00369
     - 39.47
     - 39.75
     - 40.00
     - -0.53
     - PASS
   * - ``ca_40_one_20ms``
     - 1 to 3
     - 6
     - 0.01254
     - 0.01253
     - 1.001
     - 0.873 to 1.114
     - 0.00317
     - 39.65
     - 39.89
     - 40.00
     - -0.35
     - PASS
   * - ``ca_50_one_1ms``
     - 1 to 3
     - 12
     - 0.00457
     - 0.00453
     - 1.010
     - 0.936 to 1.078
     - 0.00095
     - 49.57
     - 49.79
     - 50.00
     - -0.43
     - PASS
   * - ``ca_50_one_20ms``
     - 1 to 3
     - 6
     - 0.00351
     - 0.00357
     - 0.983
     - 0.896 to 1.062
     - 0.00063
     - 49.62
     - 49.88
     - 50.00
     - -0.38
     - PASS

What was not run
----------------

* Three seeds of every point. The Seeds column gives what each point got,
  and no point reached the sixteen seeds or the interval of 0.05 either
  side that ``e5a_30_two`` and ``ca_30_one`` were meant to get.
* The four-slice block. The bench runs one slice of twelve channels, and
  two of them track.
* The synchronizer's bit search. Data-only points take a host ``SYNC`` at
  the bit start, so mode ``BIT`` and its timing are not part of these
  figures (``track sync_bit`` covers them).
* The FLL, the third-order PLL, the second-order DLL, the dot-product
  discriminator and secondary codes.
* Traces with ``+dp_table`` and ``+dp_fixed`` beyond the four channels in
  the table above (so ``e5a_30_two_hrc`` was not traced), and the two
  options together.
