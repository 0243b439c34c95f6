Tracking core specification
===========================

The tracking core correlates every active channel against every block on a
fixed schedule, integrates the results and hands dump records to the loops.
This page fixes what the host sees of it (channel registers, commands, code
RAM) and the arithmetic of the replica, the correlation and the integration,
exactly enough for a bit-exact model. It extends ``doc/interface.rst``, whose
rules on registers (wait states, PSLVERR, byte strobes) apply here too.

Channels and the schedule
-------------------------

Channel ``c`` (0 to 47) runs in slice ``c / 12``, slot ``c % 12``. For each
block descriptor the scheduler runs one round: the four slices run their 12
slots in lockstep, each slot 32 cycles long, with the context of the next
slot prefetched while a slot runs. A slot exists whether or not its channel
is active, so the schedule never depends on load. A round for 48 active
channels ends within 420 cycles of its start.

A normal block is correlated. A lost or erased block is coasted, and so is
a block whose round starts while more than two blocks are queued. A coasted
block advances the NCOs and code generators by 64 samples exactly as if it
had been correlated, its epochs are counted and captured, and its partial
sums are zero. A coast slot lasts 32 cycles like a tracking slot. A run of
erased blocks is coasted one block per round. Which blocks after a gap are
coasted depends on the rounds' timing, and ``COAST_ROUNDS`` and the dumps'
coasted counts show it.

A descriptor with ``time_lost`` set stops every active channel at its first
block (``LAST_RESULT`` = 5, ``CHANNEL_STOPPED`` interrupt). The stop travels in
band as for a host stop. The same descriptor refuses every ``START`` that is
still waiting for a later block, because its code phase was computed for
block numbers that no longer match real time (see Time lost and pending
starts).

Each round reads its block from the ring once per slot and frees the ring
slot when the round ends.

