Loop processor specification
============================

The loop processor closes the carrier and code loops of every channel in
hardware. It takes each dump record from the integration unit, forms the
code, phase and frequency discriminators, runs the loop filters and writes
new carrier and code rates into the scheduler's pending-update table, to
apply exactly 128 samples after the end of the integration. It also keeps
the lock detectors and the C/N0 estimate of every channel. This page fixes
its registers and its arithmetic, exactly enough for a bit-exact model. The
rules on registers in ``doc/interface.rst`` (wait states, PSLVERR, byte
strobes) apply here too.

Each loop works on one component of the channel, chosen by
``LOOP_CTRL.PILOT``: the pilot taps (very early, early, prompt, late, very
late) or the data taps (early, prompt, late). A dump in which that component
did not end is ignored by the loops. All arithmetic below is on two's
complement integers; ``>>>`` is an arithmetic shift right (rounding down) and
``|x|`` is the absolute value, exact for the most negative value.

Timing
------

The loop processor accepts one dump record every eight cycles and never
stalls the integration unit. The update for a dump reaches the pending-update
table at most 256 cycles after the dump record, so it is always there before
the channel's slot of the round two blocks later is prefetched. The drain
signal of a round is passed on to the scheduler only after the updates of
every dump of that round have been written.

A ``RATES`` command reaches the loop processor in band, in the slot job of
its target block ``b``, like a ``START``. That job comes after every dump of
the channel's earlier blocks has left the loop processor and before any dump
of block ``b`` enters it, because a channel's jobs are at least 384 cycles
apart, a dump leaves the integration unit within 64 cycles of the end of its
slot and its update is written within 256 cycles of the dump. So no dump of
the channel is in the pipeline when the mark arrives. An update made before
the mark, from a loop dump that ended in block ``b - 2`` or ``b - 1``, is
due in block ``b`` or ``b + 1`` and is already waiting in the scheduler's
pending-update table. The scheduler drops it in the job that applies the
``RATES`` (tracking core specification, Replica and correlation), so it never undoes the
command. Every later update is computed
from the state that the ``RATES`` seeded (Settings and channel state), so a
channel steered with ``RATES`` holds the new rates whether its loop is
enabled then or later.

Channel loop registers
----------------------

Each channel has a block of 16 words at ``0x08000 + 0x40 c`` (channel ``c``
from 0 to 47). Words 0x00 to 0x2C are staged settings. The host writes them
at any time while the channel has no command pending, and a write while
``STATUS.PENDING`` is set ends with PSLVERR and changes nothing. The loops
take the staged settings when a ``START`` or ``SETTINGS`` command for the
channel applies. Like the tracking core's windows, an access to a channel loop
block can keep ``PREADY`` low for up to 40 cycles. Until then the loops go on with the settings they have. A
rejected command copies nothing. A core reset clears the staged and the
active settings to 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``LOOP_CTRL``
     - RW
     - [0] ENABLE, [1] PILOT, [3:2] CODE_DISC (0 early-minus-late, 1 HRC, 2 dot product, 3 as 0), [4] PLL_THIRD, [5] FLL_EN, [6] DLL_SECOND, [7] CARRIER_AIDING, [11:8] LOCK_K, [15:12] CN0_K, [17:16] CN0_M, [22:18] CN0_BIT (data bit length in code periods, 0 for none)
   * - 0x04
     - ``PLL_K1``
     - RW
     - [16:0] gain, [28:24] shift (likewise for every gain word)
   * - 0x08
     - ``PLL_K2``
     - RW
     -
   * - 0x0C
     - ``PLL_K3``
     - RW
     -
   * - 0x10
     - ``FLL_K1``
     - RW
     - FLL gain into the frequency integrator
   * - 0x14
     - ``FLL_K2``
     - RW
     - FLL gain into the third-order integrator
   * - 0x18
     - ``DLL_K1``
     - RW
     -
   * - 0x1C
     - ``DLL_K2``
     - RW
     -
   * - 0x20
     - ``AID_RATIO``
     - RW
     - [17:0] code to carrier frequency ratio times 2^23
   * - 0x24
     - ``EXT_AIDING``
     - RW
     - signed carrier rate added to the loop output, cycles per sample times 2^32
   * - 0x28
     - ``LOCK_THRESH``
     - RW
     - [15:0] PHASE (phase error units), [31:16] FREQ (frequency error units)
   * - 0x2C
     - ``CN0_THRESH``
     - RW
     - [15:0] signed, same units as ``CN0``
   * - 0x30
     - ``LOOP_STATUS``
     - RO
     - [0] PHASE_LOCK, [1] FREQ_LOCK, [2] CODE_LOCK, [3] CN0_VALID, [31:16] CN0 (signed), reset value 0x80000000
   * - 0x34
     - ``LOOP_RATE``
     - RO
     - carrier rate of the last update
   * - 0x38
     - ``LOOP_CODE_RATE_LO``
     - RO
     - code rate of the last update, bits [31:0]
   * - 0x3C
     - ``LOOP_CODE_RATE_HI``
     - RO
     - bits [39:32]

