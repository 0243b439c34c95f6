FFT acquisition specification
=============================

The acquisition engine (``bz_acq``) searches a snapshot of the processed
sample stream for one code over a grid of Doppler bins and code phases. It
captures ``K`` periods of ``N`` samples at a lower acquisition rate, then for
every bin correlates each period with the code by FFT, adds the squared
magnitudes of the ``K`` periods into one ``N``-point accumulator and scans it
for peaks. The best four peaks, the grid mean and a pass test end the job, and
a job that passes can start a tracking channel on the peak by itself. This
page fixes the arithmetic exactly enough for a bit-exact model, along with
the registers, the timing and the interfaces between the modules. The rules
on registers of the interface specification (wait states, PSLVERR, byte
strobes) apply here too.

``N`` is ``Cfg.fft_points`` and ``K`` is ``Cfg.capture_periods`` of
``bz_pkg::bz_cfg_t``. ``N = 2^n`` is a power of four from 64 to 16,384, so
``S = n / 2`` radix-4 stages make one transform, and ``K`` is 1 to 4. The
default build has ``N`` = 16,384 and ``K`` = 4. All arithmetic is on two's
complement integers; ``>>>`` shifts right arithmetically (rounding down), and
``clamp(x, lo, hi)`` limits ``x`` to the range.

A job
-----

A job runs these steps in order:

1. Capture. Wait for the start sample, then decimate and store ``K * N``
   acquisition samples.
2. Code spectrum. If a cache entry holds the spectrum of the code named by
   ``CODE_TAG``, use it. Otherwise generate the code replica, transform it and
   store its conjugate in a cache entry.
3. Search. For every bin ``b`` from 0 to ``BIN_COUNT - 1``, and within it for
   every period ``k`` from 0 to ``K - 1``: pre-rotate period ``k``, transform
   it, multiply it by the shifted code spectrum, transform back, and add the
   squared magnitude into the accumulator. The last period of a bin feeds the
   peak scan as it is added.
4. Result. Merge the peak lists, form the mean and run the pass test.
5. Handoff, when enabled and the test passed.

The job then raises ``ACQ_DONE`` and leaves its result in the registers until
the next ``START``.

Capture
-------

The capture takes every processed sample beat (``bz_beat_t``, internal index,
4-bit I and Q and the ``after_break`` flag) that the sample input sends to the
block buffer, at most one per cycle. It never stalls the sample input.

Start and gaps
~~~~~~~~~~~~~~

With ``CAPTURE_CTRL.AT_INDEX`` clear the capture starts with the first beat
after the ``START`` write. With it set, the capture starts with the first beat
whose internal index is at or after ``CAPTURE_INDEX``. The internal index of
that first beat is ``I0``. Every later beat until the capture is full must
carry the index of the one before plus one and have ``after_break`` clear. A
beat that does not ends the job at once with ``RESULT`` = 3 (gap), and is not
taken.

The ``after_break`` flag marks the first beat after a break in the stream
(core reset, sample-domain reset or sample FIFO overflow, see the beat in the
interface specification). A sample-domain reset keeps the index contiguous,
so only the flag shows where it falls among the beats. Its time-lost event
leaves the sample input before the beats that were still in the blanker, and
a capture started by a ``START`` written between the two would otherwise
span the reset. The first beat taken, at ``I0``, can carry the flag, since
the capture then starts after the break, and flagged beats that arrive while
the capture waits for its start index are passed over like any other.

A time-lost event from the sample input means that the internal index no
longer counts real samples from then on. One that arrives while the capture
waits for its start sample or runs also ends the job with ``RESULT`` 3, since
a start index would no longer mark the intended moment and the capture would
no longer be one stretch of real time. A time-lost event in the same cycle as
the capture's last beat counts as after it. After the capture the event
matters only to the handoff (see Handoff): the peaks, ``START_INDEX`` and
the grid describe samples that were taken before the event, and
``START_INDEX`` is a reported index, which the host relates to real time
through the time base as it does for any record, so a job without handoff
ends as usual.

Mixer and decimation
~~~~~~~~~~~~~~~~~~~~

The capture keeps a mixer phase ``theta`` (32 bits), a decimation phase ``D``
(32 bits) and two sums ``SI``, ``SQ`` (20 bits, wrapping), all zero at
``I0``. For each beat, in index order::

    k      = theta[31:29]
    cos, sin from the carrier table of the tracking core specification
    Iw     = I * cos + Q * sin
    Qw     = Q * cos - I * sin
    SI     = SI + Iw
    SQ     = SQ + Qw
    theta' = theta + MIX_RATE                  modulo 2^32
    D'     = D + DEC_RATE                      modulo 2^32, carry out carry

If ``carry`` is set, or ``DEC_RATE`` is 0, the beat ends an acquisition sample:
``(SI, SQ)`` is requantized and stored, then both sums are cleared. So
``DEC_RATE`` is the acquisition rate over the sample rate times 2^32, and 0
stands for a ratio of one. The host keeps the ratio at or above 1/256 (at most
256 beats per acquisition sample), which holds the sums within 15 bits.

Requantization with ``s = CAPTURE_CTRL.REQ_SHIFT`` (0 to 15) gives the stored
4-bit sample::

    x = (S + 2^(s-1)) >>> s    for s > 0, else x = S
    x = clamp(x, -7, 7)

for I and Q alike. The stored samples never take -8, so a rotation never
overflows later. Acquisition sample ``j`` (0 to ``KN - 1``) belongs to period
``j / N`` as sample ``j mod N``.

Capture layout
~~~~~~~~~~~~~~

The FFT reads the capture eight samples per cycle in its lane order (see
Lanes). Sample ``j`` of a period therefore sits in lane ``lane(j)``, and the
capture RAM has eight banks of ``K * N / 32`` words of four samples (32 bits).
Four consecutive samples ``4w`` to ``4w + 3`` of a period share a lane and are
read in consecutive cycles, so they share a word, which the capture writes
once all four are in.
At the default size this is eight ``fakeram7_2048x39`` macros.

Code spectrum
-------------

Replica
~~~~~~~

The replica has one component, from either an LFSR pair or the tracking code
RAM (``CODE_CTRL.SOURCE_RAM``). A code state of chip ``m`` (14 bits) and
fraction ``f`` (40 bits) starts at 0, 0. For each acquisition sample ``j``
from 0 to ``N - 1``::

    v      = code(m) * sub(f[39:35])
    c[j]   = (65536 * v, 0)
    f'     = f + CODE_RATE                     modulo 2^40, carry out carry
    m'     = m + carry, and 0 if m + carry = CODE_LENGTH

