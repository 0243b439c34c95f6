Design review
=============

The architecture was reviewed against the requirements before design work
started, and again later by a second reading. Each row below is a case that
broke the plan as it stood, with the change we made and the test or run that
covers it. Where the unit concerned is not built yet, the rule is in the architecture
document and the test is planned, and the row says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - An E1 channel synced on the pilot's 25-chip secondary code with a 5-period setting integrated all nine taps over 20 ms, so one E1-B dump summed five symbols. On E5a the data taps were wiped with the pilot's 100-chip code instead of their own 20-chip one.
     - high
     - Data and pilot get their own integration length and secondary pattern (data may have none). One pilot sync aligns both, data integrations end on symbol boundaries, and dump records carry an end flag per component.
     - ``track mixed48`` (E1-like and E5a-like channels with their own lengths and secondary codes), ``track secondary_straddle``, every dump against the model, and ``track sync_e1``, ``sync_e5a`` with every symbol against the model.
   * - DR-2
     - Channel 5 dumps in block 1000, stops in 1001 and restarts on another satellite in 1002. The old rate update, due in 1002, overwrote the new start rates, and loop, accumulator and sync state carried over.
     - high
     - Each start increments the channel's generation. Start and stop travel in band on the partial-sum records, every unit clears its state when the mark arrives, and stale-generation updates are dropped. The filter is seeded from the start rates and the first partial period is discarded.
     - ``track start_stop`` (hitless, the other channels bit for bit against a run without it), ``track restart_other``, ``chan_sched commands``, ``chan_sched updates`` (stale generation dropped), ``track loop_restart`` (loops on, restart one to three blocks after a dump, old updates dropped, no late flag). Handoff from acquisition waits for that unit.
   * - DR-3
     - A settings update (arctangent discriminator, 20 periods, new gains) landing mid-integration ran the arctangent on an unwiped dump or 1-period gains on a 20-period dump.
     - high
     - Integration and loop settings are double-buffered and apply from the first integration that starts at or after the command's block. The loop reads its discriminator and coefficients from the dump record and restarts the FLL history when length or wipe state changes.
     - Integration part: ``track settings_mid``, dumps against the model. Loop part: ``track loop_settings_mid`` (gains, discriminator, filter orders and lengths changed mid-integration, every update against the model), ``loop_proc settings``, ``loop_proc modes``. The loop design scales its gains by the dump's length instead (review row LR-2 and the architecture).
   * - DR-4
     - Hosts arm the time sync in the L1 and L5 instances 200 cycles apart, an epoch passes between the two writes, and the instances disagree by one epoch period forever.
     - high
     - The sync travels on the shared epoch net as a two-sample strobe sent by the master's timer, and every record takes the offset in force for its own internal index. Arming is separate from sending (row SR-2).
     - ``top/epoch_sync_two_full`` (``make long``): two instances on one epoch net, hosts arm on either side of an epoch in both orders. ``top/epoch_sync_two`` in CI takes the peer-first order and an unarmed peer. ``top meas_sync_two`` (seeds 1 and 2, one order each): both instances' measurement records carry identical reported indices.
   * - DR-5
     - Epoch at offset 40 of a block, channels in slots 0 and 11 dump at offset 10. Slot 0's loop result was in the measurement record and slot 11's was not, so the record depended on slot position.
     - medium
     - Lock and C/N0 in the record are the loop state after the last dump that ended at or before the epoch sample, and the record closes after that round's loop results.
     - ``meas dr5`` (unit bench: dumps in slots 0 and 11 at offset 10, on the epoch sample and just after it). Not yet at the top level against the tracking model.
   * - DR-6
     - After a gap, coast rounds lasted a few cycles, so the round for block b+2 prefetched a channel before its update from block b existed, and a record behind eight queued blocks missed its 4,096-cycle bound.
     - high
     - A round for block b+2 waits until every loop update from round b is written. With more than two blocks queued, the older ones are coasted. The 4,096-cycle bound holds in spec, and late records carry fault flags.
     - ``chan_sched behind``, ``chan_sched updates`` (late update flagged and dropped), ``chan_sched lost_erased``, ``track lost_blocks``, ``track long_gap``, ``front/rand_fast``, ``front/ring_full``. ``track loop_coast`` (loop updates through coasted rounds, held dumps), ``track loop_e128_all48``. ``make formal`` (``sched_slots``) proves the drain rule and the slot schedule of every round, coasted or not, at three slots.
   * - DR-7
     - Coasting an LFSR channel over a merged gap of 65,535 samples took about 8,900 single LFSR steps per channel and stalled correlation for about 107,000 cycles.
     - medium
     - Blocks are coasted one at a time with the LFSRs stepping several chips per cycle. A saturated gap count sets time-lost and stops every channel.
     - ``track long_gap`` (LFSR channels through a long gap, catch-up time printed), ``chan_sched long_gap_8192`` (gaps of 40 and 1,000 blocks, about 3,000 block times to catch up), ``track time_lost``, ``front/gaps``.
   * - DR-8
     - Core reset alone with both FIFO pointers at 9 cleared only the read side, so nine old entries were replayed. A sample reset alone moved the write pointer from 01101 to 00000 in one step.
     - high
     - Each side clears only its own pointers, on its own clock, after a request and acknowledge handshake with the far side. Neither side moves until both have left reset and both handshakes are complete (row SR-3).
     - ``async_fifo`` bench resets, ``front/reset_sample_short``, ``front/reset_sample_long``, ``front/reset_core``, ``top/resets``.
   * - DR-9
     - The acquisition accumulator needed eight read-modify-writes per cycle on one-port banks, and the fused scan inserted one point per cycle, adding about 755,000 cycles.
     - medium
     - The accumulator sustains eight read-modify-writes per cycle and the peak scan takes eight points per cycle with lane-local lists merged at the end.
     - ``acq full`` in the unit bench and ``make acq-full`` on the full-size top level: the reference job, 4,780,534 cycles from capture end to result.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - With 48 channels active and one erased block, coast slots of 12 cycles deliver 48 records in 144 cycles, but the integration unit takes one per 8 cycles. Records pile up, and a lost record holding a code epoch leaves that channel's period count wrong.
     - high
     - A coast slot lasts 32 cycles like a tracking slot, so records never arrive faster than the integration unit takes them. Any round then finishes within 420 cycles, so a backlog of k blocks clears within 6k block times (architecture, Schedule).
     - ``track coast48`` (48 channels through erased runs, every dump against the model, rounds within 420 cycles), ``chan_sched lost_erased``.
   * - SR-2
     - The master's host arms first and its timer sends the sync strobe before the other instance is armed. The other instance takes it as an ordinary epoch and waits forever, and the two instances report different indices for one sample.
     - high
     - Arming and sending are separate. Each instance is armed (``SYNC_CTRL.ARM``, shown in ``STATUS.SYNC_ARMED``), and only then does ``SYNC_CTRL.SEND`` make the master's timer send a sync epoch. An unarmed instance raises ``SYNC_UNARMED``.
     - ``top/epoch_sync_two_full`` (both orders of arming, ``make long``), ``top/epoch_sync_two``, ``front/timer``.
   * - SR-3
     - A sample-domain reset cleared the core-side read pointer asynchronously while the logic behind it kept running, so the empty flag could change just before a core edge and the sample counter or block position could jump.
     - high
     - A reset clears only its own domain's pointers. The other side receives a clear request through a synchronizer, stops transferring, clears its pointers on its own clock and acknowledges. The FIFO stays closed until both handshakes finish, whatever the reset pulse length.
     - ``async_fifo`` bench (one-cycle reset pulses on either side mid-traffic, and in ``sweep_*`` three resets per episode at every pair of handshake steps, stale acknowledges included), the ``async_fifo_clear`` proof (free clocks and resets, synchronizers that can take a bit one edge late), ``front/reset_sample_short``, ``front/reset_sample_long``.
   * - SR-4
     - A short sample-domain reset loses an unknown number of samples, but the index and NCOs carry on, so a channel can settle half a chip off on a BOC side peak with valid-looking measurements.
     - high
     - The core side treats a sample-domain reset like a saturated gap. The block in progress is erased, its descriptor carries ``time_lost``, and ``TIME_LOST`` and ``SAMPLE_RESET`` are raised. The scheduler stops every active channel on ``time_lost`` with a status code and measurements stay invalid until restart.
     - ``track time_lost`` (saturated gap and sample-domain reset alone stop every channel with ``LAST_RESULT`` 5), ``chan_sched time_lost``, ``front/reset_sample_short``, ``front/reset_sample_long``, ``top/resets``. ``top meas_time_lost`` reads the records after both kinds of stop and after a restart.
   * - SR-5
     - A GPS C/A channel has no pilot and no secondary code. With the code on the pilot taps and a pattern of 20 ones, three equal data bits match at any offset, so the bit alignment can be seven periods off.
     - medium
     - The synchronizer gets a data-only mode that counts sign transitions of the data prompt at each of the 20 offsets over many bits and hands the clear winner to the integration unit (rule in the architecture document, Bit synchronization without a pilot).
     - ``track sync_bit`` (C/A-like signal with random data bits at 40 dB-Hz, alignment and symbols against the model).