Descriptors wait in a queue of 32 entries. A lost block without a ring slot
does not take an entry of its own when the newest entry is also a run of lost
blocks without a ring slot: the run grows by one block. If the new block
carries an epoch and the run has none, the run takes it (``epoch_offset`` =
64 times the run length before the merge plus the block's offset, and the
block's ``sync`` flag). A new entry is used when both carry an epoch, when the
run already holds 2,047 blocks, or when the run is the only entry and its last
round starts in that cycle. Entries without a ring slot fill at most 24
entries, so a block that holds a ring slot always finds room.

With epochs at least 8,192 samples apart, the queue holds the backlog of any
gap that does not saturate. A gap of 1,000 blocks is caught up in about 3,000
block times. If a descriptor finds no room anyway (epochs much closer
together during a long gap), it is dropped, ``SCHED_STATUS.QUEUE_OVERFLOW``
is set, and the next descriptor let in is treated as ``time_lost``, so every
active channel stops there.

Channel registers
-----------------

Each channel has a 128-byte block of shadow registers at ``0x04000 + 0x80 c``.
A command uses the channel's shadows as they are when it applies, so a write
to a shadow of a channel whose ``STATUS.PENDING`` is set ends with PSLVERR and
changes nothing. So does a write to the shadows of a channel for which the
window is preparing an acquisition handoff, from the take until its
``START`` is sent or the handoff is answered without one (FFT acquisition
specification, Handoff into the command path). Accesses to the channel, pattern and code RAM windows can
take up to 40 cycles (``PREADY`` stays low until they end).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``CODE``
     - [13:0] CODE_LENGTH (chips per code period, 128 to 16,383), [16] DATA_LFSR, [17] PILOT_LFSR (0 takes the component's code from RAM, 1 from its LFSR pair)
   * - 0x04
     - ``RAM_BASE``
     - [12:0] DATA_BASE, [28:16] PILOT_BASE, chip addresses in the channel's code RAM
   * - 0x08
     - ``DATA_LFSR_TAPS``
     - [15:0] register A taps, [31:16] register B taps
   * - 0x0C
     - ``DATA_LFSR_INIT``
     - [15:0] register A initial state, [31:16] register B initial state
   * - 0x10
     - ``PILOT_LFSR_TAPS``
     - as for data
   * - 0x14
     - ``PILOT_LFSR_INIT``
     - as for data
   * - 0x18
     - ``LFSR_STAGES``
     - stages minus one: [3:0] data A, [7:4] data B, [11:8] pilot A, [15:12] pilot B
   * - 0x1C
     - ``DATA_SUBCARRIER``
     - 32-entry pattern, bit k for entry k
   * - 0x20
     - ``PILOT_SUBCARRIER``
     - as for data
   * - 0x24
     - ``SPACING``
     - tap offsets in 1/32 chip, 0 to 64: [6:0] DATA_EL, [14:8] PILOT_EL, [22:16] PILOT_WIDE
   * - 0x28
     - ``CARRIER_RATE``
     - signed, carrier cycles per sample times 2^32
   * - 0x2C
     - ``CODE_RATE_LO``
     - code rate bits [31:0], chips per sample times 2^40
   * - 0x30
     - ``CODE_RATE_HI``
     - [7:0] code rate bits [39:32]; bit 39 must be 0
   * - 0x34
     - ``CARRIER_PHASE``
     - start carrier phase, cycles times 2^32
   * - 0x38
     - ``CODE_CHIP``
     - [13:0] start chip
   * - 0x3C
     - ``CODE_FRACTION``
     - start chip fraction bits [39:8]; bits [7:0] start at 0
   * - 0x40
     - ``INTEGRATION``
     - [4:0] DATA_LENGTH, [12:8] PILOT_LENGTH (code periods, 1 to 20), [23:16] DATA_SECONDARY_LENGTH, [31:24] PILOT_SECONDARY_LENGTH (chips, 0 to 128, 0 for none)
   * - 0x44
     - ``SYNC``
     - [6:0] PILOT_INDEX, [8] PILOT_POLARITY, [22:16] DATA_INDEX, [24] DATA_POLARITY
   * - 0x48
     - ``TARGET_BLOCK``
     - low 32 bits of the block number at which the command applies
   * - 0x4C
     - ``COMMAND``
     - WO: [2:0] OPCODE, [13:8] OFFSET (sample in the target block, ``RATES`` only)
   * - 0x50
     - ``STATUS``
     - RO: [0] ACTIVE, [1] PENDING, [6:4] LAST_RESULT, [11:8] GENERATION, [12] SYNCED, [13] SYNC_LOST (synchronizer specification, Registers)
   * - 0x54
     - ``DATA_LFSR_STATE``
     - [15:0] register A, [31:16] register B: the states that produce chip ``(CODE_CHIP - 2) mod CODE_LENGTH``, used by ``START``
   * - 0x58
     - ``PILOT_LFSR_STATE``
     - as for data

The secondary patterns sit at ``0x06000 + 0x20 c``: words 0 to 3 hold the data
pattern (word ``w`` bit ``j`` is chip ``32w + j``) and words 4 to 7 the pilot
pattern. The integration unit reads them directly, so the window refuses a
write to the pattern of channel ``c`` while the channel is held: from the
cycle in which ``STATUS.ACTIVE`` is set until the integration unit has taken
the record of the block in which the channel stopped (by ``STOP`` or
``time_lost``). A refused write ends with PSLVERR and changes nothing. Reads of the
pattern window return 0.

The integration unit takes a pattern write into a one-entry holding register
and moves it to the store in a cycle the turn leaves free. A write therefore
waits only while the write before it is still held, and it is refused if the
channel is held in the cycle the window takes the access (the first cycle of
``PENABLE``, unless a handoff holds the window) or in any cycle that it waits.
A write that ends without PSLVERR is in the store at most six cycles after
its ``PREADY`` cycle. Writes are stored in the order they end, and a partial
write merges into the word as the earlier writes left it. The first read of a
started channel's pattern comes after its first slot has ended, more than 32
cycles after ``ACTIVE`` is set. So a write that waits across a ``START`` is
refused, and a write taken before ``ACTIVE`` is set is used by the ``START``.

After a ``STOP`` the hold ends at a fixed cycle. ``ACTIVE`` reads 0 from cycle
``F``, the cycle before the job of the channel's slot in the round of the
target block. The stop block's partial-sum record leaves the slice at ``F +
67``, and the integration unit writes the channel's state back for it 13 +
8 (c / 12) cycles later. Pattern writes are taken from cycle ``F + 81 + 8 (c /
12)`` on, which is six cycles before the dump slot of that record (the
record makes no dump). Writes whose access is taken in an earlier cycle are
refused. For channel 33 (slice 2), for example, a write taken at ``F + 96``
ends with PSLVERR and one taken at ``F + 97`` is written. Every dump of the
channel has left the integration unit long before ``F``, because the stop
block makes no dump and the dump of the block before it leaves at most 64
cycles after the end of that block's slot, 384 cycles or more before the
stop block's job. The same hold follows a ``time_lost`` stop.

The code RAM of channel ``c`` (8,192 chips in the default build) is
write-only at ``0x10000 + 0x400 c``: word ``w`` bit ``j`` is chip ``32w + j``.
A write to the code RAM of an active channel, or of a channel with a pending
``START``, ends with PSLVERR and changes nothing. Reads return 0.

Byte strobes are honored in both windows. The RAMs have no byte write, so a
write with partial strobes reads the stored word first and merges the new
bytes into it. It can wait a few cycles longer than a full-word write, within
the 40-cycle limit.

The acquisition engine reads the code RAM one word at a time through a read
port of each slice, with the window's layout. ``bz_acq_code_port`` sends a
read for channel ``c`` to slice ``c / 12`` with the index ``c mod 12`` within
that slice (12 is ``Cfg.chans_per_slice``). The read has the lowest priority
on the RAM port and takes only a cycle that the window burst and the host
writes leave free, so it never delays a burst or a host write. A write with
partial strobes leaves one cycle free between its read and its merged write,
and a waiting read can take it. The word is on ``code_read_data_o`` with
``code_read_data_valid_o`` exactly two cycles after the cycle in which the
slice takes the read. The router registers it once more, holds it until the
engine takes it, and keeps at most one read in flight.

Scheduler registers
-------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x300
     - ``SCHED_STATUS``
     - RO
     - [0] LATE_UPDATE (sticky, a loop update arrived after its block was prefetched), [1] QUEUE_OVERFLOW (sticky until reset, a descriptor was dropped), [7:4] descriptors queued, saturating at 15
   * - 0x304
     - ``ROUND_BLOCK_LO``
     - RO
     - block number of the last round started, low word
   * - 0x308
     - ``ROUND_BLOCK_HI``
     - RO
     - high word
   * - 0x30C
     - ``ROUNDS``
     - RO
     - rounds run, saturating
   * - 0x310
     - ``COAST_ROUNDS``
     - RO
     - coasted rounds, saturating
   * - 0x314
     - ``ROUND_CYCLES_MAX``
     - RO
     - longest round so far, in cycles from its first prefetch to its last partial-sum record

New ``IRQ_STATUS`` bits: 8 ``CMD_REJECTED``, 9 ``LATE_UPDATE``, 10
``CHANNEL_STOPPED``.

Commands
--------

A command applies when the scheduler prefetches the channel for the round of
its target block. The block numbers are compared modulo 2^32. When the
channel is prefetched for block ``b`` while a command is pending:

* if ``TARGET_BLOCK = b``, the command is applied (``LAST_RESULT`` = 1);
* if ``TARGET_BLOCK`` is before ``b`` (``TARGET_BLOCK - b``, as a signed 32-bit
  number, is negative), it is rejected as late (``LAST_RESULT`` = 2);
* otherwise it stays pending.

A ``COMMAND`` write while a command is pending is rejected as busy
(``LAST_RESULT`` = 3) and the pending one is kept. ``STOP``, ``SETTINGS``,
``RATES`` and ``SYNC`` for an inactive channel are rejected as inactive
(``LAST_RESULT`` = 4) when they would apply. A ``START`` that was pending when
time was lost before its target block is refused (``LAST_RESULT`` = 6, see
below). A rejected or refused command raises ``CMD_REJECTED``.

.. list-table::
   :header-rows: 1

   * - ``LAST_RESULT``
     - Meaning
   * - 0
     - no command has resolved since reset
   * - 1
     - applied
   * - 2
     - late, the target block had passed
   * - 3
     - busy, a command was already pending
   * - 4
     - inactive, the channel was not active
   * - 5
     - the channel was stopped by a ``time_lost`` descriptor
   * - 6
     - ``START`` refused, time was lost before its target block

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Effect from the first sample of the target block
   * - 1
     - ``START``
     - Generation plus one, channel active. Every NCO, code and integration setting is loaded from the command. A ``START`` to an active channel restarts it.
   * - 2
     - ``STOP``
     - Channel inactive. No partial sums are made for the target block or later.
   * - 3
     - ``SETTINGS``
     - New ``SPACING`` from the target block. New ``INTEGRATION`` lengths from the first integration that starts at or after the first sample of the target block.
   * - 4
     - ``RATES``
     - New carrier and code rates from sample ``OFFSET`` of the target block (see the NCO rules). The loop processor seeds its filters from them (loop processor specification, Settings and channel state).
   * - 5
     - ``SYNC``
     - Secondary wipe-off starts with the first code period that begins at or after the first sample of the target block, with that period's indices and polarities taken from ``SYNC``.

Time lost and pending starts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``START`` carries a code phase for its target block, which the host or the
acquisition handoff computed from block numbers that were valid when it was
written. Once time is lost, later block numbers no longer count real samples,
so such a ``START`` would apply with the wrong phase. We refuse it instead.

Every descriptor with ``time_lost`` set counts: a saturated gap, a
sample-domain reset, and the descriptor let in after a queue overflow. Let
``b`` be its first block. When a slot is prefetched for the round of block
``b``, the channel's ``START`` is refused if it was pending in the slot's
select cycle (four cycles before its job) and ``TARGET_BLOCK - b``, as a
signed 32-bit number, is positive. The refused ``START`` is never applied. It
sets ``LAST_RESULT`` = 6, clears ``PENDING`` and raises ``CMD_REJECTED``, in
the cycle where an applied command would have been applied. If its shadow
words have not been copied yet at that prefetch, it stays pending and is
refused at the channel's first prefetch after the copy, whatever its target.

Only the pending ``START`` and the run's first block take part:

* A ``START`` for block ``b`` itself applies, and the channel then stops with
  ``LAST_RESULT`` = 5. One for a block before ``b`` is late (2).
* A ``START`` taken by the scheduler in the select cycle or later, which
  includes one written after ``CHANNEL_STOPPED``, is judged by the usual
  rules at later prefetches, even for a later block of the same run.
* When the channel was active at ``b``, the descriptor also stops it and
  raises ``CHANNEL_STOPPED``, and ``LAST_RESULT`` shows 6, not 5.
* Other opcodes are not refused. A channel with a ``STOP``, ``SETTINGS``,
  ``RATES`` or ``SYNC`` pending is inactive after ``b``, so the command is
  rejected as inactive when it would apply.
* A ``COMMAND`` write that the scheduler takes in the cycle the ``START`` is
  refused is accepted, as for any command that meets a resolution.

The prefetch of slot 0 for block ``b`` also drops every loop update that
the pending-update table holds, and no update is handed out there. Every
channel stops at ``b``, and blocks are skipped only ahead of such a
descriptor, so an update whose block never got a round is never applied to a
later block whose number matches it in the low 32 bits. An update that the
table stores in that cycle or later is kept as usual.

For example, a host ``START`` for block 200 is pending while the sample FIFO
overflows long enough to saturate the gap counter, and the run of lost blocks
starts at block 150. At the prefetch of the channel for block 150 the
``START`` is refused with ``LAST_RESULT`` = 6. The host finds the gap through
the time base, computes a new phase and writes a new ``START``.

Replica and correlation
-----------------------

Per channel the replica state is the carrier phase ``phi`` (32 bits), the
carrier rate ``w`` (signed 32 bits), the whole-cycle count ``cycles`` (signed
32 bits, wrapping), the chip ``n`` (14 bits), the fraction ``f`` (40 bits),
the code rate ``r`` (40 bits) and the period count ``p`` (32 bits, wrapping).
For every sample of a block, in order, the slice uses the state and then
advances it::

    k      = phi[31:29]
    cos, sin from the table below
    Iw     = I * cos + Q * sin
    Qw     = Q * cos - I * sin

    phi'   = phi + w                  modulo 2^32
    cycles' = cycles + 1   if w >= 0 and phi' < phi
            = cycles - 1   if w < 0 and phi' > phi
    f'     = f + r                    modulo 2^40, carry out c
    n'     = n + c, and if n' = CODE_LENGTH then n' = 0 and p' = p + 1

.. list-table:: Carrier table
   :header-rows: 1

   * - ``k``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - cos
     - 3
     - 1
     - -1
     - -3
     - -3
     - -1
     - 1
     - 3
   * - sin
     - 1
     - 3
     - 3
     - 1
     - -1
     - -3
     - -3
     - -1

A rate change that applies from sample ``a`` (``RATES`` with ``OFFSET``, or a
loop update) changes the rates used for the advance of sample ``a`` and every
later sample. The state used by sample ``a`` itself comes from the old rates. A block takes at most one rate change per channel. When a ``RATES``
command applies, the loop update pending for the channel is dropped, whether
it was due in the same block or in a later one. For a ``RATES`` in block
``b``, that is the update of a loop dump that ended in block ``b - 2``
(due in ``b``) or ``b - 1`` (due in ``b + 1``), which the loop processor
computed before it saw the command. The drop is made in the cycle of the
channel's slot job for block ``b`` and also takes an update that the table
stores in that cycle. An update stored later is kept as usual, because the
loop processor computes it from the rates of the command.

Each tap ``t`` has an offset ``d`` in 1/32 chip: data early ``+DATA_EL``, data
prompt 0, data late ``-DATA_EL``, pilot very early ``+PILOT_WIDE``, pilot
early ``+PILOT_EL``, pilot prompt 0, pilot late ``-PILOT_EL``, pilot very late
``-PILOT_WIDE``. For a sample with state ``n, f``::

    x = 32 n + f[39:35] + d
    m = floor(x / 32), then m + CODE_LENGTH if m < 0, m - CODE_LENGTH if m >= CODE_LENGTH
    u = x mod 32                      (0 to 31)
    v = code(m) * sub(u)

where ``code(m)`` is the component's chip ``m`` and ``sub(u)`` its subcarrier
pattern entry ``u``, each mapped from bit 0 to +1 and bit 1 to -1. BPSK uses
the pattern 0x00000000 and SinBOC(1,1) 0xFFFF0000. The tap adds ``v * Iw`` to
its I sum and ``v * Qw`` to its Q sum.

Chip ``m`` of a RAM component is bit ``BASE + m`` of the channel's code RAM,
modulo the code RAM's size (8,192 chips in the default build). For an LFSR
component, registers A and B (``a`` and ``b`` stages) are loaded with their
initial states at chip 0, chip ``m`` is ``A[a-1] xor B[b-1]`` after ``m``
steps, and one step shifts each register left by one with the parity of
(register and taps) entering at bit 0, masked to its stages. The sequence
restarts at every code period.

The noise tap uses a sequence that no satellite transmits. In slice ``s`` for
internal block number ``B`` it starts from ``(B[30:0] xor seed(s))`` (all
zeros replaced by 1), steps the 31-bit register ``x^31 + x^28 + 1``
(feedback ``q[30] xor q[27]`` shifted in at bit 0) once per sample after
use, and takes ``q[30]`` as the chip, mapped like a code chip (0 to +1, 1 to
-1). The seeds are 0x1B2C3D4E, 0x2C3D4E5F, 0x3D4E5F60 and 0x4E5F6071 (bit 31
ignored). It correlates the data component's wiped samples ``Iw, Qw``.

A sample belongs to the period ``p`` that it uses. The slice keeps two sets of
the nine complex sums per block, one for the samples of the period current at
the block's first sample (before) and one for the next period (after). The
code epoch is the first sample of the next period. Because a period is at
least 128 samples, a block holds at most one epoch.

Integration and dump
--------------------

Data taps (early, prompt, late) integrate over ``DATA_LENGTH`` code periods
and pilot taps (all five) over ``PILOT_LENGTH``. The noise tap follows the
data component without wipe-off. Accumulators are 32 bits and wrap.

Before a ``SYNC`` has applied, a component integrates one code period, and
its sums are added as they are. From the period named by ``SYNC``, each
period's sums are multiplied by the component's secondary chip before they
are added. The chip of a period with index ``i`` is pattern bit ``i`` mapped
from 0 to +1 and 1 to -1, negated when the polarity is 1, and the index
advances by one per period modulo the secondary length (a length of 0 means
no secondary code, chip +1). An integration of a component ends after every
``LENGTH`` periods counted from the ``SYNC`` period, so integrations are
aligned to it. After a ``SETTINGS``, integrations of the new length are
counted from the start of the first one. The host chooses data lengths that divide the data symbol.

The synchronizer applies its own commands to a partial-sum record on its way
to the integration unit. A record whose ``sync`` flag it set is integrated
exactly as if a host ``SYNC`` had applied in that block. A record with its
``unsync`` flag ends the wipe-off: from the first code period that begins at
or after the record's first sample, both components stop their secondary
wipe-off and integrate one code period again, as before a ``SYNC``. An
integration in progress ends at that period with the periods so far as its
length, and its dump still shows the wipe-off that was on for it.

After a ``START`` the samples before the channel's first code epoch are
discarded, and integration begins with the first full period.

A dump record is made at every code epoch where the data or the pilot
integration ends. It carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - channel, generation
     - the channel and its generation
   * - data_end, pilot_end
     - which integrations end here
   * - data_length, pilot_length
     - their lengths in periods
   * - data_wiped, pilot_wiped
     - secondary wipe-off was on for the integration
   * - settings_generation
     - counts ``SETTINGS``, ``SYNC`` and unsync commands applied to the channel since its start
   * - coasted
     - blocks in the integration that were coasted (saturating at 255)
   * - end_index
     - internal index of the code epoch (the first sample of the next period); in a coasted block, the block's first sample, with ``end_coasted`` set
   * - period
     - period count ``p`` of the period that ended
   * - sums
     - 32-bit I and Q of data early, prompt, late, pilot very early, early, prompt, late, very late and noise; the fields of a component that did not end are 0
   * - data and pilot period powers
     - ``nI``, ``nQ`` (23 bits signed) and ``wb`` (40 bits unsigned) of each component, below; 0 for a component that did not end. They go to the loop processor only, and the DMA's dump record does not carry them.

For the C/N0 estimate of long dumps (loop processor specification, C/N0
estimator) the unit also squares the prompt of every code period. For each
channel and component it keeps the prompt's sum over the current period (I
and Q, 32 bits, wrapping), made of the same wiped terms as the integration,
so at each epoch it holds the sums ``xI`` and ``xQ`` of the period that
ended, which are exactly that period's share of the integration. They thus
include the period's secondary chip, which matters because ``r`` below is
not odd (``r(2)`` = 1 but ``r(-2)`` = 0). Each is
rounded to a step of 4::

    r(x) = clamp((x + 2) >>> 2, -2^17, 2^17 - 1)      x + 2 taken in 33 bits

and every period of an integration adds::

    nI += r(xI),  nQ += r(xQ),  wb += r(xI)^2 + r(xQ)^2

from 0 at the start of the integration. The dump carries the totals of the
components that end. An integration of ``L`` periods thus has exactly ``L``
terms, and the period discarded after a ``START`` counts in none. Its
narrowband sums ``nI`` and ``nQ`` come from the same rounded values as
``wb``, so the two powers have exactly the same scale. The noise of one
period is about ten steps or more even for a period of 128 samples, so the
rounding adds under 0.1% to the noise. The clamp is reached only by a period sum
above ``2^19``. With input noise of about 2.5 steps of the 4-bit samples, a
4 ms period at 75 Msps stays inside it up to 60 dB-Hz. For example, period sums of 401, -402 and -399 round
to 100, -100 and -100.

The integration unit takes the records of a slot one every eight cycles in
slice order, on a phase tied to the scheduler's 32-cycle slot because both
count from the core reset. The dump of channel ``c`` therefore leaves the unit
exactly ``20 + 8 (c / 12)`` cycles after the channel's partial-sum record
leaves its slice, which is 20, 28, 36 or 44 cycles for slices 0 to 3. This
holds for tracking and coasted slots alike and for any number of active
channels. The unit never waits for the loop processor, the synchronizer or the
DMA, which take each dump in the cycle it leaves. The dump thus leaves within
64 cycles of the end of its slot.

Settled details
---------------

These rules settle cases that the sections above leave open.

* A code epoch on the first sample of a block is not flagged in that block's
  record. It shows only in the record's period, which is one above the last
  one, and all the block's sums belong to the new period. The dump it ends is
  made in that block's round with ``end_index`` = 64 times the block number.
* ``START`` loads ``p`` = 0 and ``cycles`` = 0. The first sample after a
  ``START`` is never an epoch, so a start exactly on chip 0 with fraction 0
  discards that whole period.
* In a dump, a component that did not end has its sums, length and wiped
  flag all 0. ``data_wiped`` and ``pilot_wiped`` are set after a ``SYNC`` even
  with a secondary length of 0.
* ``coasted`` counts, for each ending component, the coasted blocks that hold
  samples of its integration, and the record takes the larger count. A block
  that holds samples of two integrations counts in both.
* ``settings_generation`` counts a ``SETTINGS``, ``SYNC`` or unsync from the
  block where it applies, so a dump made in that block already includes it.
* A ``SYNC`` and an unsync that wait for the same code period to begin do
  not add up. The one that applied in the later block decides whether the
  period is wiped, and both count in ``settings_generation``. For example,
  with a 4,092-sample period, a ``SYNC`` in block 100 and an unsync in block
  110 that both precede the next epoch leave the channel unwiped.
* An unsync for a channel that is not synced, or not yet past its first
  epoch, changes only ``settings_generation``.
* A ``SYNC`` while already synced ends the integration in progress at the new
  ``SYNC`` period, with the periods so far as its length.
* The capture at an epoch sample that is also the sample of a rate change
  holds the new rates and the phase and chip from the old ones.
* ``time_lost`` in a block where a command also applies: the command applies
  first, then the channel stops with ``LAST_RESULT`` = 5. A ``STOP`` that
  applies in that block leaves ``LAST_RESULT`` at 1. A descriptor with
  ``time_lost`` that covers a run of blocks stops the channels that are active
  at the run's first block, and only there. A ``START`` that was pending at
  that block's prefetch with a later target is refused (Time lost and pending
  starts). A ``START`` written after that prefetch that applies at a later
  block of the run stands. In a run over blocks 100 to 140, for example, a
  ``START`` for block 103 written after the channel's prefetch for block 100
  applies and the channel coasts to the end of the run, while one written
  before it is refused there. The next descriptor with ``time_lost`` stops
  the channel like any other active channel. ``CHANNEL_STOPPED`` is raised
  only for a ``time_lost`` stop.