``code(m)`` and ``sub(u)`` map bit 0 to +1 and bit 1 to -1. ``sub(u)`` is bit
``u`` of ``CODE_SUBCARRIER``. For an LFSR source, ``code(m)`` is defined as for
an LFSR component in the tracking core specification (Replica and
correlation), with the registers reloaded from ``CODE_LFSR_INIT`` whenever
``m`` returns to 0, so the sequence restarts every code period. For a RAM
source, ``code(m)`` is bit ``CODE_RAM_BASE + m`` of channel
``CODE_CTRL.CHANNEL``'s code RAM, modulo the code RAM's size (8,192 chips in
the default build). It is read as 32-bit words through the code read port
(word ``a`` holds chips ``32a`` to ``32a + 31``, bit ``i`` is chip
``32a + i``).

``CODE_RATE`` (``ACQ_CODE_RATE_HI`` and ``ACQ_CODE_RATE_LO``) is in chips per
acquisition sample times 2^40 and must be below 2^39, half a chip per sample
(see Status codes). The two registers carry
the ``ACQ_`` prefix because the tracking channels already have a
``CODE_RATE_LO`` and a ``CODE_RATE_HI``. The correlation is circular, so the host picks the acquisition rate and
``CODE_RATE`` such that ``N`` samples hold a whole number of code periods. For
example, GPS C/A with ``N`` = 16,384 over 1 ms gives 16.384 Msps and
``CODE_RATE`` = 1023 / 16384 times 2^40.

A code of more than ``N / 2`` chips cannot be searched over whole periods,
because its rate would reach half a chip per sample. The E5a code of 10,230
chips, for example, needs more than 20,460 samples per period, more than the
largest ``N``. Such a code is searched by sections only. ``CODE_LENGTH``
keeps the full length, which the handoff needs, and the replica above holds
chips 0 to ``N * CODE_RATE / 2^40`` of it. A period that starts at
acquisition sample ``tau`` then matches the replica only from ``tau`` to
``N - 1``, so its peak keeps a fraction ``(N - tau) / N`` of the signal's
amplitude. The host therefore places the capture (``CAPTURE_CTRL.AT_INDEX``)
shortly before a period begins, from a coarse time it already has. For
example, with ``N`` = 1,024 at 20.48 Msps (0.4995 chips per sample) and a
capture 40 samples ahead of chip 0, the replica holds the first 512 chips and
the peak at ``tau`` = 40 keeps 96 % of the amplitude. A search over a whole
E5a period is not supported, and a cold E5a search without a coarse time
would need a longer transform.

Transform and conjugation
~~~~~~~~~~~~~~~~~~~~~~~~~

The replica goes through the forward transform below. Each output point
``(Xr, Xi)`` is stored conjugated as ``Cc[k] = (Xr, -Xi)``, 18 bits each.

Cache
~~~~~

Two entries each hold one conjugate spectrum, a 16-bit tag, a valid bit, and
the ``CODE_LENGTH`` and ``CODE_RATE`` that were in the registers when the entry
was filled. A job hits when a valid entry's tag equals ``CODE_TAG``, and a hit runs no code
transform. On a miss the job fills an invalid entry (entry 0 first), or else
the entry not used by the last job that reached the code spectrum step, and
tags it with ``CODE_TAG``. Jobs that ended before that step change nothing
here, and after a reset the choice starts at entry 0. The
entry becomes valid when its transform ends. A job that ends before that
leaves it invalid. ``ACQ_STATUS`` reports the hit and the entry used.

An entry is cleared (made invalid) by:

* a write to ``CACHE_CTRL`` with its bit set;
* a write to any of ``CODE_CTRL``, ``CODE_RAM_BASE``, ``CODE_LFSR_TAPS``,
  ``CODE_LFSR_INIT``, ``CODE_LFSR_STAGES``, ``CODE_SUBCARRIER``,
  ``ACQ_CODE_RATE_LO`` or ``ACQ_CODE_RATE_HI``, when the entry's tag equals
  ``CODE_TAG`` at that moment;
* a core reset.

A write to ``CODE_TAG`` clears nothing. The host therefore writes the tag
first and then the code registers, and can go back to a cached code by
writing its tag alone. The code registers then still hold the last code
written, so a job that hits takes ``CODE_LENGTH`` and ``CODE_RATE`` for its
handoff from the entry and never from the registers. For example, with GPS
C/A in entry 0 and a 10,230-chip code written since, going back to C/A by its
tag hands off modulo 1,023 chips. A job that misses fills the entry from the
registers, so there the two agree. The unit cannot see writes to the tracking code RAM,
so after changing the code RAM behind a RAM-sourced entry the host clears
that entry through ``CACHE_CTRL``.

FFT engine
----------

The engine (``bz_acq_fft``) computes one ``N``-point transform per job,
forward or inverse, two radix-4 butterflies per cycle. It scales every stage
by 1/4, so a forward transform gives ``X[k] = (1/N) sum x[j] e^(-2 pi i jk/N)``
and an inverse one ``x[j] = (1/N) sum X[k] e^(+2 pi i jk/N)``, both up to
rounding. Input and output are in natural order.

Stages
~~~~~~

We use the Stockham autosort form of the decimation-in-frequency algorithm.
Stage ``t`` (0 to ``S - 1``) reads buffer ``x`` and writes buffer ``y``, with
``s = 4^t`` and ``m = N / 4^(t+1)``. Butterfly ``d`` (0 to ``N/4 - 1``) splits
as ``q = d mod s`` and ``p = d / s``, reads ``a_c = x[d + c N/4]`` for ``c`` =
0 to 3 and writes ``y[q + s (4p + c)]``::

    t0 = a0 + a2      t1 = a0 - a2
    t2 = a1 + a3      t3 = a1 - a3
    u  = -j t3        (forward), +j t3 (inverse), so -j (xr, xi) = (xi, -xr)
    y0 = t0 + t2      y1 = t1 + u
    y2 = t0 - t2      y3 = t1 - u
    z_c = (y_c + 2) >>> 2                     each of I and Q
    out_c = cmul(z_c, W(c p s))

``cmul`` multiplies two complex values of 18 bits each and rounds::

    re = (ar * br - ai * bi + 2^15) >>> 16
    im = (ar * bi + ai * br + 2^15) >>> 16

The exponent ``e = c p s`` is below ``3N/4``. In the last stage ``p`` = 0, so
its twiddles are exactly 1 and its outputs are the ``z_c`` themselves.

