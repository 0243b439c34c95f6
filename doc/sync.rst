Synchronizer specification
==========================

The synchronizer (``bz_sync``) finds where each channel's secondary code or
data bit starts, tells the integration unit, and turns the data dumps that
follow into soft symbols. Before sync a channel integrates one code period
and its carrier loop runs a Costas discriminator, because secondary chips and
data bits flip the sign of successive dumps. Once the synchronizer has found
the alignment, the integration unit wipes the secondary code off every code
period, the pilot can be integrated over several periods, and the loop
processor moves to the pilot arctangent on its own, because it reads the wipe
state from the dump record (``doc/loops.rst``).

We look at every dump record in data order, at the integration unit's full
rate of one dump every eight cycles, and never stall it. The unit holds no
sample data, only a sign history and a few counters per channel.

Modes
-----

Each channel has a mode in ``SYNC_CHAN_CTRL.MODE``:

.. list-table::
   :header-rows: 1

   * - Mode
     - Name
     - Use
   * - 0
     - ``OFF``
     - the synchronizer leaves the channel alone; a host ``SYNC`` command still works
   * - 1
     - ``PILOT``
     - pilot secondary code search (E1-C, E5a-Q)
   * - 2
     - ``BIT``
     - data-only bit search for a signal with no pilot and no secondary code (GPS L1 C/A)

Mode 3 is reserved and behaves as ``OFF``.

Channel state
-------------

The synchronizer snoops the slot jobs, as the loop processor does. A job with
the ``start`` flag for a channel clears the channel's sync state, takes the
channel's staged sync registers as its active settings, and takes
``PILOT_SECONDARY_LENGTH`` (``L`` below) from the job's ``integ_cfg``. A job
with the ``stop`` flag clears the state and leaves the channel in ``IDLE``.
A job with the ``settings`` flag updates ``L``, and if ``L`` changes it
restarts the channel's state as a start does, keeping the active settings,
``LOST``, ``SYMBOLS`` and the symbol count that the symbol records carry. A synced channel then returns to ``SYNCED`` with
its next wiped dump. A core reset leaves every channel in ``IDLE`` with its
status fields at 0 until its next start, while the pilot pattern copy, like
the integration unit's store, keeps its contents. A dump whose generation is not
that of the channel's last start is ignored, so nothing found under an old
generation is ever applied (review row DR-2).

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - ``IDLE``
     - 0
     - mode ``OFF``, or the channel is stopped
   * - ``SEARCH``
     - 1
     - collecting signs and comparing
   * - ``CONFIRM``
     - 2
     - a match was found and waits for its confirmations
   * - ``ALIGN``
     - 3
     - confirmed, waiting for the dump from which the sync can be issued
   * - ``PENDING``
     - 4
     - a sync command was issued and its outcome is not yet seen
   * - ``SYNCED``
     - 5
     - the integration unit wipes the secondary code
   * - ``LOSING``
     - 6
     - an unsync command was issued and its outcome is not yet seen

A search uses only dumps that end one code period exactly. A dump that has
``coasted`` above 0, or whose ``period`` is not one above the period of the
channel's previous dump, clears the sign history and the bit counters and
returns ``CONFIRM`` and ``ALIGN`` to ``SEARCH``. Such a dump is not used
itself, and the next dump starts the new search, while the first dump after a
start has no previous period and is used. A dump in ``SEARCH``,
``CONFIRM`` or ``ALIGN`` that has a wiped flag set (the host sent a ``SYNC``)
moves the channel to ``SYNCED``.

Pilot search
------------

Let ``s`` be 1 when the pilot prompt I of a dump (``sums[5].i``) is negative,
else 0. Everywhere on this page a prompt of 0 counts as positive, and periods
are compared as the signed 32-bit difference of the ``period`` fields. In ``SEARCH`` every dump shifts ``s`` into the channel's history, so
that history bit 0 is the newest. Once the history holds ``L`` bits, every
dump compares the last ``L`` signs with the pattern as if the newest one were
chip ``L - 1``::

    m = number of i in 0 .. L-1 with history[i] != P[L - 1 - i]