A ``START`` or ``STOP`` leaves ``LOOP_RATE`` and ``LOOP_CODE_RATE`` as
they are.

A gain word gives a 17-bit unsigned gain ``K`` and a shift ``G`` from 0 to
31, so each product fits one 18x18 signed multiplier. The aiding product
(32 by 18 bits) takes two. ``term(K, G, x)`` below is ``(K * x) << G`` for a
16-bit signed ``x``, kept to 64 bits. Shifts above 15 are there for the
proportional, FLL and DLL gains of short dumps at low sample rates (see
Choosing the gains).

Global loop registers
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x400
     - ``LOOP_UPDATES``
     - RO
     - rate updates written, saturating
   * - 0x404
     - ``LOOP_HELD``
     - RO
     - dumps whose rates were held because of coasting, saturating
   * - 0x408
     - ``LOOP_LOCK_LOST``
     - RO
     - falls of ``CODE_LOCK``, saturating

New ``IRQ_STATUS`` bit: 11 ``LOCK_LOST``, raised when any channel's
``CODE_LOCK`` falls while the channel stays active. A ``START`` or ``STOP``
that clears ``CODE_LOCK`` counts in neither.

Settings and channel state
--------------------------

The loop processor sees each channel's ``START``, ``STOP``, ``SETTINGS`` and
``RATES`` in band, in the slot job that applies the command. When a job with the
``start`` or ``settings`` flag is issued for a channel, the staged settings
become the channel's active settings. Every dump of the channel's earlier
blocks has left the loop processor by then, because a channel's jobs are at
least 384 cycles apart. A ``START`` also clears the channel's loop state and seeds it from
the start rates of the command (``CARRIER_RATE``, ``CODE_RATE``) and from the
first sample of its target block. A job with the ``stop`` flag clears the
lock flags and ``CN0_VALID`` and sets ``CN0`` to -32768. A dump whose generation is not the one
of the channel's last ``START`` is ignored, so a dump of an old generation
that is still in flight never reaches the new state. We check this when the
dump enters and again at each of its write-backs (the FLL history and bit
position three cycles after the history read, and the loop state at the
end), so a ``START`` that lands in any cycle while the dump is in the
pipeline drops it there. Such a dump writes no state, status or update and
is counted in neither ``LOOP_UPDATES`` nor ``LOOP_HELD``, as if it had
arrived after the ``START``. This holds however close the channel's jobs
are. Dumps use the active settings at the
time they reach the loop processor. Because the filter gains are scaled by
the dump's own integration length (below), a length change that lands
mid-integration never applies the gains of one length to a dump of another.

A job with the ``rates`` flag (a host ``RATES`` applied in it) seeds the
carrier and code filters from the command's rates ``w_c`` and ``r_c``, the
rates that the channel uses from sample ``OFFSET`` of the block: ``F`` takes
``w_c`` times 2^32, ``H`` and ``D`` take 0, ``w0`` takes ``w_c`` and ``r0``
takes ``r_c``. The FLL history becomes invalid, so the first loop dump after
the mark has no ``e_freq`` and, as after a held dump, empties the C/N0
window and clears ``A`` and ``B``. The dumps on either side of the mark
straddle a rate step, so their phase difference is not a frequency error.
``last_end``, the lock filters ``lp_phase`` and ``lp_freq``, the lock flags
and ``CN0`` keep their values, and the active settings do not change. The
seed is made whether or not the loop is enabled, and a ``RATES`` writes no
update, so ``LOOP_RATE``, ``LOOP_CODE_RATE`` and ``LOOP_UPDATES`` do not
change. With zero discriminator outputs and ``EXT_AIDING`` at 0, the first
update after the mark gives back exactly ``w_c`` and ``r_c``. For example, a
channel tracking at ``w`` = 1,200,000 that the host moves to ``w_c`` =
1,250,000 keeps 1,250,000 plus the loop's own correction from its next
update on, where the loop used to return it to about 1,200,000.