Scaling and range
~~~~~~~~~~~~~~~~~

Every input to a transform has I and Q within -65,536 to 65,536, so its
modulus is below 92,682. A stage sums four inputs and divides by four, and a
twiddle has a modulus below 1.00002, so with its two roundings a stage adds
at most four units to the largest modulus. Every point of every stage
therefore fits 18 bits signed and no stage saturates. Points are
18-bit I and Q throughout (36 bits).

Twiddles
~~~~~~~~

``W(e)`` is ``e^(-2 pi i e/N)`` for the forward transform and its conjugate for
the inverse. It is built from two constant tables for 16,384 points and one
``cmul``, never from an ``N``-entry table. Let ``E = e * 16384 / N`` (14
bits), octant ``o = E[13:11]``, ``r = E[10:0]``, ``r' = 2048 - r`` if ``o`` is
odd, else ``r``, and split ``r' = 64 a + b`` (``a`` from 0 to 32, ``b`` from 0
to 63). With::

    A[a] = (round(65536 cos(2 pi 64a / 16384)), round(65536 sin(2 pi 64a / 16384)))
    B[b] = (round(65536 cos(2 pi b / 16384)),   round(65536 sin(2 pi b / 16384)))
    (co, si) = cmul(A[a], B[b])

where ``round`` takes the nearest integer (no table value lies within 0.0007
of a half, so double precision gives them exactly),
the cosine and sine of ``2 pi E / 16384`` are:

.. list-table::
   :header-rows: 1

   * - ``o``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cosine
     - co
     - si
     - -si
     - -co
     - -co
     - -si
     - si
     - co
   * - sine
     - si
     - co
     - co
     - si
     - -si
     - -co
     - -co
     - -si

and ``W(e)`` = (cosine, -sine) forward, (cosine, sine) inverse. For example
``A[32]`` = (46341, 46341), ``B[1]`` = (65536, 25) and ``W(0)`` = (65536, 0).
Components never exceed 65,536, so they fit 18 bits.

Lanes and banks
~~~~~~~~~~~~~~~

Each cycle the engine runs butterflies ``d0`` and ``d1 = d0 + N/16``, with
``d0`` taking the values whose bit ``n - 4`` is 0 in increasing order, the
same in every stage. The eight points of a cycle travel in lanes
``l = 2c + b`` for butterfly ``d_b`` and input or output ``c``. At the first
stage's read and the last stage's write, lane ``l`` carries index
``d0 + b N/16 + c N/4``, which gives every index a fixed lane::

    lane(i)      = 2 * i[n-1:n-2] + i[n-4]
    lane_addr(i) = {i[n-3], i[n-5:0]}          (n - 3 bits)

Within a lane the indices come in increasing order, and ``i``, ``i + 1`` (for
even ``i``) come in consecutive cycles. The capture, the cache and the
accumulator are banked by ``lane`` and addressed by ``lane_addr`` (capture and
accumulator words extend it with the period or the word packing).

Each of the engine's two buffers is eight one-port banks of ``N/8`` points
(36 bits). Index ``i`` is held in bank ``bank(i)`` at ``bank_addr(i)``::

    bank(i)[1:0] = i[1:0] xor i[3:2] xor ... xor i[n-1:n-2]
    bank(i)[2]   = i[n-1] xor i[n-2]
    bank_addr(i) = {i[n-1], i[n-3:2]}

The four indices of a butterfly differ in one base-4 digit, which sets the
low two bank bits, and the two butterflies of a cycle differ in bit ``n - 4``
when reading and in bit ``n - 2`` or ``n - 4`` when writing, which the bank
bits also separate. So the eight reads of a cycle hit eight banks, and so do
the eight writes, in every stage. Reads go to one buffer and writes to the
other, and the buffers swap every stage. At the default size each buffer is
eight ``fakeram7_2048x39`` macros.

Search
------

Bins
~~~~

Bin ``b`` (0 to ``BIN_COUNT - 1``, at most 41) has the rate, in cycles per
acquisition sample times 2^32::

    f_b = BIN_CENTER + (b - floor(BIN_COUNT / 2)) * BIN_STEP      modulo 2^32

It splits into a whole number of bins ``M_b = f_b[31:32-n]`` (the rotation,
``n`` bits) and the residual ``r_b = f_b[31-n:0]`` below one bin.

Pre-rotation
~~~~~~~~~~~~

Sample ``j`` (0 to ``N - 1``) of period ``k`` with stored values ``(I, Q)``
enters the forward transform as::

    phi = r_b * j                              (below 2^32)
    h   = phi[31:26]
    xr  = I * CR[h] + Q * SR[h]
    xi  = Q * CR[h] - I * SR[h]
    CR[h] = round(4096 cos(2 pi h / 64)),  SR[h] = round(4096 sin(2 pi h / 64))

The phase restarts at 0 in every period, which the non-coherent sum allows.
The values stay within 40,544, inside the transform's input range.

Product and inverse
~~~~~~~~~~~~~~~~~~~

The forward transform's output ``X[k]`` is multiplied by the cached conjugate
spectrum shifted by the bin rotation, with ``s = SEARCH_CTRL.PROD_SHIFT``::

    C  = Cc[(k - M_b) mod N]
    vr = Xr * Cr - Xi * Ci
    vi = Xr * Ci + Xi * Cr
    P  = clamp((v + 2^(s-1)) >>> s, -65536, 65536)    for v = vr, vi (v itself for s = 0)

``P`` goes through the inverse transform, giving ``y[tau]``. A signal whose
code period starts at acquisition sample ``tau`` of the period peaks at
``y[tau]``.

Power and accumulator
~~~~~~~~~~~~~~~~~~~~~

With ``g = SEARCH_CTRL.POWER_SHIFT``::

    pw      = (yr * yr + yi * yi) >> g
    acc[tau] = min(pw, 2^32 - 1)               in period 0
    acc[tau] = min(acc[tau] + pw, 2^32 - 1)    in later periods

The accumulator holds ``N`` values of 32 bits in eight banks by lane, and
takes eight read-modify-writes per cycle. Because ``tau`` and ``tau + 1`` (for
even ``tau``) arrive in one lane in consecutive cycles, a bank word can hold
both, read in one cycle and written in the next, so a one-port bank serves
its lane at full rate. It is cleared by period 0 of every bin, so the final
values of a bin are those after period ``K - 1``.

Peaks
-----

Order and exclusion
~~~~~~~~~~~~~~~~~~~

