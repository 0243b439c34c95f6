Batz-GNSS interface specification
=================================

Batz-GNSS is a GNSS acquisition and tracking baseband for one band. It takes
4-bit complex samples in the front end's sample clock, moves them into the
600 MHz core clock through an asynchronous FIFO, cleans them (DC removal,
pulse blanking), counts them, and cuts them into blocks of 64 samples. The
tracking core correlates every active channel against every block, the loop
processor closes the channels' loops, the synchronizer aligns them to their
secondary codes or data bits, and the FFT acquisition engine searches a
snapshot of the same stream and can start a channel on what it finds.
Software sees the block through APB4 registers and receives its records in
memory through an AXI4 write manager.

This page gives what is seen at the ports, the front end's registers and the
register map as a whole. Each unit's own registers, commands and records are
specified in the unit's document, named in the register map below. Together
they are meant to be complete enough to verify the block from. All numbers
are decimal unless written in hexadecimal with a ``0x`` prefix.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Clock
     - Rate
     - Logic
   * - ``sample_clk_i``
     - up to 75 MHz
     - sample input registers, write side of the sample FIFO, epoch timer
   * - ``clk_i``
     - 600 MHz
     - everything else, APB and AXI included

Each domain has its own active-low reset (``sample_rst_ni``, ``rst_ni``).
Both are asserted asynchronously and released inside the block through a
reset synchronizer, so logic leaves reset two to three cycles of its own
clock after the reset pin rises. At 75 Msps the core has eight cycles per
sample.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - ``sample_clk_i``
     - in
     - 1
     - sample
     - sample clock
   * - ``sample_rst_ni``
     - in
     - 1
     - sample
     - sample-domain reset, active low
   * - ``sample_valid_i``
     - in
     - 1
     - sample
     - a sample is presented on this edge
   * - ``sample_i_i``, ``sample_q_i``
     - in
     - 4 each
     - sample
     - I and Q, two's complement (-8 to 7)
   * - ``epoch_i``
     - in
     - 1
     - sample
     - epoch strobe (see below)
   * - ``epoch_o``
     - out
     - 1
     - sample
     - registered output of the epoch timer
   * - ``clk_i``
     - in
     - 1
     - core
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - core
     - core reset, active low
   * - ``apb_req_i``
     - in
     - struct
     - core
     - APB4 request (``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``, ``pprot``)
   * - ``apb_rsp_o``
     - out
     - struct
     - core
     - APB4 response (``pready``, ``prdata``, ``pslverr``)
   * - ``axi_req_o``
     - out
     - struct
     - core
     - AXI4 manager request, 128-bit data, 64-bit address, 4-bit ID
   * - ``axi_rsp_i``
     - in
     - struct
     - core
     - AXI4 manager response
   * - ``irq_meas_o``
     - out
     - 1
     - core
     - level interrupt: a measurement record was written
   * - ``irq_o``
     - out
     - 1
     - core
     - level interrupt: every other source

The APB and AXI request and response types are type parameters of
``bz_gnss_top`` (``apb_req_t``, ``apb_rsp_t``, ``axi_req_t``,
``axi_rsp_t``). They default to the structs in ``bz_pkg`` and any struct
with the same field names can be used. The configuration parameter ``Cfg``
(type ``bz_cfg_t``) sets every size. Two configurations are shipped and
linted: the default ``BZ_CFG_DEFAULT`` and the small ``BZ_CFG_SMALL``
(top ``bz_gnss_small``), which the proofs and the fast tests use. Figures
elsewhere in the documents are the default build's.

.. list-table::
   :header-rows: 1

   * - Field
     - Default
     - Small
   * - ``num_slices``, ``chans_per_slice``
     - 4 slices of 12 channels
     - 1 slice of 2 channels
   * - ``samples_per_block``
     - 64
     - 64
   * - ``slot_cycles``
     - 32
     - 32
   * - ``ring_blocks``
     - 8
     - 4
   * - ``sample_fifo_depth`` (entries)
     - 16
     - 4
   * - ``code_ram_chips``
     - 8,192
     - 1,024
   * - ``fft_points``
     - 16,384
     - 256
   * - ``capture_periods``
     - 4
     - 1

No input reaches an output combinationally, apart from the asynchronous
assertion of the resets.

Sample port
-----------

A sample is accepted on every rising edge of ``sample_clk_i`` at which
``sample_valid_i`` is high and the sample domain is out of reset. There is no
backpressure. The samples that the FIFO takes after the core leaves reset
are numbered from 0, and this number is the sample's internal index.

Epoch strobe
~~~~~~~~~~~~

``epoch_i`` is sampled on every edge of ``sample_clk_i``, whether or not a
sample is accepted. Each edge at which it is high gives one mark, and each
mark goes to the first accepted sample, at or after that edge, that has no
mark yet. So a strobe on an edge without a sample marks the next accepted
sample, and a strobe of two edges marks two consecutive accepted samples even
when ``sample_valid_i`` has gaps. At most two marks can wait for a sample;
more are discarded.