where ``P[k]`` is pilot pattern bit ``k`` (words 4 to 7 of the channel's
secondary pattern window, ``doc/tracking.rst``). The synchronizer keeps its
own copy of the pilot patterns and writes it with every pattern write that
the integration unit takes, so the two copies never differ. The dump matches with
polarity 0 if ``m <= TOLERANCE``, or else with polarity 1 if
``L - m <= TOLERANCE``. Because the compare runs at every dump, ``L``
successive dumps try every alignment once. A match says that the dump's
period has pilot index ``L - 1``.

A match moves the channel to ``CONFIRM`` with that polarity. Every ``L``-th
dump after the match (one pattern period later, and again) is compared the
same way. If it matches with the same polarity it counts as a confirmation,
and otherwise the channel goes back to ``SEARCH`` with its history kept.
Dumps in between only shift the history. A failed confirmation is not taken
as a new match, so the search goes on with the next dump. After ``CONFIRM``
confirmations the channel moves to ``ALIGN``, and with ``CONFIRM`` = 0 it
moves there on the first match. ``L`` = 0 leaves a channel in mode ``PILOT``
in ``SEARCH`` for ever, and so does an ``L`` above 128.

For example, with ``L`` = 25, ``TOLERANCE`` = 2 and ``CONFIRM`` = 2, the
first match can come on the 25th dump after the start, and the channel
reaches ``ALIGN`` 50 dumps later if both further compares match.

Bit search
----------

In mode ``BIT`` the channel counts sign changes of the data prompt I
(``sums[1].i``) at each of ``BIT_PERIODS`` offsets within a bit. The first
dump of a search gets offset 0 and each following dump the next offset,
modulo ``BIT_PERIODS``. A dump whose sign differs from that of the previous
dump adds one to the counter of its own offset (saturating at 255), because
a bit boundary lies at the start of its period. The first dump after a start
or a cleared history has no previous sign and counts nothing, while the first
dump after a failed search compares with the last dump of that search. A
search ends when
``BIT_COUNT`` whole bits have passed, that is after ``BIT_COUNT *
BIT_PERIODS`` dumps.

At the end of a search let ``c1`` be the largest counter and ``j1`` its
offset (the lowest offset among equal counters), and ``c2`` the largest
counter at any other offset. The search passes if::

    4 * c1 > BIT_FACTOR * c2

``BIT_FACTOR`` is in quarters, so 8 asks for twice the runner-up. A search
with no sign change at all fails. A pass moves the channel to ``ALIGN`` with
the bit boundary at offset ``j1``. A failed search clears the counters and
starts again from the next dump, whose offset continues the count. For
example, 40 bits of random data give about 20 changes at the true offset and
a handful at the others from noise.

Issuing the sync
----------------

A sync command names a target block ``T``. It applies to the channel's
partial-sum record of block ``T`` as a host ``SYNC`` command for that block
would (``doc/tracking.rst``, Commands): wipe-off starts with the first code
period that begins at or after the first sample of block ``T``, and that
period takes the indices and polarities of the command. Integrations are
counted from it, so it must be the first period of a symbol.

In ``ALIGN`` each dump checks whether the period two above its own is the
first of a symbol. That is the case when

* mode ``PILOT``: the dump's period has pilot index ``(L - 2) mod L``, so the
  period two above has index 0;
* mode ``BIT``: the dump's offset is ``(j1 - 2) mod BIT_PERIODS``, so the
  period two above starts a bit.

The dump that moves the channel to ``ALIGN`` makes no check itself.

For such a dump with ``end_index = e`` the synchronizer issues a sync command
with ``T = floor(e / 64) + 2`` (low 32 bits of the block number) and moves
to ``PENDING``. Because a code period holds at least 128 samples, the first
period that begins at or after block ``T`` is exactly the period two above
the dump's. The command carries:

.. list-table::
   :header-rows: 1

   * - Field
     - ``PILOT``
     - ``BIT``
   * - ``pilot_index``
     - 0
     - 0
   * - ``pilot_polarity``
     - the match's polarity
     - 0
   * - ``data_index``
     - ``DATA_INDEX``
     - 0
   * - ``data_polarity``
     - the match's polarity
     - 0

``DATA_INDEX`` is the data secondary index of the period whose pilot index
is 0. It is fixed by the signal (0 for E5a, where the 20-chip data code
starts with the 100-chip pilot code), must be below the data secondary
length (or 0 when there is none), and must fall on the first period of a
data symbol, because data integrations are counted from the sync period.
The data polarity follows the pilot's, so that symbols keep their sign once
the loop has settled on the pilot. The integration unit applies a polarity
only to a component with a secondary code, so for a data component without
one (E1-B) the symbols of a sync with polarity 1 come out inverted. The
symbol record carries the polarity, and the host flips those symbols.

The command leaves the synchronizer at most 32 cycles after the dump that
caused it. The loop processor's drain mark for the dump's round leaves at
least 40 cycles after that round's last dump, and round ``b + 2`` does not
start before it, so the command is always in place before the record of
block ``T`` reaches the integration unit.

Applying a command
~~~~~~~~~~~~~~~~~~

``bz_sync_inject`` sits on the partial-sum path between the slices and the
integration unit and holds one pending command per channel. A newer command
replaces the pending one. When the channel's record of block ``b`` passes:

* if ``b`` is the target block, the record's generation is the command's, the
  record is active and carries no ``start``, ``stop`` or ``sync`` flag, the
  command is applied: the record's ``sync`` flag and ``sync_set`` are set, or
  its ``unsync`` flag for an unsync command;
* if ``b`` is the target block otherwise, the command is dropped. A host
  command in the same block always wins;
* if the record carries a ``start``, ``stop`` or ``sync`` flag of a host
  command, the pending command is dropped whatever its target block, because
  the host's command was written later. A host ``SYNC`` for block ``b + 1``
  therefore cancels an unsync for ``b + 2`` that names the same period;
* if the target block is before ``b`` (``T - b`` negative as a signed 32-bit
  number), the command is dropped and ``SYNC_LATE`` is set. This cannot
  happen in operation and carries an assertion.

The inject stage adds one cycle to the partial-sum path.

Outcome
~~~~~~~

The synchronizer learns the outcome from the dumps. Let ``p_s`` be the period
two above that of the dump that issued the command. In ``PENDING``, the first
dump whose period is ``p_s`` or later moves the channel to ``SYNCED`` if its
``data_wiped`` or ``pilot_wiped`` flag is set, and otherwise back to
``SEARCH`` with the history and counters cleared. A dump that returns a
channel to ``SEARCH`` here or from ``LOSING`` is not used for the search.

Unsync
~~~~~~

An unsync command applies at the period named in the same way. From the first
code period that begins at or after the first sample of its target block,
both components stop their secondary wipe-off and integrate one code period
again, as before a ``SYNC``. An integration in progress ends at that period
with the periods so far as its length, and the command counts in
``settings_generation`` like a ``SYNC``.

Loss of sync
------------

In ``SYNCED`` and mode ``PILOT``, each dump with ``pilot_end`` and
``pilot_wiped`` set and ``coasted`` = 0 checks its pilot prompt I. After the
wipe-off the pilot prompt is positive, so a negative one is a mismatch. A
mismatch counter counts mismatches and clears on a positive prompt. When it
reaches ``LOSS`` (``LOSS`` = 0 never drops), the synchronizer issues an
unsync command for ``T = floor(e / 64) + 2``, moves to ``LOSING``, sets
``LOST`` in ``SYNC_STATUS`` and raises ``SYNC_LOST``. In ``LOSING``, the
first dump whose period is ``p_s`` or later with both wiped flags clear moves
the channel to ``SEARCH`` with a clear history, and one with a wiped flag set
moves it back to ``SYNCED`` with the counter clear (a host ``SYNC`` won).
``LOST`` stays set until the channel's next start. The mismatch counter
clears on every entry to ``SYNCED``.

