Batz-GNSS architecture
======================

Batz-GNSS tracks 48 channels on one band from a stream of 4-bit complex
samples, with the code and carrier loops closed in hardware. We cut the
stream into blocks of 64 samples, and every active channel correlates every
block on a fixed slot schedule. Because of this, the time from a sample to
its effect on a loop never depends on load. A new NCO rate takes effect
exactly 128 samples after the end of the integration that produced it, and
every channel's measurement is latched on the sample that carries the epoch
strobe.

This page describes the units and the rules they share. What is seen at the
ports and registers is in ``doc/interface.rst``, and the tracking core's
registers, commands and arithmetic are in the tracking core specification
(``doc/tracking.rst``), the loop processor's in ``doc/loops.rst``, the
records and rings in ``doc/records.rst`` and the synchronizer's in the
synchronizer specification, and the acquisition engine's in the FFT
acquisition specification (``doc/acquisition.rst``). Every unit is built and
placed in ``bz_gnss_top``.

Timeline
--------

The core runs at 600 MHz and the sample clock at up to 75 MHz, so the core
has eight cycles per sample and 512 cycles per block. A round is the pass of
all 48 channels over one block. Each of the four correlator slices runs 12
slots of 32 cycles at two samples per cycle, which is 384 cycles, or 75% of
the block. The rest absorbs the context swap and lets the schedule catch up
after lost blocks.

Block ``b`` holds the samples with internal index ``64b`` to ``64b + 63``.
The internal index counts samples since the core left reset. The index in
records adds an offset that only a time sync changes, so a time sync never
moves a block boundary.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
     - State
   * - Sample input
     - ``bz_sample_in``, ``bz_si_*``
     - async FIFO, DC removal, AGC histogram, pulse blanking, sample counter, time base, epoch timer, block forming
     - built
   * - Block buffer
     - ``bz_block_buf``
     - ring of eight blocks, one write and one broadcast read port, lost blocks
     - built
   * - Scheduler and context store
     - ``bz_chan_sched``, ``bz_ctx_store``
     - rounds and slots, context load and store, commands at block boundaries, pending updates, coasting
     - built
   * - Replica generator
     - ``bz_replica``
     - carrier and code NCOs, code RAM and LFSR pairs, subcarrier, taps
     - built
   * - Correlator slice
     - ``bz_corr_slice``
     - wipe-off and nine complex taps at two samples per cycle, epoch capture
     - built
   * - Integration and dump
     - ``bz_integ``
     - coherent accumulation, secondary-code wipe-off, dump records
     - built
   * - Loop processor
     - ``bz_loop_proc``, ``bz_loop_*``
     - discriminators, loop filters, aiding, lock detectors, C/N0
     - built
   * - Secondary-code and bit sync
     - ``bz_sync``, ``bz_sync_inject``
     - pilot pattern search, bit alignment, sync and unsync commands on the partial-sum path, loss of sync, soft symbols
     - built
   * - FFT acquisition
     - ``bz_acq``
     - capture, radix-4 FFT search, peaks, handoff
     - built
   * - Measurement latch
     - ``bz_meas``
     - measurement record at the epoch sample
     - built
   * - Record DMA
     - ``bz_dma``
     - dump, measurement and symbol rings in memory over AXI4
     - built
   * - Host interface
     - ``bz_host``
     - APB4 registers, address decode for every unit's registers, interrupts, acquisition handoff into the command path
     - built

Front end
---------

Sample domain
~~~~~~~~~~~~~

``bz_si_write`` registers the sample port and ``epoch_i``, turns strobes into
per-sample marks, and decodes each mark as an epoch start or a continuation.
We decode in the sample domain because only there is the order of accepted
samples, dropped ones included, known. The epoch timer also lives here. Its
enable and mode come through synchronizers. Its period crosses without one
into a register that loads only while the synchronized enable is low, so the
timer runs with a period that cannot change under it, even when a core reset
clears the host's register.
A sync send request arrives through a four-phase level handshake and its
completion goes back the same way.