A marked sample whose previous accepted sample is not marked starts an
epoch. If the accepted sample after it is also marked, the epoch is a sync
epoch. A run of three or more marked samples is one sync epoch. The epoch
period must be at least 128 samples. Dropped samples (see overflow) keep
their marks for this decoding.

When ``EPOCH_CTRL.INTERNAL`` is set, the timer's own output is used in place
of ``epoch_i``, with the same timing as an external loop from ``epoch_o`` to
``epoch_i``. This is for a single instance.

Epoch timer
~~~~~~~~~~~

The timer counts accepted samples while it runs. When an accepted sample
brings the count to ``EPOCH_PERIOD``, the count restarts from 0 and
``epoch_o`` is high for the next sample-clock cycle. If a sync send is
pending (``SYNC_CTRL.SEND``), that epoch is sent as a strobe of two cycles
instead and the pending flag clears. ``epoch_o`` is a flop output and is low
while the timer is stopped or the sample domain is in reset.

``EPOCH_CTRL.TIMER_EN`` and ``EPOCH_CTRL.INTERNAL`` cross into the sample
domain through synchronizers. ``STATUS.TIMER_RUNNING`` is the timer's run
state returned through a synchronizer. ``EPOCH_PERIOD`` and
``EPOCH_CTRL.INTERNAL`` are quasi-static, so a write to them fails with
PSLVERR while ``TIMER_EN`` or ``TIMER_RUNNING`` is set. When the timer
starts, its count starts from 0 and it takes ``EPOCH_PERIOD``, which it keeps
until it stops, so a written period takes effect at the next start.

The timer starts on the third sample-clock edge after ``TIMER_EN`` is set, or
the fourth if the write meets an edge, and counts the samples accepted after
that edge. With a sample on every edge, ``epoch_o`` therefore first rises on
edge ``EPOCH_PERIOD`` + 3 or + 4 after the write (edge 673 or 674 for a
period of 670). The timer stops in the same way on the third or fourth edge
after ``TIMER_EN`` is cleared, and it counts and sends epochs until then. An
epoch whose wrap falls on the edge where the timer stops is an ordinary
one-cycle strobe even with a send pending. The send then stays pending, and
the first epoch after the next start is the sync epoch. A sync epoch whose
first cycle has gone out always gets its second.

In a two-instance system the master's ``epoch_o`` drives ``epoch_i`` of both
instances on one net, both instances share ``sample_clk_i``, and both see the
same ``sample_valid_i`` pattern, so both mark the same sample.

Sample FIFO and overflow
------------------------

Each accepted sample is written into a 16-entry asynchronous FIFO together
with its epoch decoding. The core side reads at most one entry per core
cycle and never stalls.

At the rated clocks the FIFO never fills. It overflows only while the core
clock runs slower than the sample clock or is stopped. Reads reach the write
side through a synchronizer, so the number of samples taken after the core
stops reading varies by a few.

When the FIFO is full, accepted samples are dropped and counted. The count
is 16 bits and saturates at 65,535. The first epoch start among the dropped
samples is remembered with its position in the run, and whether it is a sync
epoch. Later epoch starts in the same run are discarded and raise
``EPOCH_LOST``. At the first edge with room, one gap entry is written in
place of the sample accepted on that edge, which is counted in the gap. If
no sample is accepted on that edge, the gap entry is written alone.

On the core side a gap advances the sample counter by its count, so the
index stays true, and raises ``OVERFLOW``. ``GAP_EVENTS`` counts gap entries
and ``DROPPED_SAMPLES`` adds their counts. A saturated gap (65,535) means
that samples were lost without being counted. It sets ``TIME_LOST``: the
index is no longer true until the next applied time sync.

Core-side processing
--------------------

Entries leave the FIFO in order. Samples go through three stages.

AGC histogram
~~~~~~~~~~~~~

The histogram counts the magnitude of every sample read from the FIFO,
before DC removal. ``HIST_I[k]`` counts samples with ``|I| = k`` and
``HIST_Q[k]`` samples with ``|Q| = k``, for ``k`` from 0 to 8 (a value of -8
counts in bin 8). After ``AGC_WINDOW`` samples the nine counts of each
component are copied to the readable snapshot, the live counts restart from
zero and ``AGC_DONE`` is raised. The snapshot includes the last sample of the
window. A write to ``AGC_WINDOW`` restarts the window with zero counts. A
window of 0 stops counting. Gap entries are not counted.

DC removal
~~~~~~~~~~

