Measurement latch and record DMA specification
==============================================

The block writes its records into rings in system memory through the AXI4
write manager. The measurement latch (``bz_meas``) builds one measurement
record per epoch, with the state of all 48 channels at the epoch sample. The
record DMA (``bz_dma``) takes measurement records, dump records and the
synchronizer's symbol records, and writes each kind into its own ring. Tracking never waits for memory. A record
that finds its FIFO or its ring full is dropped and counted. This page fixes
the record formats, the ring registers and the rules of the DMA. The rules
on registers in ``doc/interface.rst`` apply here too.

Reported index
--------------

Every record carries reported sample indices. The reported index of an
internal index ``i`` is ``i + INDEX_OFFSET`` if ``i >= SYNC_INDEX``, else
``i + PREV_OFFSET`` (``doc/interface.rst``, Sample counter and time base),
taken from the time base as it is when the record is formed. So a record of
a sample before a time sync keeps the old offset even if it is written after
the sync.

Measurement record
------------------

When a block carries an epoch (internal index ``E``, the first sample of the
epoch), every slice captures the NCO state of each of its channels at that
sample in the block's round (tracking core specification, Measurement
capture). The record closes when every loop update of that round has been
written. Lock flags, ``CN0`` and ``CN0_VALID`` in it are the loop state after the last dump
of the channel whose ``end_index`` is at or before ``E``. A ``START`` whose
block begins at or before ``E`` clears them as in the loop processor (flags
and ``CN0_VALID`` 0, ``CN0`` -32768) until a dump of the new start ends at
or before ``E``, and a later ``START`` or ``STOP`` leaves them alone. A channel without
a capture, or inactive at ``E``, has its ``VALID`` bit clear and every other
field of its beats 0.

A record is two header beats, then two beats per channel in channel order
(98 beats of 128 bits, 1,568 bytes, with 48 channels). Bits not listed are 0.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [63:0]
     - reported index of ``E``
   * - 0
     - [127:64]
     - internal index ``E``
   * - 1
     - [31:0]
     - sequence number, counting epoch records since reset (lost and dropped ones included), from 0
   * - 1
     - [39:32]
     - number of channels (48)
   * - 1
     - [40]
     - ``SYNC``: a time sync was applied at ``E``
   * - 1
     - [41]
     - ``COASTED``: the epoch block was coasted, not correlated
   * - 1
     - [42]
     - ``TIME_LOST``: ``STATUS.TIME_LOST`` was set when the record closed
   * - 2 + 2c
     - [31:0]
     - period count ``p``
   * - 2 + 2c
     - [45:32]
     - chip ``n``
   * - 2 + 2c
     - [87:48]
     - chip fraction ``f``
   * - 2 + 2c
     - [119:88]
     - whole carrier cycles
   * - 2 + 2c
     - [120]
     - ``VALID``: the channel was active at ``E``
   * - 2 + 2c
     - [121], [122], [123]
     - ``PHASE_LOCK``, ``FREQ_LOCK``, ``CODE_LOCK``
   * - 2 + 2c
     - [127:124]
     - generation
   * - 3 + 2c
     - [31:0]
     - carrier phase
   * - 3 + 2c
     - [63:32]
     - carrier rate
   * - 3 + 2c
     - [103:64]
     - code rate
   * - 3 + 2c
     - [104]
     - ``CN0_VALID`` (loop processor specification, C/N0 estimator)
   * - 3 + 2c
     - [127:112]
     - ``CN0``

The record reaches memory (its last write response) within 4,096 cycles of
the epoch sample leaving the sample FIFO at 75 Msps (eight core cycles per
sample), while the schedule runs in real time and the memory accepts write
data at one beat per cycle and answers each burst within 900 cycles of its
last beat. At lower sample rates the bound grows with the block time, because
the record cannot close before the epoch block is complete. A measurement record that
finds the ring full, the ring stopped or the previous record still waiting
for the bus is dropped.

The latch has one record buffer. It is taken at the first job of the epoch's
round and freed when the last beat has gone to the DMA. An epoch whose round
starts while the buffer is taken is lost. It still takes a sequence number,
so the host sees the gap, and it is counted in ``MEAS_LOST``.
``MEAS_RECORDS`` counts the records that closed and went to the DMA, whether
the DMA wrote or dropped them. The record closes at the drain of the
epoch's round, which the latch finds by counting round starts against
drains.