Samples go into a 16-entry asynchronous FIFO of 36-bit entries. An entry is
either a sample (I, Q and the two epoch bits) or a gap (count, epoch position
and flags). When the FIFO is full the write side counts dropped samples and
writes one gap entry when room returns, in place of the sample of that edge.

FIFO resets
~~~~~~~~~~~

``bz_async_fifo`` keeps a Gray pointer set in each domain and resets each set
only with its own domain's reset. We never clear a pointer asynchronously
from the other domain, because the logic behind it keeps running and could
see the flags change just before its clock edge. Instead each side's reset
raises a clear request that the far side sees through a synchronizer. The far
side stops transferring, clears its own pointers on its own clock and raises
an acknowledge, and the request and acknowledge then fall in turn. A side
transfers only when it is out of reset and neither handshake is in progress,
so even a one-cycle reset pulse closes the FIFO on both sides until both
pointer sets are clear. The core side learns of a sample-domain reset from
the request and treats it like lost time.

Core side
~~~~~~~~~

The core side reads at most one entry per cycle. The raw samples feed the AGC
histogram, then DC removal, then the blanker's eight-entry delay line. The
block former gives each sample its internal index, advances the counter by
the count of a gap, decodes epochs and sync epochs, applies an armed time
sync and pushes one descriptor per block or per run of erased blocks. The
64-bit counter and the offset arithmetic are split into 32-bit halves with a
registered carry.

Block buffer
~~~~~~~~~~~~

The ring holds eight blocks as 32 words of two samples each (4,096 bits of
flops behind the 1R1W wrapper). Samples are paired before the write, and the
read port returns a pair per cycle for the four slices. Slots are taken in
order at a block's first sample and freed in order by the scheduler. A block
that finds every slot held is lost, and its descriptor still goes out with
its epoch, so the tracking core can coast it.

Tracking core
-------------

Schedule
~~~~~~~~

``bz_sched_seq`` keeps up to 16 descriptors and gives each block one round.
A free-running 32-cycle tick paces the round: at tick 27 the next slot is
picked, ticks 28 to 31 select the channel, compare its pending command with
the round's block, decide and read its context, and the job leaves at tick
0. The slot's samples are read from the ring 31 cycles after its job, so the
replica has a full slot to prepare while the previous slot streams. Each
slice keeps the context of its 12 channels in its own RAM
(``bz_ctx_store``) and writes it back after the slot.

Host commands are copied from the shadow registers as soon as they are
written (``bz_cmd_loader``), because a ``START`` needs 19 shadow words and all
four slices can start a channel in the same slot. The channel table and the
command rules sit in ``bz_sched_cmd``, the pending loop updates in
``bz_update_table``.

All four slices run in lockstep on the same block. While slot ``k`` runs, the
context for slot ``k + 1`` is prefetched and the one for slot ``k - 1`` is
written back. A round for block ``b + 2`` never starts before every loop
update from round ``b`` is written. With more than two blocks queued, the
older ones are coasted.

A coast slot lasts 32 cycles, like a tracking slot. Each slot still delivers
four partial-sum records, and the integration unit takes one record per eight
cycles, so records never arrive faster than it takes them. Any round,
coasted or not, then finishes within 420 cycles including the context swaps,
and the schedule gains at least 92 cycles on each 512-cycle block time while
it is behind. A backlog of ``k`` blocks is therefore cleared within ``6k``
block times. Every round still waits for the drain of the round two blocks
earlier.

A descriptor with ``time_lost`` set (a saturated gap or a sample-domain
reset) stops every active channel with a status code, and measurements are
flagged invalid until each channel is restarted.

Replica and correlation
~~~~~~~~~~~~~~~~~~~~~~~

Each slice's replica generator prepares a job in one of three banks while
earlier slots stream. It builds a 64-chip window of each component's code,
starting two chips before the block's first chip, from the code RAM (three
words from the window start and three from chip 0, merged where the window
wraps) or from the LFSR pair, which steps two chips per cycle. The carrier and
code NCOs then advance two samples per cycle, and a sample's replica leaves
six cycles after it. The code NCO adds its 40-bit fraction in two 20-bit
halves on consecutive stages, which is safe because a word moves the chip by
one at most.