I and Q each have a first-order DC estimator. With ``x`` the 4-bit input,
``s`` = ``SI_CTRL.DC_SHIFT`` (0 to 15) and ``d`` the signed estimate in
units of 2^-16 (reset value 0), every sample computes::

    e  = x * 65536 - d
    d' = d + (e >>> s)                       arithmetic shift, rounds down
    y  = clamp((e + 32768) >>> 16, -8, 7)

``y`` is the output sample. While ``SI_CTRL.DC_EN`` is clear, ``y = x`` and
``d`` is held at 0. Gap entries leave ``d`` unchanged.

Pulse blanking
~~~~~~~~~~~~~~

The blanker delays every entry by exactly eight entries, samples and gaps
alike, so an entry leaves only when the eighth entry after it arrives. A
sample triggers when ``SI_CTRL.BLANK_EN`` is set and
``max(|yI|, |yQ|) >= SI_CTRL.BLANK_THRESHOLD`` (a threshold of 0 makes every
sample trigger). A trigger flags the triggering sample and the
``SI_CTRL.BLANK_PRE`` entries (0 to 7) that entered just before it, and loads
a hold count with ``SI_CTRL.BLANK_HOLD`` (0 to 255). While the hold count is
not zero, each sample that enters is flagged and decrements it, so the
``BLANK_HOLD`` samples after the last trigger are flagged. A gap entry
clears the hold count and is never blanked. While ``BLANK_EN`` is clear no
sample triggers and the hold count is cleared, but flags already set still
apply. A flagged sample leaves with I and Q set to 0 and is counted in
``BLANKED_SAMPLES``. Its epoch mark is kept.

Because of the delay, the last eight entries read from the FIFO wait in the
blanker until more entries arrive.

Sample counter and time base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sample counter holds the internal index of the next sample (64 bits).
Each sample leaving the blanker takes the counter's value and advances it by
one. A gap advances it by its count. ``SAMPLE_COUNT`` shows the counter.

The reported index of a sample is its internal index plus an offset. The
offset is 0 after a core reset and is changed only by an applied time sync.
The block keeps the current offset, the previous offset and the internal
index at which the current one took effect (``INDEX_OFFSET``,
``PREV_OFFSET``, ``SYNC_INDEX``), so a record for internal index ``i`` takes
the current offset if ``i >= SYNC_INDEX`` and the previous one otherwise.
Two time syncs must be at least 65,536 samples apart.

A time sync is armed by writing ``SYNC_CTRL.ARM`` and shows in
``STATUS.SYNC_ARMED``. At the next sync epoch (at internal index ``e``) an
armed block sets the reported index of sample ``e`` to ``SYNC_VALUE``, that
is offset = ``SYNC_VALUE - e`` (modulo 2^64), clears ``SYNC_ARMED`` and
``TIME_LOST``, and raises ``SYNC_DONE``. A sync epoch that finds the block
unarmed is treated as an ordinary epoch and raises ``SYNC_UNARMED``.

Arming and sending are separate so that two instances are synchronized
whatever order their hosts work in. The procedure is: arm both instances,
wait until both show ``SYNC_ARMED``, then write ``SYNC_CTRL.SEND`` in the
master, whose timer sends its next epoch as a sync epoch.
``STATUS.SYNC_SEND_PENDING`` is set from the ``SEND`` write until the timer
has sent it. A ``SEND`` while one is pending has no further effect.

Event pulses are raised at most once per FIFO entry, so an entry that both
carries discarded gap starts and loses an epoch from its descriptor raises
``EPOCH_LOST`` once.

Block forming
~~~~~~~~~~~~~

Block ``b`` holds the samples with internal index ``64b`` to ``64b + 63``.
Every sample leaving the blanker goes to the acquisition capture and to the
block buffer. When a block's last sample has left the blanker, a block
descriptor is pushed to the tracking scheduler. A block whose last sample
starts an epoch waits for the next entry, which tells whether the epoch is a
sync epoch. A descriptor is pushed no later than the first sample of a later
block, and the two may share a cycle.

A gap or a sample-domain reset erases the blocks it touches. A gap of ``c``
samples that starts at internal index ``n`` touches blocks ``n/64`` through
``(n + c - 1)/64``. The blocks that end inside the gap are pushed at once as
one descriptor with a count. A block that the gap touches but that ends
after it is pushed, erased, when it completes.

The descriptor fields are listed under internal records below. A descriptor
carries the first epoch start that falls in it. A later one in the same
descriptor is discarded and raises ``EPOCH_LOST``. A discarded start takes
no part in a time sync and raises no ``SYNC_UNARMED``. ``EPOCHS`` counts
every epoch start as it leaves the blanker, discarded ones included. The
starts discarded among the dropped samples of one gap count as one.

Block buffer
------------