A grid point is ``(value, tau, bin)`` with the bin's final accumulator value.
Point ``a`` is better than point ``b`` if its value is larger, or the values
are equal and its ``tau`` is lower, or both are equal and its bin is lower.
Points ``a`` and ``b`` (code phases ``ta``, ``tb``, bins ``ba``, ``bb``)
conflict when both::

    min((ta - tb) mod N, (tb - ta) mod N) <= EXCLUSION.CODE
    |ba - bb|                             <= EXCLUSION.BINS

A list holds at most four points, best first, no two in conflict. A point
``p`` is inserted as follows. If an entry conflicts with ``p`` and is better,
``p`` is dropped. Otherwise every entry that conflicts with ``p`` is removed,
``p`` is placed by order, and the list keeps its best four.

Lane lists and merge
~~~~~~~~~~~~~~~~~~~~

Each lane keeps its own list, empty at the job's start. The final values of
every bin enter their lane's list as they are written, bins in increasing
order and within a bin ``tau`` in increasing order (the lane order above), so
the scan takes eight points per cycle and adds no pass. When the last bin is
done, the eight lane lists are inserted, lane 0 first and each from its best
entry, into a new list, which is the result. Note that the lists can lose a
point that a search over the whole grid would report, namely one in conflict
only with a point that a better one later removed.

Peak ``k`` of the result (0 to 3) is reported with value, ``tau`` and bin,
and a valid bit clear when the list holds fewer than ``k + 1`` points. A
missing peak counts as value 0.

Mean and pass test
~~~~~~~~~~~~~~~~~~

``SUM`` adds the final values of all ``BIN_COUNT * N`` grid points (64 bits),
and ``GRID_MEAN = floor((SUM >> n) / BIN_COUNT)``, formed by a sequential
divider. With ``p1``, ``p2`` the values of peaks 0 and 1 and ratios in units
of 1/256, the job passes when::

    256 * p1 > PEAK_RATIO * p2
    256 * p1 * N * BIN_COUNT > MEAN_RATIO * SUM

both compared by multiplication. For a BOC code the side peaks of the
correlation sit half a chip from the main one. With ``EXCLUSION.CODE`` below
half a chip they are reported among the four peaks, and the first test then
rejects a grid whose best peak is not clearly above a side peak (for
SinBOC(1,1) the side peaks carry about a quarter of the main peak's power).

Handoff
-------

When the job passes and ``HO_CTRL.ENABLE`` is set, the unit sends one
``START`` for channel ``HO_CTRL.CHANNEL`` on its handoff port. The top feeds
it into the scheduler's command path, where it acts exactly like a host
``START`` with the channel's other shadow settings (tracking core
specification, Commands and channel registers). The fields are computed from
peak 0 (``tau``, bin ``b``) as follows.

Target block. With ``B`` the current block number at the input ``block_i``
when the result is ready, ``T = B + max(HO_CTRL.LEAD, 4)``.

Carrier rate, in cycles per sample times 2^32, with ``R = DEC_RATE`` (or 2^32
when ``DEC_RATE`` is 0)::

    carrier = MIX_RATE + ((f_b * R) >>> 32)     modulo 2^32, f_b signed

Code rate, in chips per sample times 2^40::

    doppler = carrier - HO_CARRIER_IF           signed, modulo 2^32
    code_rate = HO_CODE_RATE + ((doppler * HO_AID_RATIO) >>> 15)   modulo 2^40

Code phase. The code period starts at acquisition sample ``tau`` of the
capture. Each acquisition sample is the mean of the ``R`` beats it spans, so
the peak stands for the middle of those beats, and the period starts
``(tau + 1/2) R - 1/2`` beats after ``I0``. Up to the target block the code
advances at the handoff ``code_rate`` above, and ``R`` times that rate is the
acquisition ``CODE_RATE``. With ``L`` and ``CODE_RATE`` the code length and
acquisition code rate kept with the cache entry that the job used (see
Cache), ``Mod = L * 2^40`` and ``delta = 64 T - I0``, the phase at the target
block (chips times 2^40) is::

    A = (((2 delta + 1) * code_rate) >> 1) mod Mod
    B = (((2 tau + 1) * CODE_RATE) >> 1) mod Mod
    P = (A - B) mod Mod
    code_chip     = P >> 40                   (below L)
    code_fraction = P[39:8]

For example, with two beats per acquisition sample the period starts half a
beat into sample ``tau``, and counting from its first beat would put the
replica half a beat (0.06 chip at 0.12 chips per beat) ahead of the signal.
With one beat per sample the two half terms differ only by the Doppler part
of ``code_rate``, a few millionths of a chip.

The products are formed by a sequential multiplier and the remainders by
sequential subtraction, with no divide operator. A ``delta`` of 2^32 or more
is not sent and ends the job as late.

The handoff counts ``delta`` in internal indices, which match real time only
while no time is lost. A time-lost event on the sample input in any cycle
after the capture, up to the cycle before the ``START`` is first offered on
the handoff port (``handoff_valid_o`` high), therefore ends the job with
``RESULT`` 3 instead of the ``START``, once the search is done. Its search
results are reported as for a job that passed. An event once the ``START`` is
offered comes too late to withdraw it, and reaches the tracking channel
through the tracking core like any other time loss.

Once the ``START`` is pending in the scheduler, time lost before its target
block is handled there. The scheduler refuses the ``START`` when the first
block of a ``time_lost`` descriptor lies before its target (tracking core
specification, Time lost and pending starts), and the job ends with
``RESULT`` 9. This holds for every event that comes more than 57 cycles
after the channel window sends the ``START`` on the command path, which is
154 cycles after the ``START`` is taken on the handoff port
(``handoff_valid_o`` and ``handoff_ready_i`` high) when the window's read
port is free (see Handoff into the command path). An event from the cycle
the ``START`` is first offered up to then can reach the scheduler before the
``START`` is pending, and the ``START`` then applies. When the descriptor's
first block is the target block itself, the ``START`` applies and the channel
stops at once, which is reported as late (``RESULT`` 6).

The port is valid/ready. The scheduler's answer comes back on the result
input as applied, late, busy or lost, with the meaning of ``LAST_RESULT`` 1,
2, 3 and 6 of a host ``START``, and the job ends when it arrives. An
``ABORT`` can also end it (see Abort during a handoff).

LFSR states
~~~~~~~~~~~