Review of the loop, measurement and DMA specifications
------------------------------------------------------

The loop processor, measurement latch and record DMA specifications were
reviewed once their first version was written, by a reader who had only the
documents. The rows below are the cases that broke them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - ``coasted`` saturates at 255, so ``256 * coasted > span`` never holds once a span reaches 65,280 samples (every 1 ms integration at 75 Msps). A fully coasted dump was processed, and its zero taps gave ``cordic(0, 0)``, about +100 degrees, as phase and frequency error.
     - high
     - A dump whose ``coasted`` is saturated is held as well.
     - ``loop_proc saturated``, ``loop_proc held``, ``track loop_coast``.
   * - LR-2
     - The third-order integrator entered ``F`` once per dump, so it stored the integration length. A change from 20 to 1 periods at 1 g left a 978 Hz/s ramp error.
     - high
     - ``F' = F + L * H' + ...``, so ``H`` is a rate change per code period.
     - ``loop_proc third_order`` (third order across length changes).
   * - LR-3
     - ``RATES`` never reaches the loop, so the next update undoes it, and a loop enabled after ``RATES`` steering resumes from the start seeds.
     - medium
     - A ``RATES`` travels in band in the slot job of its target block, like a ``START``. The loop processor seeds ``F``, ``H``, ``D``, ``w0`` and ``r0`` from the command's rates and restarts the FLL history, and the scheduler drops the update that the loop made before it saw the command.
     - ``loop_proc rates`` (every update against the loop model, and channels with zero gains that must give back the commanded rates exactly, one of them steered while its loop was off), ``chan_sched`` runs (the pending update dropped at the ``RATES`` job). At the top level: ``track loop_rates``: ``RATES`` 200 Hz off to three loop channels with the stale update due in the ``RATES`` block, in the block after it and in neither, and to a channel whose loop a later ``SETTINGS`` turns on. Every update equals the loop model's, and the first update made after each ``RATES`` is within 25 Hz of the steered rate (at most 11,179 units of 2^-32 cycle per sample off, against a step of 102,261).
   * - LR-4
     - The C/N0 window clamp (``sw = s + 4``) and the sign alignment of a wiped pilot read up to 1.2 dB high. Data dumps, aligned by the sign of their own in-phase part, read about 1 dB high at 30 dB-Hz with 1 ms dumps, and a GPS C/A-like channel has no pilot to fall back on.
     - medium
     - ``sw = s + 5`` and no sign alignment on a wiped pilot. After a sync, a data dump shorter than a data bit (``LOOP_CTRL.CN0_BIT``) is summed without sign alignment, and the open window is dropped at each bit edge, so no window spans one. Dumps of a whole bit keep the alignment. Pilot loops and channels with ``CN0_BIT`` = 0 are unchanged bit for bit.
     - ``loop_proc cn0_pilot``. ``bz_loop_model_test``: data-only dumps after bit sync, mean CN0 of 29.90, 40.03 and 50.04 dB-Hz at 30, 40 and 50 dB-Hz with 1 ms dumps and windows of 4, 30.03, 39.99 and 50.02 with windows of 16, and 29.98, 40.07 and 49.95 with 20 ms dumps and windows of 16, where sign alignment of the same 1 ms dumps gives 30.76 at 30 dB-Hz. ``loop_proc cn0_data`` (seeds 1 and 2): the same cases with windows of 4 and 16 for both lengths, every CN0 equal to the model's, group means between 29.67 and 30.10 at 30 dB-Hz and at most 0.26 dB off at 40 and 50 dB-Hz. ``loop_proc cn0_edges`` for the bit position under length and wipe changes, held dumps and stale generations. The accuracy campaign's data-only points are not part of these runs. Still open: 20 ms data dumps in a closed loop read about 42.5 to 43 dB-Hz at 50 dB-Hz, because dump-to-dump phase jitter counts as noise in the coherent window. The bit-exact model gives 42.18 dB-Hz at 50 dB-Hz with 0.05 rad of white jitter per 20 ms dump, for windows of 2 and of 8. A phase-insensitive narrowband power for whole-bit dumps is not designed yet.
   * - LR-5
     - ``CN0`` was per dump, so a length change dropped ``CODE_LOCK`` for a whole window unless the host moved the threshold.
     - medium
     - ``CN0`` is referred to one code period by subtracting ``lg(L)``.
     - ``loop_proc cn0_pilot``, ``loop_proc third_order``, ``loop_proc lock``.
   * - LR-6
     - At 10.23 Msps the epoch block alone takes 4,164 cycles to complete, and the bound also rested on a memory latency that no document gave.
     - medium
     - The bound is stated at 75 Msps with a memory that answers each burst within 900 cycles.
     - ``top meas_records``, ``top meas_sync_two`` (worst 2,737 cycles with memory answering within 800).
   * - LR-7
     - Bursts still in flight after a ring disable or a core reset have no end the host can see, so up to 1 KB can land in freed memory, or stale data and a stale response can complete a new burst.
     - medium
     - ``RING_STATUS.DRAINED`` is set while a ring is disabled and none of its bursts waits for a response. The host waits for it before it frees the ring's memory or resets the core alone, or the interconnect is reset with the core. What the manager does at a core reset is specified (interface specification, AXI4 manager, Core reset): the write valids and ``b_ready`` fall with ``rst_ni``, the cut burst is never finished and the responses still owed are not taken.
     - ``dma drained`` (slow memory, every ring, a second session under old bursts), ``dma drained_error`` (error responses before and after the disable), and a bus monitor in the ``dma`` bench that checks the bit on every ``RING_STATUS`` read of every test. At the top level: ``top ring_drained`` (seeds 1 and 2): a slow memory, the measurement ring disabled with bursts waiting, enabled and disabled again before they finished, and disabled with a burst that gets an error response. Each of 163 reads of ``RING_STATUS`` (seed 1) against the ring's bursts in the memory's log in the cycle before its ``PREADY``, no burst started after a disable, ``AXI_ERROR`` without ``ERROR`` for the late error. ``top meas_axi_error`` reads the bit after its disable. ``top reset_mid_burst`` (seeds 1 and 2): the core reset after beat 3 and beat 4 of a measurement burst with two and three bursts outstanding and the memory reset alongside, the valids and ``b_ready`` low from the falling edge on, no address or beat until the ring is enabled again, a read in the first cycle after the reset, and the 12 records after it in a new ring against the front-end model.
   * - LR-8
     - Back-to-back rounds space a channel's jobs 384 cycles apart, while the old dump can still be in the loop processor at job + 386, so a restart could take in the old generation's dump.
     - medium
     - A dump of a generation other than the last ``START``'s is ignored. The generation is checked as the dump enters and again at each of its write-backs (FLL history and bit position, loop state), so a ``START`` that lands while the dump is in flight drops it there.
     - ``loop_proc stale`` (old-generation dumps sent on purpose), ``track loop_restart``, ``loop_proc start_in_flight`` (seeds 1 and 2, a ``START`` 0 to 6, 12, 16 and 40 cycles after a loop dump of its channel, 30 overtaken dumps each ignored, every later update and status against the loop model).
   * - LR-9
     - The FLL history and the C/N0 window carried over a switch of ``PILOT``, giving ``e_freq`` near half a cycle on E1.
     - low
     - The component is part of the history.
     - ``loop_proc component_switch``.
   * - LR-10
     - An 18-bit unsigned gain does not fit an 18x18 signed multiplier.
     - low
     - Gains are 17 bits.
     - ``loop_proc gain_bit17``.