The block buffer holds up to eight blocks of 64 samples for the tracking
core. A block takes the next ring slot when its first sample (offset 0)
arrives. If all eight slots are held, the block is lost: its samples are
discarded, its descriptor is still pushed with ``lost`` set and its epoch,
``LOST_BLOCKS`` is incremented and ``BLOCK_LOST`` is raised. A slot is freed
only when the scheduler has consumed its block, or at once when the block
turns out to be erased. ``LOST_BLOCKS`` and ``BLOCK_LOST`` count a lost block
when its first sample arrives, so they run ahead of the lost descriptors by
the block in progress. A release or an erased block's slot freed in the cycle
a block starts makes room for that block. A block that starts after a gap at a nonzero offset
gets no slot. ``BB_STATUS.OCCUPANCY`` shows the held slots.

Resets of one domain
--------------------

The FIFO has a pointer set in each domain, and each domain resets only its
own. A reset is passed to the other side as a request through a synchronizer
and acknowledged back, so the far side clears its pointers on its own clock
at a point where it is not transferring. The FIFO reopens only when both
sides are out of reset and both requests have been acknowledged.
``STATUS.FIFO_OPEN`` shows the core side's view. While the FIFO is closed,
accepted samples are dropped and not counted.

A sample-domain reset is reported on the core side only if a sample was read
since the core's own reset or since the last report, or if the FIFO has then
been open for 1,024 core cycles. A sample-domain reset that overlaps a core
reset, or follows one closely with no sample in between, is therefore taken
as part of the core reset.

A ``SYNC_CTRL.SEND`` is held across a sample-domain reset. The core side
keeps ``SYNC_SEND_PENDING`` set and hands the send to the timer again once
``FIFO_OPEN`` is set, so the timer sends its first epoch after the reset as
the sync epoch, and the flag clears then. This holds wherever the ``SEND``
falls: before the reset, in the few cycles before the core side sees it,
while the FIFO is closed, or in the first cycle after it reopens. The one
exception is a reset that cuts the sync epoch's two-cycle strobe short. The
send can then be made once more after the reset, or not at all.

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - Core reset alone
     - All core state is cleared: counters, index (next sample is 0), time
       base, registers, sticky flags. The FIFO is closed and emptied, and
       samples accepted before it reopens are dropped without count.
       ``PREADY`` is low during reset. The AXI manager drops its valids
       and ``b_ready`` and abandons its bursts, so the system resets the
       AXI interconnect with the core or drains the rings first (AXI4
       manager, Core reset). The epoch timer counts on with the period it
       started with for three or four sample-clock edges, until the FIFO's
       close or the cleared ``TIMER_EN`` has crossed, and then stops. It
       stays stopped while the FIFO is closed, however short the reset.
       ``epoch_o`` rises in those edges only if the count reaches that
       period, and is low after. Such an epoch is a sync epoch if a
       ``SEND`` was pending, unless it falls on the edge where the timer
       stops. Otherwise the pending ``SEND`` is dropped. A ``TIMER_EN`` set
       while the FIFO is closed starts the timer from 0 once the FIFO has
       reopened, as if it had been written in the cycle ``FIFO_OPEN`` sets,
       and the timer takes the ``EPOCH_PERIOD`` of that time (75,000 unless
       the host has written it since the reset). ``FIFO_OPEN`` sets after
       five or six sample-clock edges from the rise of the reset pin when
       the pin was low for less than a sample-clock period, and after three
       or four when it was low for more than two. The first epoch after the
       restart is an ordinary one unless a new ``SEND`` is written.
   * - Sample-domain reset alone
     - The timer stops, ``epoch_o`` goes low, the FIFO is emptied and
       entries in flight are lost. The core side stops reading, then the
       index continues from where it stopped. The block in progress (the one
       that holds the first index after the break in the stream) is erased
       and its descriptor carries ``time_lost``. ``TIME_LOST`` is set and ``SAMPLE_RESET`` raised. The
       timer's enable and period are taken again from ``EPOCH_CTRL`` and
       ``EPOCH_PERIOD`` after the reset.
   * - Both
     - As a core reset, except that the timer stops at once.

Registers
---------

Registers are 32 bits wide at word addresses. The block decodes the low 20
bits of ``paddr`` and ignores ``paddr[1:0]``. The number of wait states
depends on the address. The host's own registers answer in the second cycle
of the access phase. The loop processor, acquisition, measurement, DMA and
synchronizer blocks take their request through a register in the host, so
they see each phase one cycle late and answer in the third cycle. In the
channel, pattern and code RAM windows of the tracking core and the channel
loop blocks of the loop processor, an access also waits for the unit's own
use of the storage.