The slice starts the replica ahead of the samples and wipes every sample for
the four carrier phases with a positive sine, so the replica only picks a
product and its sign. The sign merges with the code chip in the tap adders,
written as an inversion with a carry-in, so two samples and the running sum
go through one three-input adder per tap. Each tap keeps sums for the
current and the next code period, and the slot ends in one partial-sum
record, the updated context and, in an epoch block, the captured NCO state.

Integration
~~~~~~~~~~~

Partial-sum records of the four slices wait in a short queue in
``bz_integ``, which takes one every eight cycles on a fixed phase. In the
first turn a record picks up its channel's integration state and works out
which integrations end at its code epoch and which secondary chips apply. In
the second turn the 17-bit wiped terms are added into the one-port
accumulator RAM (three words of three taps per channel, read in phases 0 to
2 and written in phases 3 to 5) and an ending component hands its sum to the
dump. The drain of a round follows its last record.

The records reach ``bz_integ`` through ``bz_sync_inject``, which delays them
by one cycle and holds one pending synchronizer command per channel. When a
channel's record of the command's target block passes, the stage sets the
record's ``sync`` flag and indices, or its ``unsync`` flag, unless the record
already carries a host command. The integration unit cannot tell the two
sources apart, so a synchronizer ``SYNC`` behaves exactly as a host one. The
scheduler still times its rounds from the slices' own outputs.

Loop timing
~~~~~~~~~~~

Let ``e`` be the sample at which an integration ends. The new rates for that
dump apply from sample ``e + 128``, which lies in block ``b + 2`` when ``e``
lies in block ``b``. The integration unit takes at most 64 cycles from the
end of a slot to the dump record and the loop processor at most 256 cycles
from the dump to the pending update, so a drain wait is at most 320 cycles.

Loop processor
~~~~~~~~~~~~~~

``bz_loop_proc`` takes one dump every eight cycles. Its front half
(``bz_loop_front``) normalizes the loop component's taps to 15 bits and feeds
one pipelined CORDIC in vectoring mode, one vector per cycle: five tap
magnitudes, the prompt angle and the FLL angle of each dump. One pipelined
restoring divider, a quotient bit per stage, forms the normalized code
discriminator. The front half also keeps the FLL history and decides whether a
mostly coasted dump is held. Its latency is fixed at 40 cycles. The filter
half then reads the channel's loop state and active settings, runs the carrier
and code filters on 18x18 multipliers in two stages with the 64-bit
integrators split into registered 32-bit halves, and updates the lock
detectors and the C/N0 estimate alongside. An update leaves at most 66 cycles
after its dump (``make test``, ``loop_proc`` and ``track loop_e128_all48``),
well inside the 256-cycle budget. The
round's drain follows the round's last dump through the same pipeline as a
mark.

We scale the filter gains by the dump's own integration length rather than
keep gains per integration. A length change that lands mid-integration then
never applies the gains of one length to a dump of another (DR-3), and the
staged settings can simply become active at the job that applies the command.

Measurements and records
~~~~~~~~~~~~~~~~~~~~~~~~

``bz_meas`` opens a record at the first job of a round whose block carries an
epoch, collects that round's NCO captures into its one record buffer, and
closes the record at the round's drain. It counts round starts against drains,
because the drain of a round can come after the next round has started. For
DR-5 it follows every channel's loop status and keeps the last state whose
dump ended at or before the epoch sample. The closed record streams to
``bz_dma`` as 98 beats. The DMA keeps an eight-record FIFO each for dump
and symbol records and writes the three rings through one burst engine, with
up to four bursts outstanding under one AXI ID. Between bursts the
measurement ring goes first, and the dump and symbol rings take turns, so a
busy dump ring cannot hold symbols back for long. Responses therefore return in order, and a
ring's write pointer moves with the last response of each record. Neither unit
can stall tracking, because a record that does not fit is dropped and
counted.