Review of the synchronizer and acquisition specifications
---------------------------------------------------------

The synchronizer and FFT acquisition specifications were reviewed from the
documents alone, once their first version was written and
while the units were being built. The rows below are the cases that broke
them. Rows marked open are listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-S1
     - The loss count is reached in block ``b`` and an unsync goes out for ``b + 2``. The host writes a ``SYNC`` for ``b + 1``, which names the same code period. The unsync, applied in the later block, undid the host's ``SYNC`` although the host was told it applied.
     - medium
     - A record with a host ``start``, ``stop`` or ``sync`` flag drops the channel's pending command whatever its target block.
     - Tracking model self-test (``bz_model_test``). ``track sync_host_pending`` runs a host ``SYNC`` for the target block of a pending unsync and of a pending sync. The ``b + 1`` form is not run at the top level.
   * - SR-S2
     - E5a with 4-period data integrations and 20-period symbols: leaving the dump that enters ``SYNCED`` out of the sum shifts every symbol by one integration, so each straddles two true symbols.
     - medium
     - The dump that enters ``SYNCED`` starts the first symbol and the loss count.
     - ``track sync_e1``, ``sync_e5a``, ``sync_ring`` (every symbol against the model).
   * - SR-S3
     - After a host ``SYNC`` the polarity reported in ``SYNC_STATUS`` and in symbols was left from an earlier failed confirmation.
     - low
     - Polarity 0 after a host ``SYNC`` and in mode ``BIT``.
     - Sync model self-test; ``track sync_bit``.
   * - SR-S4
     - The state RAM is not cleared by a core reset, so the status could show old states.
     - low
     - Every channel reads ``IDLE`` after a core reset (a per-channel fresh flag resets); the pattern copy keeps its contents like the integration unit's store.
     - Not run at the top level.
   * - SR-S5
     - The loss counter's clear on entry to ``SYNCED`` was not stated, so a reader could drop at once after a re-sync.
     - low
     - The counter clears on every entry to ``SYNCED``.
     - ``track sync_loss``.
   * - SR-S6
     - The sign of a zero prompt and the period compare across the 32-bit wrap were open.
     - low
     - Zero counts as positive; periods compare as signed differences.
     - Sync model self-test.
   * - SR-S7
     - A ``SETTINGS`` that changes the secondary length mid-search left the index counters of one length against another, so two readers issued the sync at different dumps.
     - low
     - A change of length restarts the channel's state as a start does.
     - Sync model self-test; ``track sync_length`` (a channel in ``CONFIRM`` back to ``SEARCH``, a synced channel back to ``SYNCED`` with its next wiped dump, on both changes).
   * - SR-S8
     - ``DATA_INDEX`` below the data secondary length cannot hold for E1-B, and a nonzero one would start data integrations inside a symbol.
     - low
     - 0 for no secondary code, and ``DATA_INDEX`` must fall on a symbol's first period.
     - Specification.
   * - SR-S9
     - Range checks on raw write data refuse a byte write that leaves a field unchanged.
     - low
     - Checks apply to the value after the byte strobes.
     - ``track sync_strobes`` (a lane write that leaves ``SYMBOL_PERIODS`` or ``BIT_COUNT`` as it is, and lane writes that take them out of range).
   * - SR-S10
     - The per-channel ``SYNC_CTRL`` clashed with the front end's register of that name.
     - low
     - Renamed ``SYNC_CHAN_CTRL`` (``BZ_SYNC_CHAN_*`` in the header).
     - ``track sync_regs``.
   * - SR-S11
     - A ``SETTINGS`` that changes the secondary length restarts a channel and keeps ``SYMBOLS``, but the count field of its symbol records started again from 0, so a host that checks the records' count against ``SYMBOLS`` saw a jump.
     - low
     - The records' count runs on across the restart, as ``SYMBOLS`` does, and restarts only at a ``START`` (Synchronizer specification, Channel state).
     - ``track sync_length`` (every symbol record, its count included, equal to the model's across two length changes).
   * - SR-A1
     - Going back to a cached code by writing its tag alone leaves the code length and rate of another code in the registers, so the handoff takes the code phase modulo the wrong length.
     - high
     - Each cache entry keeps the ``CODE_LENGTH`` and ``CODE_RATE`` it was filled with, and the handoff of a job takes both from the entry it used, never from the registers.
     - ``acq cache_handoff`` and ``mid_cache_handoff``: a 63-chip code in entry 0, a 31-chip code in entry 1, then the first code by its tag alone. The handoff matches the model bit for bit and the formula with the first code's length and rate.
   * - SR-A2
     - A time-lost event after the capture, or while it waits for its start sample, is not seen, so a handoff can use an index that no longer matches real time.
     - medium
     - A time-lost event while the capture waits ends the job with ``RESULT`` 3. One after the capture and before the handoff ``START`` is offered ends it with ``RESULT`` 3 instead of the ``START``, with the search results reported. A job without handoff ends as usual, because its results describe samples taken before the event and ``START_INDEX`` is a reported index.
     - ``acq time_lost`` and ``mid_time_lost``: time lost while waiting for a start index and for the first beat, after the capture with and without handoff, and in the handoff arithmetic, every register and the absent ``START`` against the model.
   * - SR-A3
     - A sample-domain reset with beats still in the blanker can fall inside a capture unnoticed, because the indices stay contiguous.
     - medium
     - The sample beat carries ``after_break`` on the first beat after a core reset, a sample-domain reset or a gap (interface specification, Internal records), and a capture that meets it ends with ``RESULT`` 3 like a missing index. A capture that starts on the flagged beat runs.
     - ``front`` (the flag of every beat against the model in every test), ``acq gap`` and ``mid_gap`` (break beats in mid-capture and at the start). ``top_acq reset_capture``: a sample-domain reset in mid-capture, and a capture started between the reset's time-lost event and its flagged beat, which takes eight beats from the blanker and ends with ``RESULT`` 3 at the flagged one.
   * - SR-A4
     - An ``ABORT`` after the handoff ``START`` was taken reported 4, but the ``START`` still applied.
     - medium
     - Once the ``START`` is offered, ``ABORT`` has no effect and the job ends with the scheduler's answer (``RESULT`` 5, 6 or 7). The RTL and the model first waited for the answer but still reported 4; the wiring review below found it, and both were corrected.
     - ``acq abort_handoff``: ``ABORT`` 100 cycles after the ``START`` was taken, ``RESULT`` 5 from the unit and the model.
   * - SR-A5
     - A handoff ``START`` and a host command for one channel in the same cycle have no stated order.
     - low
     - The channel window takes a handoff only between host accesses, so a host access that has begun goes first, and a handoff to a channel with a pending command is answered busy (``doc/acquisition.rst``, Wiring at the top level).
     - ``top_acq handoff_busy``, ``window_handoff`` (rows WR-1 to WR-5).
   * - SR-A6
     - The cache entry to replace was undefined when the previous job used none.
     - low
     - The entry not used by the last job that reached the code spectrum step, entry 0 after reset.
     - ``acq cache``, ``mid_cache``.
   * - SR-A7
     - The bad configuration check misses channel numbers 48 to 63 and a code rate with bit 39 set.
     - low
     - The check at ``START`` also refuses a code rate with bit 39 set, a ``CODE_CTRL.CHANNEL`` of the build's channel count or more with ``SOURCE_RAM`` set, and with the handoff enabled a ``HO_CTRL.CHANNEL`` of the channel count or more or a handoff code rate with bit 39 set.
     - ``acq bad_config`` on a unit of 40 channels: each refused case ends with ``RESULT`` 8, and a job with the same fields where they are unused runs and passes.
   * - SR-A8
     - Result registers during and after a partial job were not defined.
     - low
     - Stated per register group.
     - ``acq`` runs (registers after every complete job).
   * - SR-A9
     - A remainder by repeated subtraction would take about 3,500 cycles, more than the four-block lead of a handoff.
     - low
     - The handoff uses sequential shift-and-add and shift-and-subtract units. From the peak result to the ``START`` offered it takes 142 cycles plus one per bin from the centre bin (34 fewer when ``DEC_RATE`` is 0), at most 162, against a lead of at least 2,048 cycles.
     - Every ``acq`` run with a handoff checks the count exactly and the limit of 162 (``handoff``, ``mid_handoff``, ``cache_handoff``, ``random``). ``acq handoff`` ends with a peak in bin 0 of 41, which takes the full 162 cycles.
   * - SR-A10
     - ``CODE_RATE_LO`` and ``CODE_RATE_HI`` clash with the tracking core's register names.
     - low
     - Renamed ``ACQ_CODE_RATE_LO`` and ``ACQ_CODE_RATE_HI``; every engine register is ``BZ_ACQ_*`` in the header.
     - ``top reg_map`` (header against the register map).

Review of the acquisition wiring
--------------------------------

Once the engine was wired into the top level, the wiring specification and
its RTL (channel window, code read port, top) were reviewed against each
other, and the suspect timings were run in a small bench of the window with
a scheduler stand-in. The rows below are what that found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR-1
     - A host ``COMMAND`` for the handoff's channel that reaches the scheduler as the handoff ``START`` resolves keeps ``PENDING`` high, so the engine was told that command's result (``START`` applied, engine told late).
     - medium
     - The window answers on its own ``START``'s resolution.
     - ``window_handoff command_at_resolve`` (the host command in the resolving cycle and the next, on three slices) and ``random``.
   * - WR-2
     - A host write set up during the six shadow writes was released in the cycle the ``START`` left, before ``PENDING`` showed it, and changed the pending ``START``.
     - medium
     - Host window accesses wait until ``PENDING`` shows the ``START``, and then end with PSLVERR as specified.
     - ``window_handoff write_after_take``: four kinds of write set up at eleven points from 1 to 98 cycles after the take, among them every cycle of the eight shadow writes. Since row WR-7 every shadow write among them ends with PSLVERR.
   * - WR-3
     - ``ABORT`` after the ``START`` was offered still reported 4 (row SR-A4).
     - medium
     - As SR-A4.
     - ``acq abort_handoff``.
   * - WR-4
     - Back-to-back ``COMMAND`` writes with no idle bus cycle kept a handoff out indefinitely, and its ``START`` ended late.
     - low
     - Only a command in flight to the same channel holds a handoff back.
     - ``window_handoff command_stream``: taken by the end of the host transfer in progress, at most 4 cycles.
   * - WR-5
     - The specification both said that a handoff refused as busy changes nothing and that ``LAST_RESULT`` and ``CMD_REJECTED`` behave as for a host ``START``.
     - low
     - A handoff refused at the window sends nothing and leaves both as they were; a ``START`` that is sent behaves as a host ``START``.
     - ``window_handoff busy`` and ``random`` (no command sent, ``STATUS``, shadows and ``CMD_REJECTED`` unchanged), ``top_acq handoff_busy``.
   * - WR-6
     - A handoff ``START`` that never resolves (the sample stream stops) keeps the engine busy, and time lost after the ``START`` is offered can let it apply with a stale code phase.
     - low
     - For the first part, ``ABORT`` now ends the job in every state within 48 cycles, which replaces the rule of row SR-A4: an offered ``START`` not yet taken is withdrawn (``RESULT`` 4), and for a taken one the engine raises ``handoff_cancel_o``. The window drops a ``START`` whose shadows it has not begun to write (``RESULT`` 4) and otherwise leaves it pending in the scheduler and says so (``RESULT`` 10). The scheduler's answer in the cycle of the ``ABORT`` wins. For the second part, the scheduler refuses a ``START`` still pending when time is lost before its target block (``LAST_RESULT`` 6), and the engine ends with ``RESULT`` 9 (row SR-A2 and the tracking core specification, Time lost and pending starts).
     - ``acq abort_handoff`` (seeds 1 and 2): ``ABORT`` in the arithmetic, while offered, after the take with each answer, and with the answer in each of the five cycles around the write, each ended within 48 cycles (22 at most) and followed by a passing job. ``window_handoff cancel``: a cancel at 17 points from 1 to 130 cycles after the take and in the four cycles around the resolution, each answer and its cycle, the channel's ``STATUS``, ``START`` and shadows, and the next handoff taken at once. ``top_acq handoff_abort``: ``ABORT`` in every phase of a job at the top level, in the handoff arithmetic (``RESULT`` 4, nothing written or sent), with the ``START`` pending in the scheduler and with the sample stream stopped before its target block (``RESULT`` 10 within 4 cycles, the ``START`` applying once the samples resume), and a passing job after them. ``top_acq start_time_lost``: a handoff ``START`` and a host ``START`` pending across a saturated gap, both refused with ``LAST_RESULT`` 6 and the job ended with ``RESULT`` 9.
   * - WR-7
     - The L5/E5a engine cannot hand off its 10,230-chip codes, which come from the LFSR pairs, because a ``START`` of an LFSR channel needs the states for chip ``CODE_CHIP - 2``, which the host cannot know in advance.
     - high
     - The window reads the channel's code and LFSR shadows after the take and forms both pairs' states with ``bz_acq_lfsr_jump``, a jump-ahead by ``x^q mod p(x)`` in 80 cycles, and writes them with the other fields. Shadow writes to the channel are refused from the take on (after an access set up in the cycle of the take, row WR-8), so the states match the ``START``. The ``START`` leaves 97 cycles after the take, inside the lead.
     - ``acq lfsr_jump`` (seeds 1 and 2, 370 cases each): the jump unit against stepping in the testbench, on the C/A and E5a tap sets and random ones, every stage count, chips 0 to 3, near the code length and in between. ``window_handoff lfsr_states`` (96 handoffs per seed): the words each ``START`` loaded against stepping the channel's shadows, and the 97 cycles. ``window_handoff prepare_busy``. ``top_acq handoff_lfsr``: an E5a-like signal with 10,230-chip LFSR codes searched and handed off into an LFSR channel, the state words against the tracking model and every dump and loop update against the models until phase and code lock.
   * - WR-8
     - The handoff ready followed the setup phase of a host access in the same cycle, so a path ran from ``PADDR`` through the window's decode to ``handoff_ready_o`` and missed 600 MHz by 61.71 ps in the host unit.
     - medium
     - The ready looks only at registered window state. A host access set up in the cycle of the take still goes first, because the window holds its shadow reads and the channel's write lock until that access ends.
     - ``window_handoff write_at_take``, ``random``, and ``make synth-unit UNIT=bz_host_small`` (Implementation, Host register file).

Review of the RAM wrapper
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RW-1
     - With ``RegisterInputs`` set, ``bz_ram_sp`` held each macro's enable and write copies and the access and row registers of its read mux in flops without reset, so the first clock edge after power-on could present a random enable and write to a macro, and a gate-level run from an unknown state saw an unknown ``ce_in``.
     - medium
     - These registers take the asynchronous reset, and the ``keep`` attribute stays on the copies' ``always_ff``. The address and data copies keep no reset.
     - every ``acq`` test, ``make synth-unit UNIT=bz_acq_fft`` (one enable and write copy per macro kept, Implementation, Macro pins), and ``make gates``, which checks every macro enable from the first edge after the reset is applied but has not yet run on a netlist of this RTL.

Review of the handoff pull-in
-----------------------------

A read of the top-level handoff run found its code loop off centre. We
traced it with the tracking and loop models on the run's own beats and with
the double-precision receiver on the same signal and loop words.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HP-1
     - After a handoff of a 45 dB-Hz BPSK signal captured at two beats per acquisition sample, the late prompt power stayed 1.7 to 2.1 times the early to the end of the run, and C/N0 read 40.70 dB-Hz. The handoff counted the code phase from the first beat of the peak's acquisition sample, while the peak stands for the middle of the beats the sample averages, so every decimated handoff put the replica half a beat ahead (0.062 chip here, 0.172 chip in all with the peak's rounding). The run's loop words had a quarter of the pull-in shares of the loop specification at its 2,048 samples per dump, so its DLL needed about 32 dumps per time constant and had not removed the error within the run. Its three other satellites at the same power also lowered the C/N0 that the channel sees by about 3 dB.
     - medium
     - The handoff takes both legs of the code phase at the middle of an acquisition sample, ``((2 delta + 1) code_rate) >> 1`` and ``((2 tau + 1) CODE_RATE) >> 1`` (acquisition specification, Handoff), in the RTL and the model. The run uses the pull-in shares at its dump length (``PLL_K1``, ``FLL_K1`` and ``DLL_K1`` at shift 17, ``PLL_K2`` at shift 16), and its other satellites are 15 dB weaker.
     - ``top_acq handoff_lock``: the handoff within 0.11 chip of the signal (the peak's rounding alone), every dump and update against the models, and over the last 20 of 44 dumps late over early power 0.978 (bound 0.8 to 1.25) and C/N0 45.86 dB-Hz (within 1 dB). ``acq handoff`` and ``cache_handoff`` (the bench's own formula) and ``bz_acq_model_test`` with the new arithmetic. ``track loop_pullin_e1`` and ``loop_pullin_e5a`` with the same centring check on the pilot (1.015 and 0.993), and their ``_full`` forms in ``make long``: ``loop_pullin_e5a_full`` 1.033 and 0.954 on seeds 1 and 2, and ``loop_pullin_e1_full``, lengthened to 3,400 blocks so that 20 dumps have settled, 1.102 and 1.015 (test plan, Handoff centring).