.. list-table::
   :header-rows: 1

   * - Addresses
     - Blocks
     - Wait states
   * - 0x00000 to 0x003FF, and every address outside the rows below
     - host registers and scheduler status
     - 1
   * - 0x00400 to 0x008FF, 0x09000 to 0x09FFF
     - loop processor, acquisition, measurement, DMA and synchronizer registers
     - 2
   * - 0x04000 to 0x067FF, 0x10000 to 0x1FFFF
     - channel, pattern and code RAM windows
     - 1 to 40
   * - 0x08000 to 0x08FFF
     - channel loop blocks
     - 2 to 41

A transfer whose setup phase falls in the two to three cycles in which the
core is still held in reset after ``rst_ni`` rises ends as if its setup
phase had been the first cycle after the reset. Byte strobes are honored, so bytes
whose ``pstrb`` bit is clear are not written, and a command bit
(``SYNC_CTRL``, ``ACQ_COMMAND``, ``CACHE_CTRL`` and a channel's
``COMMAND``) acts only when its byte is written. ``pprot`` is ignored. Bits
that no table names are reserved. They read 0, and writes to them are
ignored.

A transfer ends with ``PSLVERR`` for an address that is not mapped (reserved
ranges included), a write to a read-only register, and the write conditions
given per register below and in the units' documents. A failed write changes nothing and a failed read
returns 0.

A 64-bit value is read low word first: reading ``*_LO`` returns the low word
and copies the high word into the pair's own holding register, which a read
of ``*_HI`` returns.

Access types: RO read-only, RW read-write, W1C write one to clear, WO write
only (reads return 0), CMD write one to act (reads return 0).

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x425A4753
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00000100
   * - 0x008
     - ``CONFIG``
     - RO
     - [3:0] slices, [11:4] channels per slice, [19:12] ring blocks, [27:20] sample FIFO depth (0x010080C4 in the default build)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [16:0] sticky interrupt sources, bits below, reset 0
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - [16:0] one enable per ``IRQ_STATUS`` bit, reset 0
   * - 0x020
     - ``STATUS``
     - RO
     - [0] FIFO_OPEN, [1] TIME_LOST, [2] SYNC_ARMED, [3] SYNC_SEND_PENDING, [4] TIMER_RUNNING

``irq_o`` is ``|(IRQ_STATUS & IRQ_ENABLE)`` without bit 12, registered.
``irq_meas_o`` is ``IRQ_STATUS.MEAS_WRITTEN & IRQ_ENABLE.MEAS_WRITTEN``,
registered.

.. list-table:: ``IRQ_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``OVERFLOW``
     - a gap entry reaches the core side
   * - 1
     - ``TIME_LOST``
     - a saturated gap or a sample-domain reset
   * - 2
     - ``AGC_DONE``
     - an AGC window ends
   * - 3
     - ``SYNC_DONE``
     - a time sync is applied
   * - 4
     - ``SYNC_UNARMED``
     - a sync epoch arrives while not armed
   * - 5
     - ``EPOCH_LOST``
     - an epoch start is discarded
   * - 6
     - ``SAMPLE_RESET``
     - the core side sees a sample-domain reset
   * - 7
     - ``BLOCK_LOST``
     - a block finds the ring full
   * - 8
     - ``CMD_REJECTED``
     - a channel command is rejected or refused (Tracking core specification, Commands)
   * - 9
     - ``LATE_UPDATE``
     - a loop update arrives after its block was prefetched
   * - 10
     - ``CHANNEL_STOPPED``
     - a descriptor with ``time_lost`` stops the active channels
   * - 11
     - ``LOCK_LOST``
     - a channel's ``CODE_LOCK`` falls while it stays active, where a ``START`` or ``STOP`` that clears ``CODE_LOCK`` counts in neither this bit nor ``LOOP_LOCK_LOST`` (Loop processor specification, Global loop registers)
   * - 12
     - ``MEAS_WRITTEN``
     - a measurement record's last write response has arrived (Measurement latch and record DMA specification, Interrupts)
   * - 13
     - ``RECORD_DROPPED``
     - a record of any ring is dropped
   * - 14
     - ``AXI_ERROR``
     - a write response other than OKAY
   * - 15
     - ``SYNC_LOST``
     - a channel drops its sync (Synchronizer specification, Loss of sync)
   * - 16
     - ``ACQ_DONE``
     - an acquisition job ends, with any result (FFT acquisition specification, Status codes)