Synchronizer
~~~~~~~~~~~~

``bz_sync`` reads every dump record alongside the loop processor, snoops the
slot jobs for starts, stops and settings, and keeps its own copy of the pilot
patterns from the host's pattern writes. Once it has found a channel's
secondary-code or bit alignment, it sends a sync command to
``bz_sync_inject`` for a block two above the dump's, which always arrives
before that block's records. The dumps that follow then show the wipe-off,
the loop processor moves to the pilot discriminator, and the synchronizer
sums the data prompts into soft symbols for ring 2. The host sees the state
in the channel ``STATUS`` bits 12 and 13 and in ``IRQ_STATUS.SYNC_LOST``.

Bit synchronization without a pilot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A GPS C/A-like channel has no pilot and no secondary code. For it the
synchronizer has a data-only mode. It counts sign changes of the data prompt
between consecutive code periods at each of the 20 offsets within a bit,
over a programmable number of bits, and hands the offset with the clear
maximum (above a programmable multiple of the second) to the integration unit
as the bit boundary. A pattern of ones on the pilot taps is not used for
this, because equal data bits match it at any offset.

Acquisition engine
~~~~~~~~~~~~~~~~~~

``bz_acq`` sits beside the tracking core and takes the same processed beats
as the block buffer, so a capture never stalls the sample input. It reads a
RAM-sourced code through ``bz_acq_code_port``, which passes each request to
the slice that holds the channel, where it takes a code RAM cycle that the
window burst and the host writes leave free. A handoff enters the channel
window (``bz_host_chan``) between host accesses, and ``bz_host_handoff``
inside the window runs it. It reads the channel's code and LFSR shadows,
forms the LFSR states for the handoff's chip with ``bz_acq_lfsr_jump`` (a
jump-ahead by polynomial powers, 80 cycles), writes the handoff's eight
shadow words, sends a ``START`` on the command path as a
``COMMAND`` write would, and answers the engine when the channel's
``PENDING`` falls. The ``START`` leaves 97 cycles after the handoff is
taken. Host accesses go on during the reads and the jump, with shadow writes
to that channel refused, and accesses that arrive during the eight writes
wait two cycles more, until the channel's ``PENDING`` and code RAM lock show
the ``START``, so that a shadow write cannot reach the scheduler's copy of
the shadows. If the channel's shadows were never written, we zero them
before taking the handoff, in write cycles that host accesses leave free, so
that a host access never waits for the 23-word sweep on top of its own. An
``ABORT`` withdraws a ``START`` that the window has not taken, and cancels
one it has taken, which the window either drops before its writes or
leaves pending in the scheduler.

Host interface
--------------

``bz_host`` decodes the APB address in the setup phase and selects one
register block. Its own registers, the scheduler status and the channel
windows take the request directly. The loop processor, acquisition engine,
measurement latch, record DMA and synchronizer take it through a register,
so each of these blocks sees the setup and access phases one cycle after
the manager and answers one cycle later (Interface specification,
Registers). Their responses are ORed straight onto ``apb_rsp_o``. In the
cycle of a block's ``PREADY`` the register still holds the finished access,
so we clear its ``PSEL`` and ``PENABLE`` on that edge. Otherwise the block
would see a second access phase on the old request.

The channel shadows sit in a 1R1W RAM, twelve ``fakeregfile_128x64``
macros at full size. The write comes from the APB decode in the same cycle,
so the RAM wrapper registers it, one copy per macro (Implementation, Macro
pins). The write then lands a cycle late, and a read of the same word in
the next cycle takes the registered data. Every reader of the shadows (the
scheduler, host reads and partial writes, ``COMMAND`` and the handoff) sees
the same timing as with a plain RAM.

Verification
------------

The reference model is a C program over DPI, written from the specification.
Its front-end part models the core-side chain and the ring at transaction
level. The testbench learns the FIFO's drop points from the sample indices
that come out, and checks everything the specification fixes around them.
The async FIFO has its own testbench for the clock crossing and the resets.