A channel that enters ``SYNCED`` from ``SEARCH``, ``CONFIRM`` or ``ALIGN``
through a host ``SYNC`` takes polarity 0, and so does every channel in mode
``BIT``. ``BIT_OFFSET`` is 0 in mode ``PILOT``.

A signal cut gives random signs, so with ``LOSS`` = 4 the sync drops after
about 30 dumps on average. A half-cycle phase jump makes every prompt
negative and drops the sync after ``LOSS`` dumps. The loop itself keeps
running throughout and pulls in again on the Costas discriminator.

In mode ``BIT`` the sync is never dropped by the synchronizer, because after
sync the data dumps cover whole bits and their signs carry the data. The host
watches the loop's lock flags and restarts the channel.

Symbols
-------

In ``SYNCED``, with ``SYNC_CHAN_CTRL.SYMBOLS`` set, each dump with ``data_end`` and
``data_wiped`` set adds its data prompt (``sums[1]``, I and Q) into the
channel's symbol sum and its ``data_length`` into a period count. The sum is
kept wide enough not to wrap (20 dumps of 32 bits). When the count reaches
``SYMBOL_PERIODS`` or more, the symbol is complete:

* the I and Q sums are each saturated to 32 bits;
* the pair is rotated by ``ROTATION`` quarter turns: 0 keeps ``(I, Q)``,
  1 gives ``(-Q, I)``, 2 gives ``(-I, -Q)`` and 3 gives ``(Q, -I)``, where
  the negation of -2^31 gives 2^31 - 1;
* a symbol record is sent to the DMA with the channel, its generation, the
  sync polarity, ``coasted`` (set when any dump of the symbol had
  ``coasted`` above 0), the channel's symbol count since its start (16 bits,
  wrapping, from 0) and ``end_index`` of the dump that completed it.

The sum and period count then clear. They also clear when the channel
enters ``SYNCED``, and the dump that moves the channel to ``SYNCED`` is then
taken as its first dump there: it adds to the first symbol and takes part in
the loss check with a clear mismatch counter, so after a command the
symbol starts at the first wiped dump whose period is ``p_s`` or later
(Applying a command). The host chooses data lengths that divide
``SYMBOL_PERIODS`` and sets ``ROTATION`` for the data-pilot phase of the
signal (0 for E1, where data and pilot share the phase, and 1 or 3 for E5a,
where they are in quadrature).

The DMA writes symbols to ring 2 (below). At most one symbol leaves every
eight cycles.

Symbol record
~~~~~~~~~~~~~

A symbol record is two beats (32 bytes). Bits not listed are 0.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - reported index of ``end_index`` (``doc/records.rst``, Reported index)
   * - 0
     - [127:64]
     - internal index ``end_index``
   * - 1
     - [31:0]
     - symbol I
   * - 1
     - [63:32]
     - symbol Q
   * - 1
     - [69:64]
     - channel
   * - 1
     - [75:72]
     - generation
   * - 1
     - [76]
     - polarity
   * - 1
     - [77]
     - ``COASTED``
   * - 1
     - [95:80]
     - symbol count

Ring 2 follows the rules of ring 0 in ``doc/records.rst`` (Rings): its
registers are at ``0x760`` to ``0x77C``, a symbol record waits in a FIFO of
eight records, and a record that finds the FIFO full or the ring disabled,
stopped or full is dropped, counted in the ring's ``DROPS`` and raises
``RECORD_DROPPED``. A write error stops ring 2 and raises ``AXI_ERROR``.
The measurement ring still goes first between bursts, and the dump and
symbol rings take turns.