Sample input
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x100
     - ``SI_CTRL``
     - RW
     - [0] DC_EN, [7:4] DC_SHIFT, [8] BLANK_EN, [15:12] BLANK_THRESHOLD, [18:16] BLANK_PRE, [31:24] BLANK_HOLD; reset 0
   * - 0x104
     - ``AGC_WINDOW``
     - RW
     - [23:0] window in samples, 0 stops; reset 0
   * - 0x108
     - ``EPOCH_CTRL``
     - RW
     - [0] TIMER_EN, [1] INTERNAL; reset 0; INTERNAL may change only while TIMER_EN and TIMER_RUNNING are clear, else PSLVERR (a write that leaves INTERNAL as it is may always change TIMER_EN)
   * - 0x10C
     - ``EPOCH_PERIOD``
     - RW
     - period in accepted samples, reset 75000; PSLVERR while TIMER_EN or TIMER_RUNNING is set, or for a value below 128 after the byte strobes are applied
   * - 0x110
     - ``SYNC_CTRL``
     - CMD
     - [0] ARM, [1] DISARM (wins over ARM in one write), [2] SEND
   * - 0x114
     - ``SYNC_VALUE_LO``
     - RW
     - reported index given to the sync epoch, low word, reset 0; PSLVERR while SYNC_ARMED
   * - 0x118
     - ``SYNC_VALUE_HI``
     - RW
     - high word, reset 0; PSLVERR while SYNC_ARMED
   * - 0x120
     - ``SAMPLE_COUNT_LO``
     - RO
     - internal index of the next sample
   * - 0x124
     - ``SAMPLE_COUNT_HI``
     - RO
     -
   * - 0x128
     - ``INDEX_OFFSET_LO``
     - RO
     - current offset
   * - 0x12C
     - ``INDEX_OFFSET_HI``
     - RO
     -
   * - 0x130
     - ``SYNC_INDEX_LO``
     - RO
     - internal index where the current offset took effect
   * - 0x134
     - ``SYNC_INDEX_HI``
     - RO
     -
   * - 0x138
     - ``PREV_OFFSET_LO``
     - RO
     - offset before the last applied sync
   * - 0x13C
     - ``PREV_OFFSET_HI``
     - RO
     -
   * - 0x140
     - ``DROPPED_SAMPLES``
     - RO
     - sum of gap counts, saturating
   * - 0x144
     - ``GAP_EVENTS``
     - RO
     - gap entries, saturating
   * - 0x148
     - ``BLANKED_SAMPLES``
     - RO
     - blanked samples, saturating
   * - 0x14C
     - ``EPOCHS``
     - RO
     - epoch starts seen, saturating
   * - 0x180 + 4k
     - ``HIST_I[k]``
     - RO
     - snapshot, k = 0 to 8
   * - 0x1C0 + 4k
     - ``HIST_Q[k]``
     - RO
     - snapshot, k = 0 to 8

Counters are 32 bits, saturate at 0xFFFFFFFF and clear only on a core reset.

Block buffer
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x200
     - ``BB_STATUS``
     - RO
     - [3:0] OCCUPANCY
   * - 0x204
     - ``LOST_BLOCKS``
     - RO
     - lost blocks, saturating

Register map
~~~~~~~~~~~~

The units behind the front end keep their own register blocks. Their
registers follow every rule of this section, and they are specified in the
documents and sections below, with channel ``c`` from 0 to 47.

.. list-table::
   :header-rows: 1

   * - Range
     - Contents
     - Specified in
   * - 0x00000 to 0x002FF
     - front end and block buffer (above)
     - this page
   * - 0x00300 to 0x003FF
     - scheduler status, RO, at 0x300 to 0x314
     - Tracking core specification, Scheduler registers
   * - 0x00400 to 0x004FF
     - loop counters, RO, at 0x400 to 0x408
     - Loop processor specification, Global loop registers
   * - 0x00500 to 0x005FF
     - FFT acquisition engine, at 0x500 to 0x570 and 0x580 to 0x5CC
     - FFT acquisition specification, Registers
   * - 0x00600 to 0x006FF
     - measurement latch counters, RO, at 0x600 and 0x604
     - Measurement latch and record DMA specification, Registers
   * - 0x00700 to 0x007FF
     - dump channel enables and the three rings, at 0x700, 0x704 and 0x720 to 0x77C
     - Measurement latch and record DMA specification, Registers
   * - 0x00800 to 0x008FF
     - synchronizer status, RO, at 0x800 to 0x808
     - Synchronizer specification, Registers
   * - 0x04000 to 0x057FF
     - channel shadow registers, ``COMMAND`` (WO) and ``STATUS`` (RO), 0x80 bytes at ``0x04000 + 0x80 c``
     - Tracking core specification, Channel registers
   * - 0x06000 to 0x065FF
     - secondary code patterns, WO (reads return 0), 0x20 bytes at ``0x06000 + 0x20 c``
     - Tracking core specification, Channel registers
   * - 0x08000 to 0x08BFF
     - channel loop settings (RW) and loop status (RO), 0x40 bytes at ``0x08000 + 0x40 c``
     - Loop processor specification, Channel loop registers
   * - 0x09000 to 0x095FF
     - synchronizer channel settings (RW) and status (RO), 0x20 bytes at ``0x09000 + 0x20 c``
     - Synchronizer specification, Registers
   * - 0x10000 to 0x1BFFF
     - code RAM, WO (reads return 0), 0x400 bytes at ``0x10000 + 0x400 c``
     - Tracking core specification, Channel registers