Review of the C/N0 of long dumps
--------------------------------

The C/N0 estimate of dumps of two or more periods, which takes the
code-period powers inside each dump, was reviewed for the dump lengths that
the channels use, 2 ms on the E5a pilot and 20 ms on C/A-like data after
the bit sync. The first three rows are the cases that broke its conversion
and validity rules as they stood, and the last two are about how the
accuracy campaign judges the estimate.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LD-1
     - A C/A-like channel with 20 ms data dumps and ``CN0_M`` = 1. With the window size ``M`` = 4 in ``v = M B' - A'``, the ratio of narrowband to wideband power of a 20-period dump exceeds 4 once the signal-to-noise ratio per period passes 0.19, so ``v`` is negative and ``CN0`` saturates at 32767. With ``M = L`` but the ``lg(L)`` term of row LR-5 kept, ``CN0`` reads ``10 log10(L)`` low, which is 13 dB at ``L`` = 20.
     - high
     - The conversion takes ``v = L B' - A'``, where ``L`` is the number of periods summed in the dump and comes with it, and has no ``lg(L)`` term. The narrowband power is formed from the same rounded period sums as the wideband power, so both have the same scale.
     - ``loop_proc cn0_periods`` (dumps of 2, 4, 5 and 20 periods on data-only and pilot channels, every update, ``CN0`` and ``CN0_VALID`` against the loop model) and ``loop_proc cn0_data`` (20 ms data dumps after the bit sync at 30, 40 and 50 dB-Hz, every ``CN0`` equal to the model's and each group's mean within 1 dB of its level). Mutants m64 to m68 and m72 die in ``cn0_periods``, and m75 in ``track one_channel``. ``track sync_e5a`` compares the period powers of its 4-period data dumps after the sync with the tracking model, dump by dump. In a closed loop, the 20 ms channel of the accuracy points ``ca_30_one``, ``ca_40_one`` and ``ca_50_one`` (``make accuracy``) reads -0.56, -0.35 and -0.38 dB against the signal's C/N0 (accuracy specification, Results).
   * - LD-2
     - An E5a pilot with 2 ms dumps (``L`` = 2) and ``CN0_K`` of 0 or 1. One dump gives the noise term only two degrees of freedom, so the readings average 2.5 dB high in dB, one in ten reads 10 dB high, and at 30 dB-Hz one dump in five gives ``u <= 0`` and outputs -32768.
     - high
     - The dumps' powers are summed over a window of ``M = 2^(CN0_M + 1)`` dumps before the filters. After every clear (a ``START``, a sync, a length change) ``CN0_VALID`` stays low until ``(L - 1) M min(nwin, 2^(k + 1) - 1)`` reaches 12, which keeps the bias under about 0.2 dB.
     - ``loop_proc cn0_periods``: halfway through, a length change, a ``RATES`` or a ``START`` on every channel, and the test requires ``CN0_VALID`` to fall at least once and to rise at each of the four lengths, with every value against the loop model. Mutants m69, m70 and m71 die there. The 2 ms channel of the E5a long-dump accuracy points at 30 and 50 dB-Hz (``e5a_30_long`` and ``e5a_50_long``, ``make accuracy``) reads -0.03 and -0.21 dB, with no invalid reading in any measured record (each run fails on one).
   * - LD-3
     - A sample-FIFO overflow of 0.8 ms inside a 20 ms C/A dump at 50 dB-Hz. The coasted period keeps a fifth of its signal, the dump reads about 7 dB low, and the filter stays more than 1 dB low for four dumps.
     - high
     - A dump with any coasted block neither adds to the window nor moves the filters, and it does not clear them either. This holds on both C/N0 paths, the one-period windows and the period powers of longer dumps.
     - ``track loop_cn0_gap`` (a 0.8 ms gap inside a 20 ms dump and inside a window of 1 ms dumps, every ``CN0`` against the model, and after the gap each channel within 1 dB of the reading that the generator's own signal gives: 8.92 against 8.88 dB per period for 20 ms dumps and 8.85 against 8.70 dB for 1 ms dumps). ``loop_proc cn0_periods`` (coasted dumps of 2 to 20 periods, each ``CN0`` and ``CN0_VALID`` against the loop model), where mutants m73 and m74 die.
   * - LD-4
     - The accuracy campaign ran fast code loops (a time constant of 10 to 40 dumps), which lose SinBOC prompt power, so E1 at 30 dB-Hz read -1.06 and -1.29 dB. Judging C/N0 on a slower loop than the RMSE, chosen after those misses, would move the target, because a user running the fast loop still sees the loss.
     - medium
     - The accuracy specification states one code-loop setting per C/N0 before any run, as its share per period and ``B_L T`` with the reason a receiver would choose it: a share of 0.0125 per period at 30 dB-Hz (``B_L T`` about 0.0031) and 0.05 at 40 and 50 dB-Hz (about 0.0128), the same bandwidth in Hz for longer dumps with the share capped at 0.5. Each point uses that one setting for its RMSE ratio and its C/N0 error, and a miss at it is listed with the double-precision receiver's figure.
     - Accuracy specification, Loop gains (the table, committed before the campaign). ``make accuracy``: ``e1_30_one`` reads -0.80 and -0.89 dB at the stated setting, and every miss is listed with the model's figure (Results).
   * - LD-5
     - Eight seeds give a ratio interval of about 0.10 either side at 30 dB-Hz, so a ratio of 1.13 or 1.18 stays undecided and ships.
     - medium
     - A point above 1.10, or one that the interval cannot decide, gets seeds until its interval is at most 0.05 either side, or sixteen seeds. An estimate still above 1.10 is traced to its fixed-point step with the double receiver's ``+dp_table`` and ``+dp_fixed`` switches, and fixed, or listed when the trace finds no fixed-point cause.
     - ``make accuracy`` runs pooled with ``scripts/accuracy.py --logs``: ``e5a_30_two_eml`` passes at 0.891 (0.747 to 1.015). The seed rule was not met, because the campaign ran out of time at four and five seeds. The traces of ``ca_30_one``, ``e1_40_long`` and ``e5a_30_long`` put the excess on the carrier table's 0.25 dB loss, which is not fixed, so those points are listed as misses (accuracy specification, Tracing the misses).