A tracking ``START`` of a channel with an LFSR component needs
``DATA_LFSR_STATE`` and ``PILOT_LFSR_STATE`` to hold the register states
for chip ``CODE_CHIP - 2`` (tracking core specification, Settled details),
which the host cannot know in advance. The handoff path therefore forms both
states itself and writes them with the other fields. The chip is known only
at the end of the arithmetic above, so the states are formed after the
channel window has taken the ``START`` and before it sends it on, inside the
lead (see Handoff into the command path). They come from the channel's own
shadows as the window reads them after the take: ``CODE_LENGTH``,
``DATA_LFSR_TAPS``, ``DATA_LFSR_INIT``, ``PILOT_LFSR_TAPS``,
``PILOT_LFSR_INIT`` and ``LFSR_STAGES``. The engine's ``CODE_LFSR_*``
registers play no part.

With ``L`` the channel's ``CODE_LENGTH`` and ``c`` the handoff's
``code_chip``, the chip of the states is::

    q = c - 2          if c >= 2
    q = c + L - 2      otherwise, modulo 2^14

For each component, each register of its pair is loaded with its initial
state masked to its stages and stepped ``q`` times as the tracking core
specification defines (Replica and correlation), with no reload at the end
of a code period. Register A gives bits [15:0] of the state word and
register B bits [31:16]. Both words are written whatever ``CODE.DATA_LFSR``
and ``CODE.PILOT_LFSR`` say, since the tracking core does not use the state
of a RAM component. The host keeps the channel's ``CODE_LENGTH`` equal to
the length of the code searched, so ``c`` is below ``L`` and ``q`` is
``(c - 2) mod L`` as the tracking core expects. The block does not check
this. For example, a 10,230-chip
E5a code handed off at ``code_chip`` 1 gets the states after 10,229 steps,
and one at ``code_chip`` 5,000 the states after 4,998.

Stepping a pair up to 16,382 times does not fit the lead at a rate that
meets 600 MHz, so ``bz_acq_lfsr_jump`` jumps ahead. One step of a register
of ``a`` stages is a product with its companion matrix ``M``, whose
characteristic polynomial is::

    p(x) = x^a + sum over j < a of taps[j] * x^(a-1-j)

By the Cayley-Hamilton theorem ``M^q = r(M)`` with ``r(x) = x^q mod p(x)``
over GF(2), so the state after ``q`` steps is the sum of ``r_i * M^i * s0``
over the coefficients of ``r``. The unit forms ``r`` by square-and-multiply
over the 14 bits of ``q``, each square as a Horner product of four
coefficients per cycle, and then the state by Horner's rule
(``v = M v + r_i s0`` for ``i`` from 15 down to 0) two steps per cycle, so
no path holds more than two parity trees. The four registers of the two
pairs run side by side, and the states are ready 80 cycles after the unit
starts.

Abort during a handoff
~~~~~~~~~~~~~~~~~~~~~~

An ``ABORT`` in the handoff phase ends the job, and clears ``BUSY``, within
48 cycles of the ``ABORT`` write, with a result that says whether a
``START`` can still apply:

.. list-table::
   :header-rows: 1

   * - ``START`` at the ``ABORT``
     - Outcome
   * - not yet offered (arithmetic running)
     - the arithmetic stops and the job ends with ``RESULT`` 4 once its sequential units are idle
   * - offered and not taken
     - the engine withdraws it (``handoff_valid_o`` falls in the next cycle), and the job ends with ``RESULT`` 4
   * - taken and not yet answered
     - the engine raises ``handoff_cancel_o`` and the job ends on the window's answer: withdrawn (``RESULT`` 4) if the window had not begun its shadow writes, so that nothing was written or sent, and pending (``RESULT`` 10) if the ``START`` is already with the scheduler

Both outcomes of a taken ``START`` are defined in Handoff into the command
path. An ``ABORT`` written in the cycle the window takes the ``START``
counts as after the take. When the window's answer arrives in the cycle of
the ``ABORT`` write, or answers the cancel with the scheduler's outcome
because the ``START`` resolved first, that answer ends the job as usual
(``RESULT`` 5, 6, 7 or 9) and the ``ABORT`` has no further effect.

``RESULT`` 10 means that the ``START`` is pending in the scheduler with the
shadows the handoff wrote and can still apply. The engine no longer follows
it, and the channel's ``STATUS`` shows its outcome as for a host ``START``.
A job whose ``START`` never resolves, because the sample stream stopped
before the target block, is ended this way, and the next job runs as usual.

Status codes
------------

.. list-table::
   :header-rows: 1

   * - ``RESULT``
     - Meaning
   * - 0
     - no job has ended since reset
   * - 1
     - passed, no handoff requested
   * - 2
     - failed the pass test
   * - 3
     - gap or time lost during the capture, or time lost before a handoff ``START`` was offered
   * - 4
     - aborted by the host, no handoff ``START`` sent
   * - 5
     - passed, handoff applied
   * - 6
     - passed, handoff late (target block already passed, or ``delta`` too large)
   * - 7
     - passed, handoff rejected because the channel had a command pending
   * - 8
     - bad configuration (see below)
   * - 9
     - passed, handoff ``START`` refused by the scheduler because time was lost before its target block
   * - 10
     - passed, aborted after the handoff ``START`` was sent, which stays pending in the scheduler and can still apply

A bad configuration is found at ``START``. The job then ends in the same
cycle with ``RESULT`` 8 and ``ACQ_DONE``, without a capture. The check reads
the registers as they are at ``START``, whatever the cache holds, and refuses
a job when any of these holds:

.. list-table::
   :header-rows: 1

   * - Setting
     - Refused when
   * - ``SEARCH_CTRL.BIN_COUNT``
     - 0, or above 41
   * - ``CODE_CTRL.CODE_LENGTH``
     - 0
   * - ``ACQ_CODE_RATE_HI``
     - bit 7 (code rate bit 39) set
   * - ``CODE_CTRL.CHANNEL``
     - ``SOURCE_RAM`` set and the channel is not below the build's channel count
   * - ``HO_CTRL.CHANNEL``
     - ``ENABLE`` set and the channel is not below the build's channel count
   * - ``HO_CODE_RATE_HI``
     - ``HO_CTRL.ENABLE`` set and bit 7 (code rate bit 39) set

The channel count is ``Cfg.num_slices * Cfg.chans_per_slice``, 48 in the
default build. The top level relies on this check, since the code read port
and the channel window serve only existing channels. A handoff whose
``delta`` is negative (the target block lies before ``I0``) is late, with
``RESULT`` 6.

Registers
---------