The channel state is:

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Start value
   * - ``F``, frequency integrator
     - 64, signed, cycles per sample times 2^64
     - start carrier rate times 2^32
   * - ``H``, third-order integrator
     - 64, signed
     - 0
   * - ``D``, code integrator
     - 64, signed, chips per sample times 2^64
     - 0
   * - ``w0``, ``r0``, seed rates
     - 32 and 40
     - from the ``START``, then from each ``RATES``
   * - ``last_end``, end index of the previous loop dump
     - 32 (low bits)
     - 64 times the start block, low 32 bits
   * - FLL history: prompt ``(hI, hQ)``, length, wiped, generation, valid
     - 16, 16, 5, 1, 4, 1
     - invalid
   * - lock filters ``lp_phase``, ``lp_freq``
     - 24 unsigned each
     - 0xFFFFFF
   * - C/N0 window: count, shift, ``sI``, ``sQ``, ``nbp``, ``wbp``
     - 5, 5, 18, 18, 32, 32
     - empty
   * - ``nwin``, windows closed since the last clear
     - 5, saturating at 31
     - 0
   * - C/N0 filters ``A``, ``B``
     - 32 unsigned each
     - 0
   * - bit position ``bpos``
     - 5
     - 0
   * - ``CN0``, the lock flags and ``CN0_VALID``
     - 16, 3 and 1
     - -32768, 0 and 0

Processing of one dump
----------------------

A dump is processed when ``LOOP_CTRL.ENABLE`` is set and its loop component
ended (``pilot_end`` when ``PILOT`` is 1, ``data_end`` otherwise). Let ``L``
be that component's length and ``W`` its wiped flag. The steps follow.

Normalization
~~~~~~~~~~~~~

Let the used taps be VE, E, P, L and VL of the pilot, or E, P and L of the
data. ``m`` is the largest ``|I|`` or ``|Q|`` among them (33 bits), and
``s = max(0, bitlength(m) - 14)``, where ``bitlength(m)`` is the position of
the leading one plus one (0 for 0). Every used value becomes ``x >>> s``, so
it lies in ``[-2^14, 2^14 - 1]``. The steps below use the normalized values.

CORDIC
~~~~~~

``cordic(x, y)`` takes two normalized values. If ``x < 0`` it negates both
and notes ``flip``. Then ``X = x``, ``Y = y``, ``z = 0`` (X and Y 18 bits, z 16
bits signed), and for ``i`` from 0 to 13::

    if Y >= 0:  X, Y, z = X + (Y >>> i), Y - (X >>> i), z + A[i]
    else:       X, Y, z = X - (Y >>> i), Y + (X >>> i), z - A[i]

with ``A`` = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1
(the arctangent of ``2^-i`` in units of ``2^-16`` cycle, rounded). The right
hand side uses the values from before the step. The results are the
magnitude ``mag = X`` (about 1.6468 times the true one), the two-quadrant
angle ``atan = z`` and the four-quadrant angle ``atan2 = z + 32768`` if
``flip`` else ``z``, wrapped to 16 bits signed. Angles are in units of
``2^-16`` cycle.

Divider
~~~~~~~

``div(n, d)`` takes a signed ``n`` with ``|n| < 2^31`` and an unsigned
``d < 2^31``. It returns 0 if ``d = 0``, 32767 times the sign of ``n`` if
``|n| >= d``, and otherwise ``floor(|n| * 2^15 / d)`` with the sign of ``n``.

Code discriminator
~~~~~~~~~~~~~~~~~~

With ``mX`` the CORDIC magnitude of tap X:

.. list-table::
   :header-rows: 1

   * - ``CODE_DISC``
     - ``e_code``
   * - 0, 3 (early-minus-late)
     - ``div(mE - mL, mE + mL)``
   * - 1 (HRC, pilot only; with ``PILOT`` = 0 it is early-minus-late)
     - ``div(2 (mE - mL) - (mVE - mVL), 2 mP)``
   * - 2 (dot product)
     - ``div((IE - IL) IP + (QE - QL) QP, IP^2 + QP^2)``

A positive ``e_code`` means that the replica lags the signal, so the code
rate goes up.

Phase discriminator
~~~~~~~~~~~~~~~~~~~

The loop uses the pilot four-quadrant arctangent when ``PILOT`` is 1 and
``W`` is 1 (the secondary code is wiped, so the prompt has no sign flips),
and the Costas arctangent otherwise::

    e_phase = atan2 of cordic(IP, QP)     pilot, wiped
    e_phase = atan of cordic(IP, QP)      Costas

FLL discriminator
~~~~~~~~~~~~~~~~~

The FLL history holds the previous normalized prompt of the loop component.
It is valid when the previous loop dump of the channel had the same ``L``,
``W``, component (``PILOT``) and generation, was not held, and no ``RATES``
mark came between the two. Then::

    cross = hI QP - hQ IP
    dot   = hI IP + hQ QP

both are normalized like the taps (one shift for the pair, from the larger
of ``|cross|`` and ``|dot|``), and ``e_freq`` is the atan of
``cordic(dot, cross)`` for Costas and its atan2 for the pilot arctangent. The
history then takes ``(IP, QP)``, ``L``, ``W`` and the component. A dump whose history is not
valid has no ``e_freq``.

Coasting
~~~~~~~~