Registers
---------

The synchronizer's registers follow the rules of ``doc/interface.rst``
(Registers). Each channel ``c`` has a block of 0x20 bytes at
``0x09000 + 0x20 c``. The writable registers are staged and become active at
the channel's next start, so they can be written at any time.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - ``SYNC_CHAN_CTRL``
     - RW
     - [1:0] MODE, [2] SYMBOLS, [5:4] ROTATION, [14:8] TOLERANCE, [19:16] CONFIRM, [27:24] LOSS
   * - 0x04
     - ``SYNC_ALIGN``
     - RW
     - [6:0] DATA_INDEX, [12:8] SYMBOL_PERIODS (1 to 20)
   * - 0x08
     - ``BIT_SYNC``
     - RW
     - [4:0] BIT_PERIODS (2 to 20), [15:8] BIT_COUNT (1 to 255), [23:16] BIT_FACTOR
   * - 0x0C
     - ``SYNC_STATUS``
     - RO
     - [2:0] STATE, [3] LOST, [4] POLARITY, [12:8] BIT_OFFSET (``j1``), [23:16] SCORE, the last compare's ``m`` (``PILOT``) or ``c1`` (``BIT``)
   * - 0x10
     - ``SYMBOLS``
     - RO
     - symbols made since the channel's start, saturating

The range checks look at the register value after the byte strobes are
applied. A write of ``SYMBOL_PERIODS`` outside 1 to 20, of ``BIT_PERIODS`` outside 2
to 20 or of ``BIT_COUNT`` = 0 ends with PSLVERR and changes nothing. The
registers reset to 0, except ``SYMBOL_PERIODS`` to 1, ``BIT_PERIODS`` to 20,
``BIT_COUNT`` to 1 and ``BIT_FACTOR`` to 8. Offsets 0x14 to 0x1C and the
blocks of channels 48 and above (0x09600 to 0x09FFF) answer PSLVERR.

The C register header gives every channel register the prefix
``SYNC_CHAN_`` (``BZ_SYNC_CHAN_ALIGN``, ``BZ_SYNC_CHAN_BIT_SYNC``,
``BZ_SYNC_CHAN_STATUS``, ``BZ_SYNC_CHAN_SYMBOLS``), so that they stay apart
from the front end's ``SYNC_CTRL``, and names the ``BIT_SYNC`` fields
``PERIODS``, ``COUNT`` and ``FACTOR``.

Global registers sit at 0x800:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x800
     - ``SYNCED_LO``
     - RO
     - one bit per channel 0 to 31, state ``SYNCED``
   * - 0x804
     - ``SYNCED_HI``
     - RO
     - channels 32 to 47 in [15:0]
   * - 0x808
     - ``SYNC_ERROR``
     - RO
     - [0] SYNC_LATE (sticky until reset)

The other addresses from 0x800 to 0x8FF answer PSLVERR. The channel
``STATUS`` register (``doc/tracking.rst``) shows [12] SYNCED and [13]
SYNC_LOST, copies of the channel's state and ``LOST`` bit.

New ``IRQ_STATUS`` bit: 15 ``SYNC_LOST``, raised when any channel drops its
sync.

Timing
------

.. list-table::
   :header-rows: 1

   * - Path
     - Bound
   * - dump to sync or unsync command
     - at most 32 cycles
   * - dump to symbol record at the DMA
     - at most 32 cycles
   * - partial-sum path through the inject stage
     - one cycle

The 128-bit compare is a pipelined XOR and population count. The per-channel
state sits in a RAM with one read and one write port. A dump reads its
channel's word and writes it back nine cycles later, which is safe because
two dumps of one channel are at least two blocks apart. The dump to command
latency is 11 cycles and the dump to symbol latency 13 cycles.