The registers occupy 0x00500 to 0x005FF. Configuration registers (RW) are
reset to 0. A write to a configuration register, to ``CODE_TAG`` or to
``CACHE_CTRL`` while ``ACQ_STATUS.BUSY`` is set ends with PSLVERR and changes
nothing, as does a ``START`` while busy. Result registers hold their values
from the end of a job until the next ``START``. Unlisted addresses answer
PSLVERR.

``ABORT`` stops every step at once and ends the job with ``RESULT`` 4, but
``BUSY`` stays set until the engine has finished its running transform and
no code word is in flight. In the handoff phase it ends the job within 48
cycles, with ``RESULT`` 4 or 10 as Abort during a handoff describes.
``START`` and ``ABORT`` written together while idle start a job,
and while busy they end with PSLVERR and abort nothing. ``CACHE_HIT`` and
``CACHE_ENTRY`` change when the code spectrum is ready, the peak, grid and
mean registers when a search completes, the ``SENT_*`` registers when a
``START`` is taken and ``START_INDEX`` when the first beat is taken. A job
that ends otherwise leaves them as they were.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x500
     - ``ACQ_COMMAND``
     - WO
     - [0] START, [1] ABORT (ends a running job, no effect when idle, see below)
   * - 0x504
     - ``ACQ_STATUS``
     - RO
     - [0] BUSY, [3:1] PHASE (0 idle, 1 waiting for the start sample, 2 capture, 3 code spectrum, 4 search, 5 result, 6 handoff), [7:4] RESULT, [8] CACHE_HIT, [9] CACHE_ENTRY
   * - 0x508
     - ``CAPTURE_CTRL``
     - RW
     - [0] AT_INDEX, [7:4] REQ_SHIFT
   * - 0x50C
     - ``CAPTURE_INDEX_LO``
     - RW
     - internal index of the start sample, bits [31:0]
   * - 0x510
     - ``CAPTURE_INDEX_HI``
     - RW
     - bits [63:32]
   * - 0x514
     - ``MIX_RATE``
     - RW
     - signed, cycles per sample times 2^32
   * - 0x518
     - ``DEC_RATE``
     - RW
     - acquisition rate over sample rate times 2^32, 0 for one
   * - 0x51C
     - ``BIN_CENTER``
     - RW
     - signed, cycles per acquisition sample times 2^32
   * - 0x520
     - ``BIN_STEP``
     - RW
     - signed, same unit
   * - 0x524
     - ``SEARCH_CTRL``
     - RW
     - [5:0] BIN_COUNT, [12:8] PROD_SHIFT, [19:16] POWER_SHIFT
   * - 0x528
     - ``EXCLUSION``
     - RW
     - [13:0] CODE (acquisition samples), [21:16] BINS
   * - 0x52C
     - ``THRESHOLD``
     - RW
     - [15:0] PEAK_RATIO, [31:16] MEAN_RATIO, both in units of 1/256
   * - 0x530
     - ``CODE_CTRL``
     - RW
     - [13:0] CODE_LENGTH, [16] SOURCE_RAM, [29:24] CHANNEL
   * - 0x534
     - ``CODE_RAM_BASE``
     - RW
     - [12:0] chip address of chip 0
   * - 0x538
     - ``CODE_LFSR_TAPS``
     - RW
     - [15:0] register A, [31:16] register B
   * - 0x53C
     - ``CODE_LFSR_INIT``
     - RW
     - [15:0] register A, [31:16] register B
   * - 0x540
     - ``CODE_LFSR_STAGES``
     - RW
     - stages minus one: [3:0] A, [7:4] B
   * - 0x544
     - ``CODE_SUBCARRIER``
     - RW
     - 32-entry pattern, bit ``u`` for entry ``u``
   * - 0x548
     - ``ACQ_CODE_RATE_LO``
     - RW
     - chips per acquisition sample times 2^40, bits [31:0]
   * - 0x54C
     - ``ACQ_CODE_RATE_HI``
     - RW
     - [7:0] bits [39:32]
   * - 0x550
     - ``CODE_TAG``
     - RW
     - [15:0] tag of the code to search
   * - 0x554
     - ``CACHE_CTRL``
     - WO
     - [0] clear entry 0, [1] clear entry 1
   * - 0x558
     - ``CACHE_STATUS``
     - RO
     - [0] VALID_0, [1] VALID_1
   * - 0x55C
     - ``CACHE_TAGS``
     - RO
     - [15:0] TAG_0, [31:16] TAG_1
   * - 0x560
     - ``HO_CTRL``
     - RW
     - [0] ENABLE, [13:8] CHANNEL, [23:16] LEAD (blocks)
   * - 0x564
     - ``HO_CARRIER_IF``
     - RW
     - signed carrier rate of zero Doppler, cycles per sample times 2^32
   * - 0x568
     - ``HO_CODE_RATE_LO``
     - RW
     - code rate at zero Doppler, chips per sample times 2^40, bits [31:0]
   * - 0x56C
     - ``HO_CODE_RATE_HI``
     - RW
     - [7:0] bits [39:32]
   * - 0x570
     - ``HO_AID_RATIO``
     - RW
     - [17:0] code to carrier frequency ratio times 2^23
   * - 0x580
     - ``START_INDEX_LO``
     - RO
     - reported index of ``I0``, bits [31:0]
   * - 0x584
     - ``START_INDEX_HI``
     - RO
     - bits [63:32]
   * - 0x588
     - ``GRID_MEAN``
     - RO
     - mean of the grid
   * - 0x58C
     - ``SEARCH_CYCLES``
     - RO
     - cycles from the end of the capture to the result, saturating
   * - 0x590 + 8k
     - ``PEAK_VALUE[k]``
     - RO
     - k = 0 to 3
   * - 0x594 + 8k
     - ``PEAK_POS[k]``
     - RO
     - [13:0] TAU, [21:16] BIN, [31] VALID
   * - 0x5B0
     - ``SENT_TARGET``
     - RO
     - target block of the last handoff, low 32 bits
   * - 0x5B4
     - ``SENT_CARRIER``
     - RO
     - its carrier rate
   * - 0x5B8
     - ``SENT_CODE_RATE_LO``
     - RO
     - its code rate, bits [31:0]
   * - 0x5BC
     - ``SENT_CODE_RATE_HI``
     - RO
     - [7:0] bits [39:32]
   * - 0x5C0
     - ``SENT_CODE_CHIP``
     - RO
     - [13:0] its code chip
   * - 0x5C4
     - ``SENT_CODE_FRACTION``
     - RO
     - its code fraction bits [39:8]
   * - 0x5C8
     - ``GRID_SUM_LO``
     - RO
     - ``SUM`` bits [31:0]
   * - 0x5CC
     - ``GRID_SUM_HI``
     - RO
     - bits [63:32]