Every address of these ranges that holds no register answers PSLVERR, and
so does every address outside them. Inside the channel windows this covers
offsets 0x5C to 0x7C of a shadow block, offsets 0x14 to 0x1C of a
synchronizer block and the blocks of channels 48 and above (0x05800 to
0x05FFF, 0x06600 to 0x067FF, 0x08C00 to 0x08FFF, 0x09600 to 0x09FFF and
0x1C000 to 0x1FFFF). A core reset returns the shadow, loop and synchronizer
registers to their reset values (0 for every shadow and loop word, except
``LOOP_STATUS``, which reads 0x80000000: CN0 -32768 with every flag clear),
but it leaves the code RAM and the patterns as they were.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A source sets an ``IRQ_STATUS`` bit in the cycle a W1C write clears it
     - the bit stays set
   * - ``SYNC_CTRL.ARM`` written in the cycle a sync epoch is applied
     - the epoch sees the state before the write; the new arm waits for the next sync epoch
   * - ``ARM`` and ``DISARM`` in one write
     - ``DISARM`` wins
   * - ``SEND`` while a send is pending
     - no effect, one sync epoch is sent
   * - ``AGC_WINDOW`` written as a window ends
     - the window restarts with zero counts; the snapshot is updated only if the window ended before the write
   * - Host reads ``HIST_*`` while a window ends
     - each read returns one whole snapshot value; bins read across a window end may come from two windows, so read them after ``AGC_DONE``
   * - Reads of ``*_LO`` of two different pairs
     - each pair has its own holding register
   * - Gap and epoch in the same descriptor as another epoch
     - the first epoch by index is kept, the other discarded with ``EPOCH_LOST``
   * - An acquisition handoff and a host access to the channel window
     - a host access whose setup phase came first is served first, and an access that arrives while the handoff writes the shadows waits until the channel's ``PENDING`` shows the ``START``. From the take until the ``START`` is sent, a host write to that channel's shadows ends with PSLVERR
   * - The scheduler reads a channel's shadows while the host accesses the channel window
     - the scheduler goes first and the host access waits, within the 40-cycle limit
   * - A ``COMMAND`` write while the channel has a command pending
     - rejected as busy (``LAST_RESULT`` 3), the pending command is kept. A command that arrives in the cycle the pending one resolves is taken (Tracking core specification, Commands)
   * - A shadow or channel loop write while the channel has a command pending
     - PSLVERR, nothing changes, and the command applies with the values it found
   * - A pattern write and a ``START`` of the same channel
     - a write taken before ``ACTIVE`` is set is used by the ``START``, and one that waits across it is refused (Tracking core specification, Channel registers)
   * - A host code RAM write and an acquisition code read on the same slice
     - the host write goes first and the read takes the next free cycle of the RAM port (Tracking core specification, Channel registers)
   * - A host code RAM write to the code that a running acquisition job reads
     - not checked. The job may read old and new words, and a cached entry keeps the old code until the host clears it through ``CACHE_CTRL`` (FFT acquisition specification, Cache)
   * - A synchronizer channel write and the ``START`` of that channel
     - the ``START`` takes the write if its ``PREADY`` falls no later than the cycle after the ``START``'s slot job, otherwise the next start does. The host writes these registers before the ``COMMAND`` write
   * - A host ``SYNC``, ``START`` or ``STOP`` and a pending synchronizer command of the same channel
     - the host command wins and the synchronizer's command is dropped (Synchronizer specification, Applying a command)
   * - A ``RATES`` and a loop update waiting for the same channel
     - the update is dropped, and later updates start from the ``RATES`` (Loop processor specification, Timing)
   * - A handoff ``START`` and a host ``COMMAND`` for the same channel
     - a handoff that finds a command pending is answered as busy (``RESULT`` 7) and changes nothing, and a host ``COMMAND`` while the handoff's ``START`` is pending is rejected as busy (FFT acquisition specification, Handoff into the command path)
   * - ``ACQ_COMMAND.START`` or a configuration write while a job runs
     - PSLVERR, nothing changes. ``START`` and ``ABORT`` in one write start a job when idle and end with PSLVERR when busy (FFT acquisition specification, Registers)
   * - ``ABORT`` during a handoff
     - the job ends with ``RESULT`` 4 or 10, or keeps a handoff result that arrived first (FFT acquisition specification, Abort during a handoff)
   * - Records of several rings ready for the bus
     - the measurement ring goes first between bursts, and the dump and symbol rings take turns (Measurement latch and record DMA specification, Rings)
   * - A ring disabled while its bursts are outstanding
     - the bursts complete on the bus, ``WR_PTR`` does not move for their record and ``RING_STATUS.DRAINED`` reads 1 once they are done

AXI4 manager
------------