``COASTED`` is taken from the modes of the round's jobs, so a round without
an active channel reports 0. ``SYNC`` comes from the block descriptor of the
epoch. The latch keeps the internal indices of up to four sync epochs whose
rounds have not run yet, which covers a backlog of more than 3,000 blocks.

Dump record
-----------

A dump record is six beats (96 bytes). It is written for a channel whose bit
is set in ``DUMP_CHAN_EN``. A write to ``DUMP_CHAN_EN`` applies to the dumps
that leave the integration unit after it. ``taps`` are in the order data early, prompt,
late, pilot very early, early, prompt, late, very late, noise (tracking core
specification, Integration and dump).

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [5:0]
     - channel
   * - 0
     - [11:8]
     - generation
   * - 0
     - [12], [13]
     - ``data_end``, ``pilot_end``
   * - 0
     - [20:16], [28:24]
     - ``data_length``, ``pilot_length``
   * - 0
     - [29], [30], [31]
     - ``data_wiped``, ``pilot_wiped``, ``end_coasted``
   * - 0
     - [39:32]
     - ``coasted``
   * - 0
     - [47:40]
     - ``settings_generation``
   * - 0
     - [127:64]
     - reported index of ``end_index``
   * - 1
     - [31:0]
     - ``period``
   * - 1
     - [95:64], [127:96]
     - noise tap I and Q
   * - 2 + j (j = 0 to 3)
     - [31:0], [63:32]
     - tap ``2j`` I and Q
   * - 2 + j
     - [95:64], [127:96]
     - tap ``2j + 1`` I and Q

Symbol record
-------------

A symbol record is two beats (32 bytes) and carries one soft symbol of the
synchronizer. Its fields are given in the synchronizer specification (Symbol
record). Beat 0 holds the reported index of the symbol's ``end_index``,
formed by the rule above when the record reaches the DMA, and the internal
index itself. Every symbol the synchronizer sends is offered to ring 2, since
the synchronizer's own ``SYMBOLS`` bit already selects the channels.

Rings
-----

Ring 0 takes dump records, ring 1 measurement records and ring 2 symbol
records. A ring is an array of ``SIZE`` record slots from
``BASE``, slot ``k`` at ``BASE + k * R`` where ``R`` is the ring's record size
in bytes. ``WR_PTR`` is the slot that the next record will take, and the
host's ``RD_PTR`` the next slot it will read. The ring is full when
``(WR_PTR + 1) mod SIZE = RD_PTR``, so it holds at most ``SIZE - 1``
records. ``WR_PTR`` moves on only when the last write response of the record
has arrived, so every slot below it is complete in memory. Enabling a ring
sets both pointers to 0.

The DMA writes a record as INCR bursts of 16-byte beats (``size`` = 4), all
strobes set, ID 0, of at most 16 beats, never across a 4 KB boundary. It
keeps up to four bursts outstanding (address issued, response not yet
received). Write data follows the order of the addresses. Between bursts the
measurement ring goes first, so a measurement record waits at most for the
bursts already started. The dump and symbol rings take turns: after a burst
of one of them, the other goes next if it has a burst ready. A response other than OKAY stops the ring of that
burst: ``STATUS.ERROR`` is set, ``AXI_ERROR`` is raised, ``WR_PTR`` stays,
and records for that ring are dropped until the host disables and enables
it. The bursts already issued are completed on the bus.

A ring that is disabled, stopped or full drops the new record, counts it in
its ``DROPS`` and raises ``RECORD_DROPPED``. A dump record and a symbol
record each wait in a FIFO of eight records of their own kind, and one that
finds its FIFO full is dropped the same way.