``START_INDEX`` takes the reported index as the records do (Measurement latch
and record DMA specification, Reported index). New ``IRQ_STATUS`` bit: 16
``ACQ_DONE``, raised when a job ends with any result.

Timing
------

The engine issues one butterfly pair per cycle and lets every stage drain
for 12 cycles before the next one reads, so a transform takes::

    T = S * (N/8 + 12) + Lp + (Ld - 2 if load) + (1 if writeback)

cycles from the cycle its job is taken to ``done_o``, where ``Ld`` and
``Lp`` are the load and post latencies. At the default size with both
latencies at 4, a search period (forward with load and writeback, inverse
with neither) takes 14,427 + 14,424 = 28,851 cycles, a bin of four periods
about 115,400 and 41 bins about 4,732,000. A code miss adds ``2N`` cycles of
replica (the 40-bit code phase add is split over two cycles), plus the code
word fetches of a RAM source with one word in flight, and one transform,
about 47,000 cycles in all, and the result and handoff
arithmetic a few hundred. A job of 41 bins at 16,384 points therefore
completes in under six million cycles from the end of its capture, which
``SEARCH_CYCLES`` reports from the cycle after the capture's last write to
the peak result, without the handoff. The capture itself lasts ``K * N`` acquisition
samples of real time (4 ms in the C/A example above), which no design of the
search can shorten.

The handoff arithmetic runs one step at a time. Its products are formed by
shift-and-add, one multiplier bit per cycle, and its remainders by
shift-and-subtract, one quotient bit per cycle. From the cycle the peak result
is ready to the first cycle the ``START`` is offered on the handoff port it
takes::

    142 + |b - floor(BIN_COUNT / 2)|       cycles, 34 fewer when DEC_RATE is 0

so at most 162 cycles, where ``b`` is the bin of peak 0. The bins are stepped
one per cycle from the centre bin, and the carrier product (32 cycles plus
two to start and finish) is skipped when ``DEC_RATE`` is 0. The lead of at
least four blocks is 256 samples, which is 2,048 cycles at 75 Msps, so the
arithmetic and the window's 97 cycles before it sends the ``START`` (see
Handoff into the command path) take about an eighth of it.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``bz_acq``
     - top: registers, sequencing of a job, result, interrupt event
   * - ``bz_acq_capture``
     - mixer, decimation, requantization, capture RAM, start and gap checks
   * - ``bz_acq_code``
     - replica from the LFSR pair or the code read port, cache entries and tags
   * - ``bz_acq_search``
     - pre-rotation on the load port, product on the post port, power and accumulator
   * - ``bz_acq_peak``
     - lane lists, merge, mean, pass test
   * - ``bz_acq_handoff``
     - target block, rates and code phase, handoff port, abort of a handoff
   * - ``bz_acq_lfsr_jump``
     - LFSR states of a pair for the handoff (placed in the channel window)
   * - ``bz_acq_fft``
     - the transform engine, with ``bz_acq_fft_bfly`` (butterfly and scaling), ``bz_acq_fft_cmul`` (complex multiplier), ``bz_acq_fft_twiddle`` (twiddles) and ``bz_acq_fft_xbar`` (bank crossbar)

Engine interface
~~~~~~~~~~~~~~~~

The engine's types are in ``bz_acq_pkg``. A point is ``bz_acq_point_t``
(18-bit signed ``re`` and ``im``), eight lanes of points
``bz_acq_lanes_t`` and eight lane indices ``bz_acq_lane_index_t``
(14 bits each, lane 0 in the lowest bits). Parameters are ``Cfg``,
``LoadLatency`` and ``PostLatency`` (2 to 8 each).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``job_valid_i``, ``job_ready_o``, ``job_i``
     - in, out, in
     - a transform (``bz_acq_fft_job_t``: ``inverse``, ``load``, ``writeback``), taken when both are high; ready only when idle
   * - ``done_o``
     - out
     - one-cycle pulse when the job has ended
   * - ``load_valid_o``, ``load_index_o``
     - out
     - stage 0 of a ``load`` job: the eight indices of a cycle
   * - ``load_data_i``
     - in
     - the eight points, exactly ``LoadLatency`` cycles after ``load_valid_o``
   * - ``post_valid_o``, ``post_index_o``, ``post_data_o``
     - out
     - the last stage's eight outputs and their indices
   * - ``post_data_i``
     - in
     - the points to write back, exactly ``PostLatency`` cycles after ``post_valid_o``, used only by a ``writeback`` job

A job without ``load`` reads stage 0 from the buffer that the last
``writeback`` job wrote. A job without ``writeback`` writes nothing in its
last stage and ends ``PostLatency`` cycles after its last post output. The ports carry no
back-pressure, so the units on either side must take or give eight points in
every cycle that the engine asks. A search runs its forward job with
``load`` and ``writeback`` (the product comes back on ``post_data_i``) and its
inverse job with neither (the power leaves from ``post_data_o``). The code
spectrum runs a forward job with ``load`` only and writes the cache from
``post_data_o``.

Unit ports
~~~~~~~~~~

Besides the APB register port, the event output and the beat input, ``bz_acq``
has these ports, with types in ``bz_acq_pkg``:

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``block_i``
     - ``bz_index_t``
     - number of the block whose samples are arriving
   * - ``time_base_i``
     - ``bz_time_base_t``
     - time base for the reported start index
   * - ``time_lost_i``
     - ``logic``
     - time-lost event of the sample input
   * - ``code_req_valid_o``, ``code_req_ready_i``, ``code_req_o``
     - ``bz_acq_code_req_t``
     - channel (6 bits) and word address (8 bits) in that channel's code RAM
   * - ``code_rsp_valid_i``, ``code_rsp_ready_o``, ``code_rsp_i``
     - ``bz_acq_code_rsp_t``
     - the 32-bit word, in request order
   * - ``handoff_valid_o``, ``handoff_ready_i``, ``handoff_o``
     - ``bz_acq_handoff_t``
     - channel, target_block (32), carrier_rate (32), code_rate (40), code_chip (14), code_fraction (32)
   * - ``handoff_cancel_o``
     - ``logic``
     - an ``ABORT`` of a ``START`` that the window has taken and not yet answered, held until the answer
   * - ``handoff_result_valid_i``, ``handoff_result_i``
     - ``bz_acq_handoff_result_t``
     - applied, late, busy, lost, withdrawn, pending (one set)