Let ``span = end_index - last_end`` (32 bits). If ``256 * coasted > span``
(more than a quarter of the integration's blocks were coasted) or ``coasted``
is 255 (saturated, so the share is unknown), the dump is held: no update is written, ``F``, ``H``, ``D`` and the lock and C/N0 state
do not change, ``last_end`` takes ``end_index``, ``LOOP_HELD`` counts it and
the FLL history becomes invalid.

Carrier filter
~~~~~~~~~~~~~~

With ``f`` = 1 when ``FLL_EN`` is set and ``e_freq`` exists, otherwise 0::

    H' = H + L * term(K3, e_phase) + f * term(FLL_K2, e_freq)    PLL_THIRD only, else H' = 0
    F' = F + L * H' + L * term(K2, e_phase) + f * term(FLL_K1, e_freq)
    w  = ((F' + term(K1, e_phase)) >>> 32) + EXT_AIDING         32 bits, wrapping

All sums are 64 bits and wrap.

Code filter
~~~~~~~~~~~

::

    D'  = D + L * term(DLL_K2, e_code)    DLL_SECOND only, else D' = 0
    rl  = (D' + term(DLL_K1, e_code)) >>> 24
    aid = ((w - w0) * AID_RATIO) >>> 15    CARRIER_AIDING only, else 0; w - w0 wraps to 32 bits signed
    r   = clamp(r0 + aid + rl, 0, 2^39 - 1)

Update
~~~~~~

The update carries ``w``, ``r``, the dump's channel and generation and the
apply index ``end_index + 128``. ``LOOP_RATE`` and ``LOOP_CODE_RATE`` show it
and ``LOOP_UPDATES`` counts it. ``last_end`` takes ``end_index``.

Lock detectors
~~~~~~~~~~~~~~

With ``k = LOCK_K``::

    lp_phase' = lp_phase + (((|e_phase| << 8) - lp_phase) >>> k)
    lp_freq'  = lp_freq  + (((|e_freq| << 8) - lp_freq) >>> k)     only when e_freq exists

(differences taken in 25 bits signed). ``PHASE_LOCK`` is
``(lp_phase >> 8) < LOCK_THRESH.PHASE`` and ``FREQ_LOCK`` is
``(lp_freq >> 8) < LOCK_THRESH.FREQ``. ``CODE_LOCK`` is ``CN0 >=
CN0_THRESH``, with the ``CN0`` that this dump's C/N0 step leaves. The flags are updated with every processed dump that is not
held.

C/N0 estimator
~~~~~~~~~~~~~~

The estimate is the narrowband-to-wideband power ratio method. The
narrowband power is that of a coherent sum over several sub-periods and the
wideband power is the sum of the sub-periods' own powers, so their ratio
gives the signal-to-noise ratio of one sub-period. We take the sub-periods
in one of two ways, chosen by the length ``L`` of the loop component:

- For dumps of one code period (``L`` = 1) the sub-periods are successive
  dumps, summed coherently over a window of ``M = 2^(CN0_M + 1)`` dumps (2 to
  16).
- For longer dumps (``L`` >= 2) the sub-periods are the code periods inside
  each dump. The integration unit squares them and passes the dump's
  narrowband sums and wideband power with the dump (tracking core
  specification, Integration and dump), and the window adds the powers of
  ``M`` dumps non-coherently.

Either way the result is the signal-to-noise ratio in the bandwidth of one
code period, so one threshold serves every length. The host gets C/N0 in
dB-Hz by adding ``-10 log10(Tc)`` for the code period ``Tc`` in seconds.

A processed dump that is not held goes through these steps in order:

1. A dump without a valid FLL history (the first after a start, a
   ``RATES`` or a held dump, or one whose ``L``, ``W`` or component differs
   from the previous loop dump) empties the window and clears ``A``, ``B``,
   ``nwin`` and ``CN0_VALID``. ``CN0`` keeps its value.
2. A one-period dump that starts a data bit empties the window (Data bits).
3. A dump whose ``coasted`` count is not 0 stops here. It adds nothing to
   the window and does not count in it, and ``A``, ``B``, ``nwin``, ``CN0``
   and ``CN0_VALID`` keep their values. A coasted block carries no signal,
   so its periods would read as a deep fade.
4. The dump is added to the window (below) and the window count goes up by
   one. The first dump added to an empty window also sets the window's
   shift.
5. When the count reaches ``M`` (or passes it, after a ``SETTINGS`` has
   lowered ``CN0_M``), the window closes, the filters move, ``CN0`` and
   ``CN0_VALID`` may change, and the window empties, so the next dump
   starts a new one.

A held dump leaves the whole C/N0 state alone, as above (Coasting), and the
dump after it clears the estimate in step 1 because the FLL history is no
longer valid. A gap long enough to hold the loop may well have lost the
signal, so we start the estimate afresh.

One-period dumps
^^^^^^^^^^^^^^^^

The first dump of a window sets the window shift ``sw = s + 5``, from the
dump's normalization shift ``s``, which leaves a bit of headroom for prompts
that grow during the window. Every dump of the window then adds its prompt,
rescaled to the window's shift and multiplied by a sign ``g``::

    q(x) = clamp((x + 2^(sw - s - 1)) >>> (sw - s), -1024, 1023)   if sw > s
         = clamp(x, -1024, 1023)                                  if sw = s
         = clamp(x << (s - sw), -1024, 1023)                      otherwise
    sI  += g q(IP),  sQ += g q(QP),  wbp += q(IP)^2 + q(QP)^2

The right shift rounds to nearest. Truncation would bias every prompt by
half a step towards minus infinity, which at 30 dB-Hz, where the prompts are
a few steps, lowers the estimate by about 1 dB.

The sign ``g`` removes data and secondary code flips within the window. It
is 1 for a wiped pilot (``PILOT`` and ``W`` set) and for a dump inside a
data bit (below). Every other dump is aligned to the in-phase axis, with
``g = -1`` if ``q(IP) < 0`` and 1 otherwise. The window closes with
``nbp = sI^2 + sQ^2``.

Longer dumps
^^^^^^^^^^^^

The loop takes its component's fields from the dump: the narrowband sums
``nI`` and ``nQ`` (23 bits signed) and the wideband power ``wb`` (40 bits
unsigned). The first dump of a window sets the window shift from its own
``wb``::

    t = (bitlength(wb) - 19) >> 1    if bitlength(wb) > 20
      = 0                            otherwise

which brings that dump's wideband power below ``2^20``. ``t`` is at most
10. Every dump of the window, the first included, then adds::

    n(x) = clamp((x + 2^(t - 1)) >>> t, -2^17, 2^17 - 1)    if t > 0
         = clamp(x, -2^17, 2^17 - 1)                        if t = 0
    w    = min((wb + 2^(2t - 1)) >> 2t, 2^31 - 1)           if t > 0
         = min(wb, 2^31 - 1)                                if t = 0
    nbp  = min(nbp + n(nI)^2 + n(nQ)^2, 2^31 - 1)
    wbp  = min(wbp + w, 2^31 - 1)

Both shifts round to nearest. The squares are formed from the rescaled
narrowband sums, each of which fits one 18x18 multiplier. No sign alignment
is needed, because a power does not change with the dump's sign, and a
window may span data bits and secondary code periods freely.

Since ``|nI + j nQ|^2 <= L wb`` holds for every dump before the rescale
(the square of a sum of ``L`` terms is at most ``L`` times the sum of their
squares), ``nbp`` stays below ``L wbp`` apart from rounding, and a window
whose dumps stay within a factor of 2 of the first never clamps.

Filters and conversion
^^^^^^^^^^^^^^^^^^^^^^

When a window closes, the filters move by ``k = CN0_K``::

    A' = A + ((nbp - A) >>> k)
    B' = B + ((wbp - B) >>> k)

with the differences taken in 33 bits signed. The window's length factor
is ``M`` for one-period dumps and ``L`` for longer ones, and::

    u = A' - B'
    v = M B' - A'        one-period dumps
      = L B' - A'        longer dumps

both exact (``v`` needs up to 37 bits). The candidate estimate is -32768 if
``u <= 0``, 32767 if ``v <= 0``, and otherwise::

    c = ((lg(u) - lg(v)) * 771) >>> 8

where ``lg(x) = 256 m + T[f]`` for ``x >= 1``, ``m`` the position of the
leading one and ``f`` the five bits below it (zero-filled when ``m < 5``),
and ``T[f] = round(256 log2(1 + f / 32))`` = 0, 11, 22, 33, 44, 54, 63, 73,
82, 92, 100, 109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186, 193,
200, 207, 213, 220, 226, 232, 238, 244, 250. ``c`` is ``10 log10(u / v)``
in units of 1/256 dB.

For a dump of ``L`` periods with a steady signal of power ``S`` per period
and noise of power ``N`` per period, the expected narrowband power is
``L^2 S + L N`` and the expected wideband power ``L S + L N``. So
``L wb - |nI + j nQ|^2`` has the expectation ``(L^2 - L) N`` and holds no
signal at all, and ``u / v`` estimates ``S / N`` with no further factor of
``L``.

Validity
^^^^^^^^

The noise term ``v`` is a sum of squares with few degrees of freedom when
the windows are short, and ``10 log10(u / v)`` then reads high on average.
With ``n`` degrees of freedom the bias is about ``4.34 / n`` dB, so we mark
the estimate valid only once the filter holds about 24 of them. After a
window closes, ``nwin`` takes ``min(nwin + 1, 31)`` and:

- for one-period dumps, ``CN0`` takes ``c`` and ``CN0_VALID`` is set;
- for longer dumps, ``CN0_VALID`` is set if it was set or if
  ``(L - 1) M min(nwin, 2^(k + 1) - 1) >= 12``, using the new ``nwin``, and
  ``CN0`` takes ``c`` only when ``CN0_VALID`` is then set.

Here ``(L - 1) M`` is the number of complex degrees of freedom of the noise
that one window adds, and ``min(nwin, 2^(k + 1) - 1)`` is roughly the number
of windows over which the filter averages. The rule makes no allowance for
the noise in ``u``, which adds to the spread but little to the bias above
about 0 dB per period. For example, 20 ms dumps with ``CN0_M`` = 1 and any
``CN0_K`` are valid from the first window (``19 x 4 = 76``), while 2 ms dumps
(``L`` = 2) with ``CN0_M`` = 1 need ``CN0_K`` >= 1 and are valid from the
third window. With ``CN0_M`` = 0 and ``CN0_K`` = 0, dumps of 2 to 6 periods
are never valid, and the host must choose longer windows or a slower
filter for them.

``CN0_VALID`` is cleared by a ``START``, a ``STOP`` and every clear in step 1.
A ``STOP`` leaves the window, ``A``, ``B`` and ``nwin`` as they are, and the
next ``START`` clears them. When the estimate is valid, ``CN0`` takes every
candidate, -32768 and 32767 included.
While it is clear, ``CN0`` keeps the value it had, so ``CODE_LOCK`` does not
fall at a length change or a sync. The host reads ``CN0_VALID`` with ``CN0``
in ``LOOP_STATUS`` and in the measurement record (measurement latch and record DMA specification,
Measurement record), and takes a ``CN0`` whose bit is clear as no estimate.

Example
^^^^^^^

A data channel runs 4 ms dumps (``L`` = 4) with ``CN0_M`` = 0 (``M`` = 2)
and ``CN0_K`` = 1, and its FLL history has just been cleared by the length
change. The integration unit has rounded the period sums of the prompt to
the values below (tracking core specification, Integration and dump).

.. list-table::
   :header-rows: 1

   * - Dump
     - Rounded period sums (I, Q)
     - ``nI``, ``nQ``
     - ``wb``
   * - 1
     - (100, 20), (96, -12), (104, 4), (92, 8)
     - 392, 20
     - 39,120
   * - 2
     - (-90, 10), (-98, 6), (-96, 12), (-96, 8)
     - -380, 36
     - 36,480

Dump 1 clears the estimate and opens the window. ``bitlength(39,120)`` is
16, so ``t`` = 0 and the dumps are added as they are. Dump 1 adds
``392^2 + 20^2 = 154,064`` to ``nbp`` and 39,120 to ``wbp``. Dump 2, whose
data bit has the other sign, adds ``380^2 + 36^2 = 145,696`` and 36,480, so
the window closes with ``nbp`` = 299,760 and ``wbp`` = 75,600. From ``A`` =
``B`` = 0 the filters move to ``A'`` = 149,880 and ``B'`` = 37,800, so ``u`` =
112,080 and ``v = 4 x 37,800 - 149,880 = 1,320``. Then ``lg(u) = 16 x 256 +
T[22] = 4,289``, ``lg(v) = 10 x 256 + T[9] = 2,652`` and ``c = (1,637 x 771)
>>> 8 = 4,930``, that is 19.26 dB against an exact 19.29 dB. ``nwin`` becomes
1 and ``(4 - 1) x 2 x min(1, 3) = 6`` is below 12, so ``CN0`` keeps its value
and ``CN0_VALID`` stays clear. If the next window closes without a clear,
``nwin`` = 2 gives 12, and ``CN0`` takes that window's ``c``.

On 20 ms dumps of a strong signal the first dump may have, say, ``wb`` =
134,230,073, of 28 bits. Then ``t`` = 4, and that dump adds ``w =
(134,230,073 + 128) >> 8 = 524,336`` to ``wbp``, with its narrowband sums
rounded by ``>>> 4``.

Data bits
~~~~~~~~~

This section concerns one-period dumps only. Longer dumps need no sign
alignment and ignore the bit position, which they still keep up to date.

Aligning a data dump by the sign of its own ``q(IP)`` biases ``|sI|``
upwards when the signal-to-noise ratio per dump is low. With 1 ms dumps at
30 dB-Hz (about 0 dB per dump) the estimate reads about 1 dB high. Once the
data bits are known, we avoid the alignment by keeping each window inside
one bit, where the data sign does not change.

``CN0_BIT`` gives the data bit length in code periods (20 for GPS C/A). The
bit position ``bpos`` counts the periods from the start of the current bit
to the start of the dump. Every loop dump, held or not, updates it after it
has been used::

    bpos' = bpos + L    if PILOT = 0, W = 1 and bpos + L < CN0_BIT
          = 0           otherwise

A one-period dump is inside a data bit when ``PILOT`` = 0, ``W`` = 1 and
``CN0_BIT`` > 1. Such a dump takes ``g = 1``, and if it starts a bit
(``bpos`` = 0) while the window holds dumps, the window is emptied first.
``A`` and ``B`` keep their values, and the dump becomes the first of a new
window. So no window spans a bit edge. For example, with 1 ms dumps and
``CN0_BIT`` = 20, windows of 2 or 4 dumps fill each bit exactly, while with
windows of 16 the last four dumps of each bit are dropped. With ``CN0_BIT``
= 0 every one-period data dump is sign-aligned, and a pilot loop is never
affected.

Note that a window of one-period dumps takes every change of the prompt
within it as noise, so carrier phase jitter between dumps sets a ceiling on
the estimate. With white jitter of ``s`` radians per dump the estimate
saturates near ``-10 log10(s^2)`` dB per dump. For example, 3 degrees of
jitter between 1 ms dumps caps a 50 dB-Hz signal at about 49 dB-Hz. Longer
dumps measure their noise inside each dump, so phase changes between dumps
cost nothing. A phase or sign change inside a dump does, and a data length
that does not divide the data symbol reads low for that reason.

An unwiped dump sets ``bpos`` to 0, so the first wiped dump after a sync
starts a bit. This holds because integrations are counted from the sync
period, which is the first period of a bit in synchronizer mode ``BIT``
(synchronizer specification, Issuing the sync) and the first of a data symbol for
a pilot sync. The data length must divide ``CN0_BIT``. The count follows
loop dumps only, so the loop must be enabled before the sync, and a host
``SYNC`` that moves the bit edge of a channel that is already synced needs an
unsync first.

Choosing the gains
------------------

The loops update once per dump, so what a gain does depends on the number
of samples per dump ``N`` and the integration length ``L`` in periods. With
a phase error of ``p`` cycles, the ``PLL_K1`` term moves the carrier rate by
``K 2^(G-48) p`` cycles per sample, so it corrects the share
``a = K 2^(G-48) N`` of the phase error over the next dump. ``FLL_K1``
removes the same share ``K 2^(G-48) N`` of a frequency error per dump, and
``PLL_K2`` moves the frequency integrator by the share ``b = L K 2^(G-48) N``
of the phase error per dump. The carrier loop then behaves as a
second-order loop with a damping of about ``a / (2 sqrt(b))``, so a damping
of 0.5 needs ``b = a^2``. For the code loop, ``DLL_K1`` moves the code by
``K 2^(G-49) N`` chips per dump for a discriminator of 1 (``e_code`` =
32,767).

Since ``N`` is ``L`` times the samples per period, ``a`` grows with ``L``
and ``b`` with ``L^2``. The same gain words therefore keep their damping and
about the same bandwidth in hertz at every integration length. What grows
is the bandwidth times the dump time, and the loop's delay of about one
dump then costs phase margin. The data-only example below keeps a damping
of 0.5 but its phase margin falls from 52 to 44 degrees at bit sync. With
``a`` = 0.16, as after bit sync, the loop model below (Bandwidth range)
goes unstable from ``b`` = 0.27. We therefore choose the gains for the longest
integration the channel will use. For example:

.. list-table::
   :header-rows: 1

   * - Channel
     - Samples per dump
     - Gains (gain, shift)
     - Shares per dump
   * - Pull-in from 200 Hz and 0.3 chip, one 1,023-chip period per dump at 8.4 Msps
     - ``N`` = 4,200, ``L`` = 1
     - ``PLL_K1`` and ``FLL_K1`` 131,071, 16. ``PLL_K2`` 40,000, 15. ``DLL_K1`` 131,071, 16 (BPSK) or 87,381, 15 (SinBOC(1,1))
     - ``a`` = 0.128, ``b`` = 0.020, FLL 0.128, DLL 0.064 or 0.021 chip
   * - Data-only channel (GPS C/A-like), 525.5 samples per period, bits of 20 periods
     - ``N`` = 525.5 before bit sync and 10,510 after, ``L`` = 1 and 20
     - ``PLL_K1`` and ``FLL_K1`` 131,071, 15. ``PLL_K2`` 1,000, 15. ``DLL_K1`` 131,071, 15
     - after bit sync ``a`` = 0.16 and ``b`` = 0.025, damping 0.5 before and after

With shift 15 instead of 16 the pull-in loop corrects only a sixteenth of the
phase and frequency errors per dump. It then has about 40 dumps for 200 Hz,
which is too few for SinBOC(1,1): at 0.3 chip its prompt is a tenth of the
peak until the DLL has pulled in, so the carrier loop starts late and has
not settled by the end. With ``PLL_K2`` at 40,000 the data-only loop has
``b`` = 0.98 after bit sync, well past 0.27, and oscillates.

Bandwidth range
~~~~~~~~~~~~~~~

We rate gain words by the one-sided noise bandwidth ``B_L`` of the loop
they give, taken from the discrete loop rather than from the continuous-time
formulas. The loop model updates once per dump, applies each update 128
samples into the next dump and compares the signal with the NCO phase
averaged over the dump, as the correlator does. ``B_L`` is the sum of the
squares of the loop's impulse response divided by twice the dump time
``T``. The loops are:

- PLL, the second-order loop of ``PLL_K1`` and ``PLL_K2`` with
  ``b = a^2 / 2`` (a damping of 0.707)
- FLL, the first-order loop of ``FLL_K1``
- DLL, the first-order loop of ``DLL_K1``, with a discriminator slope of one
  ``e_code`` full scale per chip (narrow early-minus-late on BPSK)

The FLL and the DLL have the same loop, so they reach the same bandwidths.
A steeper code discriminator reaches them with smaller words, and carrier
aiding leaves the DLL's own loop unchanged. The lowest
bandwidth is that of a gain of 1 with shift 0, which for the PLL is
``PLL_K2``, with ``PLL_K1`` set for the damping. The highest is that of the
largest words whose loop keeps a gain margin of 6 dB and a phase margin of
30 degrees. Every combination of integration and sample rate must cover a
PLL of 2 to 30 Hz, an FLL of 1 to 10 Hz and a DLL of 0.05 to 5 Hz, with a
gain step (1/K) of at most 3% at both ends of each range. The table gives
``B_L`` in Hz, from ``make test`` (check ``gain_range``).

.. list-table::
   :header-rows: 1

   * - Integration
     - Sample rate
     - ``N``
     - PLL
     - FLL
     - DLL
   * - 1 ms
     - 2 Msps
     - 2,000
     - 0.0014 to 469
     - 1.8e-9 to 449
     - 8.9e-10 to 449
   * - 1 ms
     - 8.4 Msps
     - 8,400
     - 0.0029 to 488
     - 7.5e-9 to 486
     - 3.7e-9 to 486
   * - 1 ms
     - 20 Msps
     - 20,000
     - 0.0045 to 492
     - 1.8e-8 to 494
     - 8.9e-9 to 494
   * - 1 ms
     - 75 Msps
     - 75,000
     - 0.0087 to 494
     - 6.7e-8 to 498
     - 3.3e-8 to 498
   * - 20 ms
     - 2 Msps
     - 40,000
     - 0.0014 to 24.7
     - 1.8e-9 to 24.8
     - 8.9e-10 to 24.8
   * - 20 ms
     - 8.4 Msps
     - 168,000
     - 0.0029 to 24.7
     - 7.5e-9 to 25.0
     - 3.7e-9 to 25.0
   * - 20 ms
     - 20 Msps
     - 400,000
     - 0.0045 to 24.7
     - 1.8e-8 to 25.0
     - 8.9e-9 to 25.0
   * - 20 ms
     - 75 Msps
     - 1,500,000
     - 0.0087 to 24.7
     - 6.7e-8 to 25.0
     - 3.3e-8 to 25.0

At the ends of the required ranges the step is at most 0.0023%, and the
words there use shifts from 0 (``PLL_K2`` for 2 Hz at 75 Msps and 20 ms) to
17 (``PLL_K1`` for 30 Hz at 2 Msps and 1 ms). The largest usable words use
shifts up to 21, so no range is cut short by the width of the gain or shift
fields.

The one shortfall is the PLL on 20 ms dumps, which tops out at 24.7 Hz. At
30 Hz it would have ``B_L T`` = 0.6, a gain margin of 6.8 dB and a phase
margin of only 27 degrees. This limit comes from updating once per 20 ms,
so wider fields cannot lift it, and a carrier loop wider than about 25 Hz
must run on shorter dumps. ``make test`` runs ``scripts/gain_range.py``
through ``dv/checks.list`` in three lines (1 ms, the 20 ms FLL and DLL,
and the 20 ms PLL), and a shortfall fails its line. The line of the 20 ms
PLL is marked known.

``python3 scripts/gain_range.py --words LOOP MSPS MS HZ`` prints the words
for one bandwidth. For example, a channel at 8.4 Msps on 1 ms dumps
(``N`` = 8,400) that wants a 15 Hz PLL and a 1 Hz DLL takes:

.. list-table::
   :header-rows: 1

   * - Word
     - Gain, shift
     - Register value
     - Share per dump
   * - ``PLL_K1``
     - 78,864, 14
     - 0x0E013410
     - ``a`` = 0.0386
   * - ``PLL_K2``
     - 97,311, 8
     - 0x08017C1F
     - ``b`` = 0.00074
   * - ``DLL_K1``
     - 130,625, 11
     - 0x0B01FE41
     - 0.0040 chip at full scale

The continuous-time approximation gives 14.5 Hz for this PLL, with
``omega_n = sqrt(b) / T``, and the update delay lifts it to 15.0 Hz in the
discrete loop. The DLL's 1.0 Hz matches ``c / (4 T)`` for its share ``c``.