A measurement record is decided when its first beat is offered. A dump or
symbol record is checked when it arrives (ring disabled or stopped, FIFO
full) and again when its turn to be written comes (ring disabled, stopped or
full).
For the full test the DMA counts every record it has started as written, so
a ring never takes more than ``SIZE - 1`` records even while responses are
outstanding. A record that is cut short because its ring is disabled or
stopped after its first burst address was issued is not counted in
``DROPS``, and its remaining beats are discarded. A record that has no burst
issued yet when this happens is dropped and counted like any other. A write
response to a burst issued before the ring was last enabled changes nothing
in the ring, but it still raises ``AXI_ERROR`` if it is not OKAY.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x600
     - ``MEAS_RECORDS``
     - RO
     - measurement records formed, saturating
   * - 0x604
     - ``MEAS_LOST``
     - RO
     - epochs lost because the record buffer was busy, saturating
   * - 0x700
     - ``DUMP_CHAN_EN_LO``
     - RW
     - one bit per channel 0 to 31, dump records to ring 0
   * - 0x704
     - ``DUMP_CHAN_EN_HI``
     - RW
     - channels 32 to 47 in [15:0]
   * - 0x720 + 0x20 k
     - ``RING_BASE_LO``
     - RW
     - ring ``k`` base address, bits [31:4]; [3:0] read 0
   * - 0x724 + 0x20 k
     - ``RING_BASE_HI``
     - RW
     - bits [63:32]
   * - 0x728 + 0x20 k
     - ``RING_SIZE``
     - RW
     - [15:0] slots, 2 to 65,535
   * - 0x72C + 0x20 k
     - ``RING_CTRL``
     - RW
     - [0] ENABLE
   * - 0x730 + 0x20 k
     - ``RING_WR_PTR``
     - RO
     - [15:0]
   * - 0x734 + 0x20 k
     - ``RING_RD_PTR``
     - RW
     - [15:0]
   * - 0x738 + 0x20 k
     - ``RING_STATUS``
     - RO
     - [0] ERROR, [1] FULL, [2] DRAINED
   * - 0x73C + 0x20 k
     - ``RING_DROPS``
     - RO
     - records dropped, saturating

Every register resets to 0 except ``RING_SIZE``, which resets to 2, and
``RING_STATUS.DRAINED``, which reads 1 after reset.
``k`` is 0, 1 or 2. ``RING_BASE_*`` and ``RING_SIZE`` can be written only while
the ring is disabled, and a ``RING_SIZE`` below 2 ends with PSLVERR. An
``RD_PTR`` at or above ``SIZE`` ends with PSLVERR. Disabling a ring clears
``ERROR``. A ring that is disabled while bursts are outstanding completes
them, and the record they belong to does not move ``WR_PTR``. The other
addresses from 0x600 to 0x7FF answer PSLVERR.

``RING_STATUS.DRAINED`` tells the host when a disabled ring has finished
with the bus. The host disables the ring, waits until ``DRAINED`` reads 1
and only then moves ``RING_BASE`` or frees the ring's memory. In a given
cycle the bit is 1 when ``ENABLE`` is 0 and no burst of the ring is
outstanding, with these rules:

* A burst is outstanding from the first cycle of its ``AWVALID`` through
  the cycle of its write response handshake (``BVALID`` and ``BREADY``). Its
  write data has gone by then, because a response follows the last beat.
* ``ENABLE`` takes a written value in the cycle in which ``PREADY``
  completes the ``RING_CTRL`` write. The ``AWVALID`` of a burst of the ring
  can rise in that cycle at the latest, and such a burst is waited for.
* A response other than OKAY ends its burst like an OKAY. While the ring is
  enabled it stops the ring as above, and ``DRAINED`` stays 0 until the
  ring is disabled. After the disable it sets no ``ERROR`` (disabling clears
  it) and only raises ``AXI_ERROR``.
* A ring that is enabled and disabled again before its bursts have finished
  waits for all of them, those of the earlier session included.
* After reset the bit is 1, since every ring is disabled and idle.

A read returns the bit as it was in the cycle before its ``PREADY``. For
example, when the last outstanding response of a disabled ring is taken in
cycle ``t``, a read whose ``PREADY`` is in cycle ``t + 1`` returns 0 and one
whose ``PREADY`` is in cycle ``t + 2`` returns 1.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 12
     - ``MEAS_WRITTEN``
     - a measurement record's last write response has arrived
   * - 13
     - ``RECORD_DROPPED``
     - any record is dropped
   * - 14
     - ``AXI_ERROR``
     - a write response other than OKAY

``MEAS_WRITTEN`` drives ``irq_meas_o`` (registered, with its enable) and is
left out of ``irq_o``.