The block only writes. The read address channel is tied off:
``ar_valid`` and ``r_ready`` are always low. The record DMA drives the write
channels as the Measurement latch and record DMA specification describes
(Rings), and keeps them idle while every ring is disabled. Every burst has
``id``, ``lock``, ``cache``, ``prot`` and ``qos`` at 0.

Core reset
~~~~~~~~~~

A core reset ends the manager's part in every burst at once, whatever state
the bursts are in. The reset is asserted asynchronously inside the block, so
the manager's outputs change in the same instant as ``rst_ni`` falls,
without a clock edge:

.. list-table::
   :header-rows: 1

   * - Output
     - While ``rst_ni`` is low and the block is held in reset
     - After the block leaves reset
   * - ``aw_valid``, ``w_valid``
     - low
     - low until a ring is enabled and a record is ready to be written
   * - ``b_ready``
     - low
     - high from the first clock edge on, with or without a burst outstanding
   * - ``ar_valid``, ``r_ready``
     - low
     - low
   * - ``aw``, ``w`` payloads
     - not reset, hold their last values
     - as the valids require

The manager keeps nothing of the bursts it had started. A burst whose
address or some of whose beats the interconnect accepted is never finished:
its remaining beats are not sent during or after the reset, and ``w_last``
of that burst never comes. The write responses still owed are not taken
during the reset. After it every ring is disabled and ``DRAINED`` reads 1,
so nothing in the block waits for those responses. One that still arrives
after the reset is taken at once, since ``b_ready`` is high, and is paired
with a burst issued after the reset or with none, which can leave a ring's
``DRAINED`` at 0. The block does not support this. What the memory holds
of the cut burst and of the bursts whose responses were outstanding is
undefined, so the host treats the contents of every ring as lost.

To keep the bus consistent, the system must do one of the following:

* Reset the AXI interconnect, and every subordinate that holds part of the
  block's bursts, together with ``rst_ni``, so that the partial burst and
  the responses still owed are discarded on the far side as well.
* Reset the core alone only when no burst is in progress. The host clears
  ``RING_CTRL.ENABLE`` of every ring and waits until every ring's
  ``RING_STATUS.DRAINED`` reads 1. The write channels are then idle and no
  response is owed, and they stay so until a ring is enabled again, so the
  reset cuts nothing.

For example, a core reset that falls between the fifth and sixth beats of a
16-beat measurement burst, with two earlier bursts waiting for their
responses, leaves the interconnect with an address, five beats and three
responses that the block will never complete. With the interconnect reset
alongside, the host writes the ring registers again after the reset and the
next record goes to slot 0 of the ring with ``WR_PTR`` = 0.

Internal records
----------------

These records pass between units. They are given here because the test
points of the top-level testbench observe them.

.. list-table:: Block descriptor (``bz_blk_desc_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``block``
     - 64
     - block number ``b`` (internal index divided by 64) of the first block covered
   * - ``count``
     - 11
     - blocks covered; 1 except for a run of erased blocks
   * - ``slot_valid``
     - 1
     - the samples are in the ring
   * - ``slot``
     - 3
     - ring slot
   * - ``erased``
     - 1
     - touched by a gap or a sample-domain reset
   * - ``lost``
     - 1
     - found the ring full
   * - ``epoch``
     - 1
     - an epoch starts in the covered samples
   * - ``epoch_offset``
     - 17
     - its position, counted from the first sample of ``block``
   * - ``sync``
     - 1
     - the epoch is a sync epoch at which a time sync was applied
   * - ``time_lost``
     - 1
     - a saturated gap or a sample-domain reset touched the covered samples

``slot_valid`` is set only when neither ``erased`` nor ``lost`` is set.

.. list-table:: Sample beat (``bz_beat_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``index``
     - 64
     - internal index of the sample
   * - ``iq``
     - 8
     - processed I and Q, 4 bits each
   * - ``after_break``
     - 1
     - first beat after a break in the stream

The sample beat goes to the block buffer and the acquisition capture. Its
``after_break`` is set on the first beat after each of these breaks:

* a core reset,
* a sample-domain reset (the first sample read from the FIFO after the reset
  cleared it, which is also the sample whose block is erased),
* a gap entry from the sample FIFO (an overflow, saturated or not), whose
  next sample has an index that jumped by the gap's count.

Several breaks before one beat give one flag, and every other beat has it
clear, blanked samples included. The flag travels with the sample through
the DC removal and the blanker, so beats that were still in that pipeline
when a sample-domain reset came leave ahead of the flagged one, with
contiguous indices. The block buffer ignores the flag, since the descriptors
already carry ``erased`` and ``time_lost``.

The block buffer's read port returns two samples per cycle, the even and odd
sample of one word (``bz_iq_pair_t``), one cycle after the request, and the
scheduler frees slots in the order they were taken.