* A ``COMMAND`` write while a command is pending gives the busy result, not
  PSLVERR. Opcodes 0, 6 and 7 are ignored, and so is a ``COMMAND`` write
  whose ``pstrb[0]`` is clear. ``OFFSET`` is taken as 0 unless ``pstrb[1]``
  is set. Reserved register bits read 0.
* A ``START`` with an LFSR component needs ``*_LFSR_STATE`` to hold the states
  for chip ``CODE_CHIP - 2`` that the initial state and taps produce. The host
  writes them for its own ``START``. For a ``START`` from the acquisition
  handoff the channel window forms them from the channel's shadows and writes
  both words itself (FFT acquisition specification, LFSR states).
* Code RAM and pattern contents are not cleared by a core reset, so the host
  writes them again after one.
* A loop update that arrives after its block was prefetched is dropped and
  sets ``LATE_UPDATE``. A slot counts as prefetched from its select cycle,
  four cycles before its job, and an update counts from the cycle after its
  valid, so it must be valid at least two cycles before the select.
* A command takes part only once the scheduler has copied its shadow words.
  Behind 48 ``START`` commands this takes up to about 1,060 cycles, so the
  host writes a command at least two block times before its target block, or
  it may be rejected as late.
* A newer loop update for a channel replaces the one still pending.
* ``ROUND_CYCLES_MAX`` counts from the context read of slot 0, one cycle
  before its job, to the last partial-sum record of the round.
* When a ``SETTINGS`` changes a secondary length while the channel is synced,
  the index steps into the next period modulo the length in force for the
  period that just ended, and a length of 0 leaves the index where it is.

Measurement capture
-------------------

In the round of a block that carries an epoch strobe, the slice captures each
active channel's state at the epoch sample (before its advance): ``p``,
``n``, ``f``, ``cycles``, ``phi``, ``w`` and ``r``.