Wiring at the top level
-----------------------

In ``bz_gnss_top`` the engine sits in the core clock domain beside the
tracking core and shares three things with it: the processed sample stream,
the code RAM of the correlator slices and the scheduler's command path. None
of them slows tracking.

.. list-table::
   :header-rows: 1

   * - Engine port
     - Connected to
   * - ``beat_valid_i``, ``beat_i``
     - the sample input's beat output, the same beats the block buffer takes
   * - ``block_i``
     - ``index / 64`` of the last beat taken, registered (the block whose samples are arriving)
   * - ``time_base_i``
     - the sample input's time base, as for the measurement records
   * - ``time_lost_i``
     - the sample input's ``time_lost`` event (a saturated gap or a sample-domain reset)
   * - code read port
     - ``bz_acq_code_port``, which routes a request to the slice that holds the channel
   * - handoff port
     - the channel window of the host interface (``bz_host_chan``), which issues the ``START``
   * - APB
     - the host's decoder, addresses 0x00500 to 0x005FF
   * - ``acq_done_o``
     - ``IRQ_STATUS`` bit 16, ``ACQ_DONE``

Code reads
~~~~~~~~~~

Each correlator slice gains a read port into its code RAM
(``code_read_valid_i``, ``code_read_ready_o``, ``code_read_i`` of type
``bz_code_read_t`` with ``channel`` and ``word``, and
``code_read_data_valid_o``, ``code_read_data_o``). A read takes a cycle that
the window burst and the host writes leave free, so it has the lowest
priority of the three. The word comes back a fixed number of cycles after the
request is taken, and ``bz_acq_code_port`` holds it until the engine takes it.
The engine keeps at most one word in flight. A channel number of 48 or more
is refused by the configuration check at ``START`` (review row SR-A7), so the
port never sees one.

Handoff into the command path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel window takes a handoff only when it has no host access of its own
in progress, so a host access that has begun is served first (review row
SR-A5). The window's ready does not look at the setup phase of a host access
in the same cycle, because that comes from ``PADDR`` late in the cycle. A host
access whose setup phase falls in the cycle of the take is served first all
the same: the window begins its shadow reads, and refuses host writes to the
channel's shadows, only once that access has ended, so the handoff carries
what it wrote. Only a command on its way to the scheduler for the same channel
holds it back further, so a stream of host commands to other channels does
not keep it out. A handoff to a channel with a pending command is answered
as busy at once and changes nothing. A channel whose shadows were never
written is zeroed before the take, as for a host write.

After the take the window reads the channel's ``CODE``, ``DATA_LFSR_TAPS``,
``DATA_LFSR_INIT``, ``PILOT_LFSR_TAPS``, ``PILOT_LFSR_INIT`` and
``LFSR_STAGES`` in read cycles that the scheduler and host accesses leave
free, and forms the LFSR states from them (see LFSR states). Host accesses
go ahead meanwhile, but from the take (or from the end of an access set up
in the cycle of the take) until the ``START`` is sent, or the handoff is
answered without one, a host write to the channel's shadow registers ends
with PSLVERR and changes nothing, as it does while
``PENDING`` is set, so the states always match the
shadows that the ``START`` carries. A host ``COMMAND`` for the channel is
not held back. When the states are ready, the window waits again until it
has no host access in progress and no command for the channel is on its way
to the scheduler. If the channel then has a command pending (a host
``COMMAND`` sent since the take, for example), the handoff is answered as
busy and changes nothing. Otherwise the window writes the handoff's fields
into the channel's shadow registers, as a host would:

.. list-table::
   :header-rows: 1

   * - Shadow register
     - Value
   * - ``CARRIER_RATE``
     - ``carrier_rate``
   * - ``CODE_RATE_LO``, ``CODE_RATE_HI``
     - ``code_rate``
   * - ``CODE_CHIP``
     - ``code_chip``
   * - ``CODE_FRACTION``
     - ``code_fraction``
   * - ``DATA_LFSR_STATE``
     - data pair's states for chip ``q``
   * - ``PILOT_LFSR_STATE``
     - pilot pair's states for chip ``q``
   * - ``TARGET_BLOCK``
     - ``target_block``

and then sends a ``START`` for ``target_block`` on the scheduler's command
path, exactly as a ``COMMAND`` write does. Every other shadow register keeps
the value the host wrote. Once the ``START`` is sent, the channel's
``LAST_RESULT`` and ``CMD_REJECTED`` behave as for a host ``START``, and host
writes to the channel's shadows and code RAM end with PSLVERR while it is
pending. A handoff answered as busy at the window sends nothing, so it
leaves ``LAST_RESULT`` and ``CMD_REJECTED`` as they were. The answer
to the engine is taken when the channel's ``PENDING`` falls: ``LAST_RESULT``
1 is applied (``RESULT`` 5), 3 busy (``RESULT`` 7), 6 lost (``RESULT`` 9)
and any other value late (``RESULT`` 6). The answer belongs to the handoff's own ``START``, even when a
host command for the same channel reaches the scheduler as it resolves.

With the read port free and no host access in progress, the ``START``
leaves 97 cycles after the take (``handoff_valid_o`` and ``handoff_ready_o``
high): six reads, 80 cycles for the states and eight shadow writes. With the
162 cycles of the arithmetic this stays far inside the lead of at least
2,048 cycles. A host access to the channel window that arrives during the
eight writes waits for them and for ``PENDING`` to show the ``START``,
within the 40-cycle access bound.

While the engine raises ``handoff_cancel_o`` (see Abort during a handoff),
the window answers as follows, and only once per handoff:

.. list-table::
   :header-rows: 1

   * - Window at the cancel
     - Answer
   * - reading the shadows, forming the states or waiting to write
     - withdrawn, in the next cycle; nothing is written or sent
   * - writing the shadows, or the ``START`` sent and not yet shown by ``PENDING``
     - pending, once ``PENDING`` shows the ``START`` (the writes run to the end)
   * - ``START`` pending in the scheduler
     - pending, in the next cycle

If the ``START`` resolves before the pending answer is given, the window
gives the scheduler's outcome instead. After either answer the window no
longer follows the ``START`` and can take the next handoff. A ``START`` left
pending behaves as a host ``START``: it holds ``PENDING``, locks the
channel's shadows and code RAM, and sets ``LAST_RESULT`` and
``CMD_REJECTED`` when it resolves. A cancel that meets the window's own
answer in the same cycle changes nothing.
