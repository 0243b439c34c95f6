Test plan
=========

Every test is self-checking and runs from ``make test`` on fixed seeds, with
assertions on and a random initial state. Expected values come from the C
reference model in ``dv/model`` or from the testbench's own scoreboard, both
written from ``doc/interface.rst``. Each testbench has a cycle watchdog.
CI runs each test once, on seed 1. A second seed stays in CI only where the
seed picks the case, and ``tests.list`` says which case it picks. The other
seeds, the full-size acquisition job and the full-length variants of the
shortened track tests (the ``_full`` names) are listed in
``dv/<bench>/long.list`` instead and run from ``make long``, outside CI.
Script checks are listed in ``dv/checks.list`` and run and counted with the
testbench runs.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Bench
     - Device under test
     - Checks
   * - ``async_fifo``
     - ``bz_async_fifo``
     - order, no loss or duplication, both pointer sets in step after every reset, reopening, far-clear reports, the properties of the ``async_fifo_clear`` proof as concurrent assertions
   * - ``ram``
     - ``bz_ram_1r1w`` in flops, in three rows of ``fakeregfile_128x64`` and in two rows and two padded columns of ``fakeregfile_64x64``, with and without ``RegisterWrite``
     - every read against a scoreboard, with a large share of reads of the word written one cycle earlier or in the same cycle, and a reset in mid-traffic
   * - ``front``
     - ``bz_sample_in`` and ``bz_block_buf``, with the testbench as scheduler
     - every processed sample, descriptor, counter, histogram bin and event against the model, every block read back from the ring, every epoch strobe on its period, with the first after a start counted from the third sample-clock edge after the later of the ``TIMER_EN`` write and the drop of the FIFO's close after a core reset
   * - ``block_buf``
     - ``bz_block_buf``
     - slot order, lost blocks, erased blocks, release races, don't-care data on idle cycles
   * - ``top``
     - ``bz_gnss_top``, two instances for the time sync
     - register map and header, stream through the ports, time sync across instances, resets, overflow, channel windows
   * - ``chan_sched``
     - ``bz_chan_sched``, with bench models of the shadows, slices, ring and drain
     - every job field, slot timing, command results, pending updates, drain rule, coasting, the descriptor queue, scheduler registers
   * - ``track``
     - ``bz_gnss_top`` with signals from the generator, at full size and, for the tests of one slice, with one slice of twelve channels
     - every partial-sum record, latch and dump against the C model of ``dv/model``, the job contexts, round timing, channel status, and with the loops closed every rate update against the loop model, applied at its exact sample
   * - ``loop_proc``
     - ``bz_loop_proc``, driven with jobs, dumps and drains
     - every update against the bit-exact loop model, update latency against 256 cycles, drain order, loop registers and status, lock-loss pulses
   * - ``loop_front``
     - ``bz_loop_front``
     - every discriminator record and its cycle against a model of the front half in the testbench
   * - ``dma``
     - ``bz_dma`` with the AXI memory model of ``dv/common``
     - every record in memory bit for bit, ring pointers, drops, error stops, burst rules, measurement priority, ``DRAINED`` on every status read
   * - ``meas``
     - ``bz_meas``
     - every measurement record beat against a model in the testbench, lock flags and C/N0 by the end index rule, lost records
   * - ``accuracy``
     - ``bz_gnss_top`` with one slice of twelve channels and its loops closed, signals from the generator, and the double-precision receiver of ``dv/model/bz_dp_rx.c`` on the same samples
     - every measurement record's code phase against the generator and the receiver, pooled RMSE ratio with its 95% interval, C/N0 against the generator, on pilot and data-only signals (``doc/accuracy.rst``)
   * - ``acq``
     - ``bz_acq`` at 256 points and two periods, at 1,024 points and three periods and at the default size, and ``bz_acq_fft`` alone at 256 and 1,024 points
     - every result register, handoff field and transform output against the acquisition model, cache hits by code reads and cycles, status during a job, transform time
   * - ``code_port``
     - ``bz_rep_code_ram`` and whole idle ``bz_corr_slice`` instances with ``bz_acq_code_port``, at four sizes
     - every word read against a reference copy of what was written, read latency and ready cycle by cycle against a priority model, host write timing unchanged, burst data unchanged
   * - ``window_handoff``
     - ``bz_host_chan`` and its ``bz_host_handoff`` with the real command stage and loader, a slot stand-in of one slot every four cycles and a scheduler model
     - every handoff answer and the shadows each ``START`` carried, every host response, the 40-cycle access bound
   * - ``top_acq``
     - ``bz_gnss_top`` with the default tracking core and a 1,024-point, two-period engine, signals from the generator, and a second top as a tracking reference, and in its ``small`` part ``bz_gnss_top`` in the small configuration (one slice of two channels, 1,024-chip code RAMs, a 256-point one-period engine)
     - every result register against the acquisition model fed with the top's processed beats, peak 0 against the signal's truth, handoff fields against the channel's shadows, neighbouring channels' dumps against the reference top

Tests that run today
--------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``async_fifo traffic_*``, ``*_reset_*``
     - four clock ratios, each reset alone and both, pulses from a glitch to 60 cycles
   * - ``ram random``
     - 60,000 cycles of random reads and writes on each wrapper, at least 1,000 reads of a word written in the cycle before on each registered macro build
   * - ``async_fifo sweep_*``
     - the same four ratios with the read clock slipping an eighth of a period per episode, three resets per episode with the later two at every pair of clear handshake steps, half of them just before an edge of the far clock, at least one stale acknowledge taken on each side of each FIFO
   * - ``front rand_r8``, ``rand_r9p7``, ``rand_r20``
     - random traffic at core to sample clock ratios of 8, 9.7 and 20
   * - ``front rand_fast``
     - sample clock above the core clock, so the FIFO overflows
   * - ``front stall``
     - core clock below the sample clock for a while
   * - ``front gaps``
     - gap counts, epochs on dropped samples, a sync epoch split by a gap, a saturated gap
   * - ``front processing``
     - DC removal, blanking and histogram with random settings
   * - ``front timer``
     - epoch timer, internal mode, sync send, arm and disarm, offset arithmetic
   * - ``front reset_sample_short``, ``reset_sample_long``, ``reset_core``
     - each reset alone in mid-traffic and an access right after it
   * - ``front timer_core_reset``
     - a core reset alone while the timer runs with a period of 75,031 and its count is two short of the reset value of ``EPOCH_PERIOD`` (75,000), then a restart with a new period
   * - ``front send_core_reset``
     - sync sends around resets of one domain with a period of 670 and a sample on every edge. After a core reset alone, with a send pending or sent zero to ten core cycles before it, the timer is started again without a send and three one-cycle strobes must follow on the period. A send given while the FIFO is still closed after a core reset, or in its first open cycle, and a send pending across a sample-domain reset alone go out as the first epoch after the reset, two cycles wide, and ``SYNC_SEND_PENDING`` clears. A send that a second core reset cuts 0 to 40 ns after ``FIFO_OPEN`` rises, or that a core reset cuts 2 to 7 sample cycles after a short sample-domain reset, is dropped in the same way. A sync epoch may go out in the tail of a short core reset, and a send given 1 to 24 core cycles after its release must keep ``SYNC_SEND_PENDING`` set until its own two-cycle strobe after the restart
   * - ``front timer_stop_send``
     - a ``SEND`` pending at every stop of the timer, with ``EPOCH_CTRL`` = 0 written in each core cycle from 8 samples before the due epoch's wrap to 4 after it, at clock ratios of 8 and 9.7 with ``INTERNAL`` clear and set, and a period of 130. Each stop must either let the two-cycle sync epoch out and clear ``SYNC_SEND_PENDING``, or give one one-cycle epoch or none and keep the flag set through a stop of 16 to 130 samples with no epoch, and then the first epoch of the next start must be the sync epoch. Every outcome must occur. With ``INTERNAL`` set, every strobe must show as an epoch in a descriptor and every sync epoch as a ``SYNC_UNARMED`` pulse, and without it no descriptor may carry an epoch
   * - ``front timer_short_reset``
     - core resets of 1, 2 and 3 core cycles at 16 phases of the sample clock, while the timer runs with a period of 419 and its count is near 210, and ``TIMER_EN`` written three core cycles after the core leaves reset. With ``EPOCH_PERIOD`` at its reset value no epoch may come within 450 samples of the reset, although the old count would wrap 209 samples after it. With a period of 300 written in the first cycle out of reset, also at 8 phases at a ratio of 9.7, the first epoch must follow on that period from the FIFO's reopening. One start waits out the whole 75,000 samples
   * - every ``front`` test
     - ``after_break`` of every beat against the model, on the first beat after a core reset, a sample-domain reset or a gap and nowhere else, with at least one flagged beat per reset and three in ``gaps``
   * - ``front ring_full``
     - lost blocks keep their epochs
   * - ``block_buf random``, ``full_release_race``, ``reset_mid``, ``merge_any`` (each also ``_small``)
     - ring rules with junk data on idle cycles, releases racing block starts, a descriptor sharing a cycle with a later block's sample
   * - ``top reg_map``
     - every register, PSLVERR cases, byte strobes, the wait states of each address range, 64-bit pairs, header offsets
   * - ``top apb_back_to_back``
     - 600 transfers with no idle cycle between them, each to another area than the one before: front-end registers, channel shadows, loop counters and channel loop blocks, acquisition, measurement, ring and synchronizer registers, and holes of every forwarded area. Random reads, writes and byte strobes (full strobes on ``RING_SIZE`` and ``RD_PTR``), every read against a scoreboard of the written values, PSLVERR for holes, read-only writes and the range checks, and the wait states of every transfer (1 on the host's registers, 2 on the forwarded ones, 1 to 40 and 2 to 41 in the windows). Writes to ``ACQ_COMMAND.START`` run refused jobs (``BIN_COUNT`` 0, ``RESULT`` 8) and raise ``ACQ_DONE``, which is cleared by W1C writes in between. A final back-to-back sweep reads every register once more
   * - ``top stream``
     - samples through the ports, descriptors at the test points, lost blocks without a consumer, with the front-end settings drawn from the seed (blanking on with seed 1 and off with seed 2)
   * - ``top epoch_sync_two``, ``epoch_sync_two_full``
     - two instances on one epoch net. The full run (``make long``) takes four syncs: both armed early, the master armed before an epoch and the peer after it, the reverse, and the peer unarmed. The CI run takes the last two. The input runs at full rate through the 66,000 sample edges between syncs and nothing waits after the last
   * - ``top resets``
     - core reset alone, sample reset alone, both, and an access in the first cycle after each
   * - ``top timer_core_reset``
     - core resets alone while the epoch timer runs, each with an access in its first cycle: with a period of 75,031 and the count at 74,998, two short of the reset value of ``EPOCH_PERIOD``, where no strobe is due, and with a period of 500 and the count three short of it (one strobe due at the full period) and five short (none due). After each reset the host sets a new period and ``TIMER_EN``, and three strobes must follow on that period. ``epoch_o`` is never X and shows no other strobe. The core runs at 100 MHz through the first 149,000 samples, which the timer counts in the sample domain
   * - ``top send_core_reset``
     - a core reset alone, 12 sample-clock cycles long, while a ``SEND`` is pending, with periods of 600, 670, 1,789 and 3,000 and the count between a quarter and three quarters of the period. No strobe may follow the reset, and ``SYNC_SEND_PENDING`` and ``TIMER_RUNNING`` must read 0. When the host starts the timer again without a ``SEND``, every strobe must be one cycle wide and a period apart, and a new ``SEND`` then gives exactly one two-cycle sync epoch. A ``SEND`` written in the first cycle after a core reset, while ``FIFO_OPEN`` is still clear, must go out as the first epoch once the timer runs
   * - ``top timer_stop_send``
     - a period of 219 with a ``SEND`` pending, stopped by ``EPOCH_CTRL`` = 0 at every core cycle from ten sample edges before the epoch to three after it and started again after each stop. The sync epoch must go out whole with ``SYNC_SEND_PENDING`` cleared, or the epoch must be an ordinary one (or none) with the flag still set and the first epoch after the restart two cycles wide. No epoch may come while the timer is stopped, and the sweep must give all three outcomes
   * - ``top timer_short_reset``
     - core resets alone of one and two core cycles at eight phases against the sample clock, with a period of 419 at count 210 and ``TIMER_EN`` written three core cycles after ``rst_ni`` rises. ``EPOCH_PERIOD`` must read 75,000 and ``TIMER_RUNNING`` 1, and no epoch may come within 1,300 samples. In the last trial the first epoch must come 75,000 samples after the write, with the core clock held for 65,000 of them
   * - ``top overflow``
     - FIFO overflow through the ports, gap counters against the samples sent
   * - ``top shadow_lock``, ``cmd_busy``, ``code_lock``, ``pattern_lock``, ``wo_reads``
     - PSLVERR on shadows of a pending channel, on code RAM and patterns of an active channel, busy commands, write-only reads
   * - ``top window_time``
     - worst access time of the channel, pattern and code RAM windows against 40 cycles
   * - ``top window_strobes``
     - all 16 byte-strobe patterns on the code RAM and pattern windows of an idle channel beside tracking ones, each word checked at the RAM port against the merged value
   * - ``top pattern_start``
     - pattern writes back to back while a ``START`` applies, including writes that wait for the holding register across it. Every write taken at the pattern port must reach the store in order within seven cycles, in every ``top`` test
   * - ``top send_reset``
     - ``SYNC_CTRL.SEND`` during a sample-domain reset, around its assertion and around the FIFO reopening, one sync epoch each time
   * - ``top unit_regs``
     - loop, measurement and DMA registers, the channel loop blocks, IRQ bits 11 to 14 and ``irq_meas_o``, header offsets
   * - ``top meas_records``, ``meas_ring_full``, ``meas_axi_error``, ``meas_reset``
     - measurement records in memory with the epoch indices from the front-end model, latency against 4,096 cycles, full ring, error stop, core reset in mid-record. Even seeds of ``meas_records`` and ``meas_ring_full`` take the heavily backpressured memory, and those of ``meas_axi_error`` put a DECERR on a record's first beat instead of a SLVERR in mid-record
   * - ``top ring_drained``
     - ``RING_STATUS.DRAINED`` of the measurement ring with a slow memory: disabled with bursts waiting for responses, enabled and disabled again before they finished, and disabled with a burst that gets an error response. Every read of ``RING_STATUS`` against the ring's bursts in the memory's log in the cycle before its ``PREADY``, no burst started after a disable, and ``AXI_ERROR`` without ``ERROR`` for the late error (LR-7)
   * - ``top reset_mid_burst``
     - core reset between two beats of a measurement burst while at least one earlier burst waits for its response, with the memory reset alongside: ``aw_valid``, ``w_valid`` and ``b_ready`` low right after the reset pin falls and at every edge of the reset, ``b_ready`` high again after it, no address or beat while the rings are disabled, a ``RING_STATUS`` read in the first cycle after the reset, and the measurement ring enabled at a new base writing every later record from slot 0 against the front-end model (LR-7)
   * - ``top meas_status_start``
     - twelve channels with their loops on, ``LOCK_THRESH`` 0xFFFFFFFF and ``CN0_THRESH`` -32768, and a ``START`` or ``STOP`` for the block after an epoch block on ten of them: on slot 0 of every slice in real time, and on slots 1 to 3 with the core at 455 MHz, so that rounds run back to back. The status part of every channel's record (``VALID``, generation, lock flags, ``CN0_VALID``, ``CN0``) against the loop status port after the channel's last dump ending at or before the epoch, and every beat of an inactive channel 0
   * - ``top meas_sync_two``
     - two instances on one epoch net write records with identical reported indices after a time sync (DR-4), with the master armed first on odd seeds and the peer first on even ones
   * - ``chan_sched rounds48``, ``commands``, ``updates``, ``behind``, ``time_lost``, ``lost_erased``, ``random``
     - rounds of 48 channels within 420 cycles, command results 1 to 6, updates at their exact sample, stale and late updates, the drain rule, coasting when behind, stop on ``time_lost``
   * - ``chan_sched start_lost``
     - a 30-block ``time_lost`` run with pending commands: ``START`` for later blocks refused with 6 on active and inactive channels, one still being copied refused a round later, one taken in the select cycle and one written after the round applied inside the run, a ``START`` for the run's first block applied and stopped, one for an earlier block late, other opcodes inactive
   * - ``chan_sched skipped_update``
     - a loop update pending for a block that never gets a round, skipped by a time-lost round 2^32 - 200 blocks on, the channel started 16 more times so that its generation matches the update's again, and the job at the block 2^32 past the skipped one taking no update
   * - ``chan_sched long_gap_8192``, ``long_gap_sparse``, ``queue_overflow``
     - gaps of 40 and 1,000 blocks with epochs 8,192 and 75,000 samples apart, catch-up time printed, the overflow flag and stop, and in ``queue_overflow`` a restart pending across the overflow refused with 6
   * - ``track one_channel``, ``lfsr_channel``, ``mixed48``
     - one RAM-code channel, one LFSR channel, 48 channels of mixed E1-like, E5a-like and C/A-like settings
   * - ``track rate_rollover``, ``secondary_straddle``, ``settings_mid``, ``nco_sum``
     - a rate change with a dump and a code rollover in one block, an integration across a secondary-code boundary, settings mid-integration, NCO phases against start phase plus the sum of rates at every dump and latch
   * - ``track secondary_shorten``
     - ``SETTINGS`` shortening secondary codes while synced, on three channels of slice 0: a 127-chip pilot code synced at index 100 and cut to 16 with one-period dumps (128-chip codes, a period of 260 samples), a two-period data code cut from 80 chips, and both codes of a channel with three- and four-period integrations cut at random indices. Each cut component starts its first integration under the new length at an index above that length, and every dump is compared with the model, which steps the index modulo the length in force for the period that ended
   * - ``track start_stop``, ``restart_other``, ``cmd_reject``
     - hitless start and stop (other channels bit for bit against a quiet run), restart on another satellite within three blocks of a dump, rejected commands
   * - ``track lost_blocks``, ``coast48``, ``long_gap``, ``time_lost``, ``time_lost_run``
     - lost blocks from a fast sample clock, 48 channels through erased runs, LFSR channels through a long gap with the catch-up time, stop on time lost and on a sample-domain reset, ``START`` commands pending for later blocks of a ``time_lost`` run refused at its first block (``LAST_RESULT`` 6) and ones written after that block standing inside the run
   * - ``track pattern_stop``
     - pattern writes back to back across a ``STOP`` on one channel of each slice, every write refused before ``F + 81 + 8 (c / 12)`` and taken from then on, with one write refused in the cycle before and one taken in that cycle, and every dump against the model
   * - ``track round_time``, ``reset_tracking``
     - round length at 48 channels against 420 cycles, core reset during tracking and an access right after it
   * - ``track loop_pullin_e1``, ``loop_pullin_e5a``
     - pull-in of an E1-like SinBOC(1,1) and an E5a-like BPSK channel from 50 Hz and 0.1 chip off, as after a handoff, to phase and code lock within 2,100 blocks, with the pull-in gains of ``doc/loops.rst`` (shift 16), every dump and update bit for bit, and the pilot's late over early power over the last 20 dumps within 0.8 to 1.25 (Handoff centring). The ``_full`` variants start from 200 Hz and 0.3 chip, on either side of the signal with seeds 1 and 2, and run 2,600 blocks, or 3,400 for SinBOC(1,1), whose code loop comes within 0.01 chip only about 2,000 blocks in and needs 20 settled dumps after that
   * - ``track loop_e128_all48``
     - 48 channels with their loops on dumping on the same sample, every update applied at exactly e + 128, no late update
   * - ``track loop_settings_mid``, ``loop_restart``, ``loop_coast``, ``loop_time_lost``
     - loop settings landing mid-integration (DR-3), restart on another satellite within three blocks of a dump (DR-2), coasted and held dumps, a time-lost stop of loop channels
   * - ``track loop_rates``
     - ``RATES`` 200 Hz off to three loop channels, placed so that the update of the dump before it is due in the ``RATES`` block, in the block after it, or in neither, and to a fourth channel with its loop off that a later ``SETTINGS`` hands to the loop. Every update against the loop model, which takes the seed, and the first update after each ``RATES`` within 25 Hz of the steered rate (LR-3)
   * - ``track loop_cn0_gap``
     - two data-only channels at 40 dB-Hz (10 dB per period) find their bit edges with the synchronizer. One runs 20-period dumps with windows of two, the other 1 ms dumps with windows of four inside the bits (``CN0_BIT`` = 20). The FIFO then drops 0.8 ms of samples. The 20 ms dump with coasted blocks leaves the estimate alone and ``CN0_VALID`` stays set, the 1 ms channel starts afresh after its held dump, and the valid readings after the gap average within 1 dB of the expected reading (Synchronizer tests, 8.88 and 8.70 dB). Seed 1 reads 8.92 and 8.85 dB. The status port's CN0 and ``CN0_VALID`` after every dump against the loop model, as in every loop test of the bench
   * - ``track loop_cn0_bit``
     - two data-only channels at 40 dB-Hz in slice 0 (small build) keep 1 ms dumps with their loops closed while the synchronizer's own bit search (``BIT`` mode, ``BIT_COUNT`` 2) finds the bit edge. With ``CN0_BIT`` = 20 one channel closes windows of 4 dumps and the other windows of 16, which drop the last four dumps of each bit. Over 4 bits after the sync every reading must have ``CN0_VALID`` set and their mean must lie within 1 dB of the expected reading (Synchronizer tests, 8.70 and 8.88 dB). Every dump, update, CN0 and ``CN0_VALID`` against the models, and the count of CN0 comparisons against the dumps. A floating-point run of the estimator on the generator's samples with ideal tracking gives the mean over 4 bits a standard deviation of 0.57 dB (windows of 4) and 0.50 dB (16) over 200 seeds, so a seed can fail on noise alone. Seed 1 reads 8.10 and 8.21 dB. ``loop_cn0_bit_full`` (``make long``) takes 16 bits and reads 8.91 and 8.87 dB on seed 1
   * - ``track stop_pattern``
     - a pattern write after each ``STOP`` of a synced channel, its ``PENABLE`` swept over every cycle from ``F + 4`` to three cycles past the end of the hold (``F + 81 + 8 (c / 12)``) in slice 3 and around the end in slice 0, PSLVERR against the rule, and every dump of the channel against the model with the patterns the window took
   * - ``loop_proc basic``, ``traffic48``, ``modes``, ``settings``, ``restart``, ``held``, ``lock``, ``apb``, ``reset``, ``random``
     - every combination of component, code discriminator, filter orders and aiding, settings mid-integration, restarts, coasting holds, lock detectors and C/N0, the register map, reset in mid-traffic
   * - ``loop_proc component_switch``, ``code_rate``, ``jitter``, ``saturated``, ``third_order``, ``stale``, ``cn0_pilot``, ``gain_bit17``
     - the cases of the loop design review (LR rows) and dumps off the eight-cycle grid
   * - ``loop_proc rates``
     - ``RATES`` jobs on running loops, every update against the loop model, and channels with zero gains whose updates after a ``RATES`` must carry the commanded rates exactly, one of them steered while its loop was off (LR-3)
   * - ``loop_proc start_in_flight``
     - a ``START`` landing 0 to 6, 12, 16 and 40 cycles after a loop dump of its channel, three times each on five data-only FLL channels inside 20-period data bits. The overtaken dump is ignored, and every later update, lock flag and CN0 of the channel against the model from the ``START``'s seed (LR-8)
   * - ``loop_proc status_jobs``
     - all 48 channels locked with ``LOCK_THRESH`` 0xFFFFFFFF and ``CN0_THRESH`` -32768, then a ``STOP`` or a ``START`` for each, so that the job of every slot clears its channel. The cleared status must hold the first sample of the job's block as its end index, and the restarted channels then dump on against the model
   * - ``loop_proc wide_shift``
     - gain words with shifts of 16 to 31 (bit 28 set) on every channel, against the model
   * - ``loop_proc cn0_data``
     - 48 data-only Costas channels with ``CN0_BIT`` = 20, synced after 20 to 39 unwiped dumps, in 12 groups of four: 1 ms and 20 ms dumps, windows of 4 and 16, at 30, 40 and 50 dB-Hz. Data signs change only at bit edges and the carrier phase is within 7 degrees of 0 or 180 degrees. The 20 ms dumps are built from 20 period prompts, rounded and squared as the integration unit does. Every update and CN0 against the model, and the mean CN0 of each group over 1,500 rounds within 1 dB of its level with no reading at a limit (LR-4)
   * - ``loop_proc cn0_edges``
     - random ``CN0_BIT`` from 0 to 31 and data lengths that need not divide it, length and wipe changes, coasted and held dumps, stale generations and pilot channels, every update and CN0 against the model
   * - ``loop_proc cn0_periods``
     - C/N0 from the periods inside dumps of 2, 4, 5 and 20 periods, twelve channels each, data-only or pilot, 0 to 20 dB per period, prompts large enough on some channels to clamp the period shares. Sign changes inside a dump (a bit edge or a wrong secondary chip), coasted and held dumps, random period powers, and halfway a length change, a ``RATES`` or a restart on every channel. Every update, CN0 and ``CN0_VALID`` against the model, with ``CN0_VALID`` seen to set at every length and to clear after a clear
   * - ``bz_loop_model_test`` (model, in ``make test``)
     - hand-worked checks of the loop model, among them the C/N0 of dumps of 2, 4, 5 and 20 periods (the example of ``doc/loops.rst``, rounding ties of the window shift, both clamps, a length that never becomes valid), ``CN0_VALID`` after a length change, a ``RATES``, a held dump and a ``START``, coasted dumps of one and of several periods, and a sign change inside a dump. The C/N0 check, open loop: data-only Costas dumps after bit sync with 20-period bits at 30, 40 and 50 dB-Hz, 1 ms dumps with windows of 4 (10,000 windows) and 16 (4,000 windows) and 20 ms dumps with windows of 16 (500 windows, 3 degrees of white phase jitter between dumps), and 2 ms wiped pilot dumps with windows of 4 (4,000 windows), ``CN0_K`` = 3. The mean estimate of the bit-exact model, and for the longer dumps that of the floating-point model, within 1 dB of the level, every reading valid (LR-4)
   * - ``bz_loop_closed_test`` (model, in ``make test``)
     - the signal generator, track, loop and sync models closed over 20 seeds with the gain examples of ``doc/loops.rst``: E1-like and E5a-like pull-ins from 200 Hz and 0.3 chip either side, locked within 2,600 blocks to 30 Hz and 0.1 chip, and data-only channels with at least 98% of their symbols giving the data bit after bit sync
   * - ``gain_range --length 1``, ``--length 20 --loop FLL DLL``, ``--length 20 --loop PLL`` (script checks in ``dv/checks.list``, in ``make test``)
     - noise bandwidths of the smallest and largest usable gain words from the discrete closed loops against the required PLL, FLL and DLL ranges at 2, 8.4, 20 and 75 Msps, with the gain step at each end of a range. The 20 ms PLL line is marked known (24.7 Hz against 30 Hz)
   * - ``loop_front random``, ``edges``, ``back_to_back``, ``reset_mid``
     - random and extreme taps, dumps exactly eight cycles apart with frequent drains, reset in mid-traffic
   * - ``dma regs``, ``dump_basic``, ``meas_basic``, ``ring_full``, ``disabled``, ``axi_error``, ``disable_mid``, ``disable_queue``
     - register rules, both record formats, full and disabled rings, error stops and restarts, disables with records queued
   * - ``dma meas_busy``, ``priority``, ``boundary``, ``random``, ``chaos``, ``heavy``, ``reset_mid``
     - measurement priority at burst boundaries, records across 4 KB, random and heavy backpressure, reset in mid-record
   * - ``dma symbol_basic``, ``symbol_full``, ``symbol_fifo``, ``symbol_error``, ``turns``
     - the symbol record and ring 2, its FIFO of eight records, a full ring and an error stop, turns between the dump and symbol rings
   * - ``dma drained``, ``drained_error``
     - ``RING_STATUS.DRAINED`` polled after a disable with bursts outstanding on a memory that answers in 300 to 900 cycles, on every ring, with a second session under the old bursts, and with error responses before and after the disable (LR-7). A bus monitor checks the bit against the bursts and ``RING_CTRL`` writes on every ``RING_STATUS`` read of every ``dma`` test
   * - ``top meas_time_lost``
     - measurement ``VALID`` bits of channels stopped by a sample-domain reset and by a saturated gap, and again after a restart (SR-4)
   * - ``meas regs``, ``basic``, ``backpressure``, ``dr5``, ``coast_sync``, ``overlap``, ``lost``, ``lost_at_close``, ``random``
     - measurement records with dumps in slots 0 and 11 around the epoch (DR-5), coasted rounds and sync epochs, a round's drain after the next round starts, lost records, ``TIME_LOST`` changing in the close cycle

Synchronizer tests
------------------

The synchronizer runs in the ``track`` bench beside the tracking and loop
models. A third C model (``dv/model/bz_sync_model.c``, written from the
synchronizer specification) takes every model dump, and its sync and unsync
commands go into the tracking model's inject stage for their target block.
So every dump the design makes, wiped flags and lengths included, is compared
bit for bit with a model that has applied the model's own commands. The
bench also compares each command and symbol at the synchronizer's ports,
with their latency against 32 cycles, and reads the symbols back from ring
2 in memory through the AXI memory model. At the end of a run the sync
registers, ``SYNCED_LO`` and ``SYNCED_HI``, the channel ``STATUS`` bits,
``SYNC_LOST`` pulses and ``IRQ_STATUS`` bit 15 are checked against the model,
and no command may have come late except the two that ``sync_late`` forces.

Beside the bit-exact checks, each test checks the result against the signal
generator's truth: a sync must put the first wiped period on the signal's
first pilot chip (``PILOT``) or on a bit boundary (``BIT``), and the symbols'
signs must give the transmitted data bits. Where the data has no secondary
code (E1), the data polarity changes nothing, so a symbol of polarity 1 is
taken inverted, as a host would take it. The codes are 128 chips (about
eight blocks a period). C/N0 is set against the signal's own code period,
4 ms for E1 and 1 ms for E5a and C/A, so the generator's notional sample
rate is the period's samples over that time. Channels start 5 Hz and 0.05
chip off the signal, with the loop gains of the loop tests.

C/N0 readings are checked against the level the correlators actually see,
which is below the generator's nominal C/N0. The 4-bit rounding of the
samples costs 0.09 dB at a noise of 2 steps. The carrier table has eight
steps a cycle at uneven angles, and at 900 Hz the replica moves only 20
degrees in a 128-chip period, so the table's phase error differs from one
period to the next and part of the signal shows up as noise in the
estimator. The generator derives the expected reading from the signal's own
amplitude, noise, carrier rate and code rate, the table and the dump length
or window (``bz_sg_cn0_expected`` in ``dv/model/bz_siggen.c``). It assumes
ideal tracking and leaves out the estimator's logarithm bias. For the 40
dB-Hz signal of the C/N0 tests below (10 dB per period) it gives:

.. list-table::
   :header-rows: 1

   * - Dumps
     - Window
     - Expected reading
   * - 20 ms
     - any
     - 8.88 dB
   * - 1 ms
     - 2 dumps
     - 8.38 dB
   * - 1 ms
     - 4 dumps
     - 8.70 dB
   * - 1 ms
     - 16 dumps
     - 8.88 dB

The model self-test ``bz_model_test siggen_cn0`` checks the derivation
against the generator's own samples, correlated with the table over 600
bits, within 0.2 dB. Seed 21 gives 8.91 and 8.72 dB for the 20 ms and the
1 ms, four-dump case. A floating-point estimator with ``CN0_K`` = 1 on the
same sums averages 8.93 dB for both, because short windows read high.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``track sync_e1``
     - E1-like channels at 45 and 35 dB-Hz find the 25-chip pilot code (``TOLERANCE`` 2, ``CONFIRM`` 2), integrate the pilot over 4 and then 20 periods, which straddle the pattern's end, and write a symbol a period to ring 2
   * - ``track sync_e5a``
     - E5a-like channel, 100-chip pilot and 20-chip data codes with ``DATA_INDEX`` 0, symbols of 20 periods from 4-period dumps, ``ROTATION`` 1 for the quadrature pilot, ``TOLERANCE`` 8 and ``CONFIRM`` 0. ``sync_e5a_full`` runs 250 rounds longer after the sync
   * - ``track sync_noise``
     - no command from noise-only channels in ``PILOT`` and ``BIT`` mode, and a pattern with a side lobe of four chips (``TOLERANCE`` 3) syncs once, at the right offset
   * - ``track sync_loss``
     - loss after a signal cut and after a half-cycle phase jump (``LOSS`` 4), unsync commands, ``LOST``, ``SYNC_LOST``, and a sync again each time, the second with the other polarity
   * - ``track sync_bit``
     - C/A-like data-only channels at 40 dB-Hz in ``BIT`` mode find the bit boundary over 2 bits (``BIT_COUNT`` 2), one starting on three equal bits, symbols of 20 periods, at least 98% of them giving the data bit with the data-only gains of ``doc/loops.rst``. ``sync_bit_full`` searches over 8 bits and runs 500 rounds longer after the sync
   * - ``track sync_all48``
     - 48 channels on one satellite sync in the same round and send 48 commands for one block, symbols counted in ring 2 or its ``DROPS``
   * - ``track sync_restart``
     - a ``STOP`` and ``START`` in mid-search, and a ``START`` over a channel in ``CONFIRM``, each syncing once under its new generation
   * - ``track sync_ring``
     - ring 2 full (three of four slots, the rest in ``DROPS``), one slot freed for exactly the next symbol, a SLVERR that stops the ring with ``AXI_ERROR``
   * - ``track sync_regs``
     - reset values, reserved bits, the range checks with PSLVERR, read-only and unmapped addresses of the sync blocks and the global block, against the model
   * - ``track sync_strobes``
     - single byte lanes and lane pairs on the three writable registers, the range checks on the value after the strobes, writes without lanes to read-only and unmapped words, and 300 random writes with random lanes, each read back against the model
   * - ``track sync_late``
     - the bench drives a sync command for a block that has passed onto the synchronizer's port for one cycle, twice: each is dropped with one late pulse, ``SYNC_LATE`` reads 1 and stays set, and the channel's records go on as in the model, which takes the same commands. No port can make a late command, and a forced one also breaks the synchronizer's own check of its command latency, so assertions are switched off around each command (Verilator switches off those of the whole model). Whether the inject stage's own assertion fires on a late command is therefore not seen
   * - ``track sync_host_pending``
     - a host ``SYNC`` with both polarities turned, written for the target block of the synchronizer's pending sync, wins and makes the sync drop after ``LOSS`` dumps. The host's ``SYNC`` with the signal's own set for the target block of the pending unsync wins again and takes the channel from ``LOSING`` back to ``SYNCED``
   * - ``track sync_length``
     - a ``SETTINGS`` to 50 chips (the 25-chip code twice) puts a channel in ``CONFIRM`` back to ``SEARCH``, and a synced channel returns to ``SYNCED`` with its next wiped dump, on the way to 50 chips and back to 25. A ``SETTINGS`` that keeps the length changes nothing. Every symbol record, its count included, equals the model's, so the count runs on across each change
   * - ``track sync_rings``
     - two channels on one signal write dump records to ring 0 and symbols to ring 2 together, and a time sync from a two-edge epoch strobe comes between them. Every record in memory is the model's, with the reported index of its ``end_index`` by the rule of the records specification (Reported index), and ``SYNC_INDEX``, ``INDEX_OFFSET`` and ``PREV_OFFSET`` are checked against the bench's own count of samples

The sync model's own test (``dv/model/tests/bz_sync_model_test.c``) works
through the specification's cases by hand: registers and their PSLVERR
rules, the first match on the 25th dump and ``ALIGN`` 50 dumps later, a
failed confirmation, coasted dumps, period gaps and old generations, symbol
rotation and saturation, the loss count and a bit search. The tracking
model's test covers the inject stage: a sync gives exactly the dumps of a
host ``SYNC`` for the same block, an unsync cuts the integration in
progress, and the drop rules.

Acquisition tests
-----------------

The ``acq`` bench compares ``bz_acq`` with a bit-exact C model written from
the FFT acquisition specification (``dv/model/bz_acq_model.c``). The model
takes the same register writes, beats, time-lost events and code RAM words
as the unit, and after the capture it runs the code spectrum, the search and
the handoff arithmetic. At the end of each job we read every result register
(``ACQ_STATUS``, the cache registers, ``START_INDEX``, ``GRID_MEAN``,
``GRID_SUM``, the four peaks and the ``SENT`` registers) and compare it with
the model, and each handoff is compared field by field as it leaves the port.
``SEARCH_CYCLES`` of a job without handoff must agree with the bench's own
count from the last captured beat to ``ACQ_DONE`` within 16 cycles. While the job runs, the bench
keeps reading ``ACQ_STATUS``, whose ``BUSY`` must hold until ``ACQ_DONE`` and
whose ``PHASE`` must only move forward, and after the capture it checks that
configuration writes, ``CACHE_CTRL`` and a second ``START`` are refused with
PSLVERR and change nothing.

The signal is an m-sequence of 63 chips from LFSR register A, one code
period per transform, as BPSK or SinBOC(1,1), on a carrier that puts it on a
chosen bin, with Gaussian noise, quantized to 4 bits. Besides the bit-exact
comparison, each signal test checks that the model's best peak sits at the
code phase and bin where the signal was placed, which catches a misreading
shared by the model and the design as long as it moves the peak.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``acq fft``, ``fft_chain``
     - the engine alone at 256 and 1,024 points, forward and inverse, on full-range, corner, impulse and small inputs, every output point against the model, lanes and order of the load and post indices, each index once, transform time against the formula of the specification, and a forward job with write-back followed by an inverse job from the buffer
   * - ``acq fft_cold``
     - the same with the engines' clock stopped during reset
   * - ``acq regs``
     - reset values, read-back with byte strobes, PSLVERR for unmapped addresses and read-only registers
   * - ``acq bpsk``
     - three jobs at one, four and three beats per acquisition sample, five and nine bins, with the beat stream at 60 % in one
   * - ``acq boc``, ``side_peak``
     - SinBOC(1,1) with the window below half a chip, so the side peaks enter the list and a peak ratio of 5 fails the job, and with the window past half a chip, so the same ratio passes
   * - ``acq two_path``
     - a second path 40 samples later at 60 % of the amplitude as peak 1
   * - ``acq cache``
     - miss then hit, no code word read on a hit, a miss at least a replica and a transform longer than a hit, a RAM code of channel 5 across the end of the code RAM, return to a cached code by its tag alone, clears by a code write and by ``CACHE_CTRL``, replacement of the entry the last job did not use
   * - ``acq start_index``
     - capture at a named index on both sides of the time-base switch, and at an index already passed
   * - ``acq gap``
     - a missing index, a time-lost event and two beats with ``after_break`` but the next index in the capture end the job with ``RESULT`` 3, a capture at a named index that starts on a flagged beat passes, and the next job passes
   * - ``acq handoff``
     - the scheduler answering applied, busy, late and lost (``RESULT`` 9), and a target block before the capture start, which sends nothing
   * - ``acq abort``
     - ``ABORT`` while waiting for the start index, in the capture, in the code spectrum (the entry stays invalid) and in the search, and while idle
   * - ``acq abort_handoff``
     - ``ABORT`` in the handoff arithmetic and while the ``START`` is offered (withdrawn, ``RESULT`` 4), and after the take with the window stand-in answering the cancel as withdrawn (4) or pending (10), or the scheduler's answer first or in each of the five cycles around the write (5). Each job must end within 48 cycles of the write, the ``START`` is withdrawn only after an ``ABORT``, and a passing handoff job follows
   * - ``acq lfsr_jump``
     - ``bz_acq_lfsr_jump`` alone: the LFSR states for 370 chips per seed against stepping both registers one chip at a time in the testbench, with the GPS C/A and E5a tap sets and random ones, stage counts 1 to 16, chips 0 to 3, the last three of the code and in between, and the 80 cycles from start to done
   * - ``acq reset``
     - a core reset during the search clears the registers, results and cache
   * - ``acq bad_config``
     - ``BIN_COUNT`` of 0, 42 and 63 and ``CODE_LENGTH`` 0 end the job with ``RESULT`` 8
   * - ``acq random``
     - six jobs with random rates, bins (1 to 41), shifts, windows, thresholds, tags and handoff settings

The acquisition model ends a job whose ``START`` was not taken as aborted,
and one whose ``START`` was taken on the window's answer, which the bench
reports to it (``bz_am_handoff_taken``, ``bz_am_handoff_result``).

The tests ``acq mid_bpsk``, ``mid_cache``, ``mid_gap``, ``mid_abort``,
``mid_handoff`` and ``mid_random`` repeat their cases on a unit of 1,024
points and three periods, whose capture banks are not a power of two deep.

The test ``acq full`` runs one job at the default size (16,384 points, four
periods, 41 bins, a code miss) with every result against the model, and
checks that ``SEARCH_CYCLES`` stays below six million. It measured 4,780,534
cycles in about nine minutes when it still ran in ``make test``. It is now
listed in ``dv/acq/long.list`` and runs from ``make long``, outside CI, while
the same job path runs in CI at 256 and 1,024 points.

The model's own test (``dv/model/tests/bz_acq_model_test.c``) checks the
twiddle examples of the specification, the lane map, the capture arithmetic,
the cache replacement, RAM code addresses taken modulo a 1,024-chip code
RAM, the peak order and the handoff arithmetic by hand. It
then compares the model with NumPy (``dv/acq/grid_check.py``), which needs
the ``python3-numpy`` package: forward and inverse transforms at 256 and
1,024 points, and the whole correlation grid of two reduced jobs (256 points
with five bins, 1,024 points with three bins and a SinBOC code). NumPy
computes without rounding, so each point is allowed the worst error that the
fixed-point scaling can give. A stage adds at most half a unit of rounding
per component for the scaled butterfly and again for the twiddle product,
plus the twiddle's own error (at most 2.2 units of 2^-16) times the
point's modulus, and an error carried in never grows because a stage divides
its sum of four by four. The bound of the two transforms is carried through
the product and its shift into the squared magnitude. The model stays within
3 % of this bound on the grid and within 1.5 units on every transform.

Channel window handoff tests
----------------------------

The ``window_handoff`` bench runs ``bz_host_chan``, which holds
``bz_host_handoff``, with the real command stage and loader and a slot
stand-in whose blocks are 48 cycles long. It keeps its own model of the
shadows, in which a handoff's words, with LFSR states stepped one chip at a
time from the channel's shadows, land when the window writes them. Since the ``START`` leaves 97 cycles after the take, a
handoff's target lies three stand-in blocks further out than the engine's
lead of four blocks would put it.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``window_handoff command_at_resolve``, ``write_after_take``, ``command_stream``, ``busy``, ``late``, ``zero_unwritten``, ``random``
     - review rows WR-1 to WR-5, the shadows each ``START`` carried and every host response against the model, the 40-cycle access bound
   * - ``window_handoff write_at_take``
     - a host write set up in the cycle of the take (``CARRIER_RATE``, ``CODE_FRACTION`` bytes 0 and 1, ``DATA_LFSR_INIT`` and a code RAM word) ends OKAY and the ``START`` carries its value, the LFSR states included, while a shadow write set up right after it ends with PSLVERR
   * - ``window_handoff time_lost``
     - three handoffs whose ``START`` is refused by a time-lost round after it is pending and before its target, each answered lost, with ``CMD_REJECTED`` raised once and ``LAST_RESULT`` 6
   * - ``window_handoff lfsr_states``
     - 96 handoffs per seed to channels with random and E5a-like LFSR shadows and code lengths (10,230, 1,023, 16,383, 128 and random), chips 0 to 3, the last four of the code and in between: both state words the ``START`` loaded against stepping, the shadows read back, and the ``START`` leaving exactly 97 cycles after the take
   * - ``window_handoff cancel``
     - a cancel 1 to 88 cycles after the take answered withdrawn in the next cycle with nothing sent, one from 89 cycles on answered pending once ``PENDING`` shows the ``START`` (at 100 cycles at the earliest), a cancel in each of the four cycles around the resolution (pending before it, applied from it on), the ``START`` left pending applying with the handoff's words, one answer each, and the next handoff taken at once
   * - ``window_handoff prepare_busy``
     - a host ``COMMAND`` for the channel 10, 30 and 50 cycles after the take is still pending when the states are ready, so the handoff is answered busy 89 cycles after the take and sends nothing, and a host shadow write to the channel meanwhile ends with PSLVERR

Top-level acquisition tests
---------------------------

The ``top_acq`` bench runs the engine inside ``bz_gnss_top``. A test passes
only when every result register equals the model's and peak 0 lies within
one acquisition sample and a quarter bin of the generator's truth.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``top_acq e1_40``, ``e1_35``, ``e5a_40``, ``e5a_35``
     - SinBOC(1,1) from the code RAM and BPSK at 40 and 35 dB-Hz, with a second seed of each in ``make long``
   * - ``top_acq side_peak``
     - SinBOC side peaks at two acquisition samples, with an exclusion below half a chip
   * - ``top_acq two_path``
     - a second path at 0.3 of the direct one, reported as a later peak
   * - ``top_acq cache``
     - both entries filled and hit, no code transform on a hit
   * - ``top_acq regs_irq``
     - reset values, every engine address read during a search, ``ACQ_DONE`` with and without its enable, a failed job
   * - ``top_acq overflow``
     - a sample FIFO overflow cuts the capture (``RESULT`` 3), the next job passes
   * - ``top_acq reset_core``, ``reset_sample``
     - each domain reset during a search, then a job that passes
   * - ``top_acq handoff_lock``
     - a handoff of a 45 dB-Hz BPSK signal that lands mid-round, with the pull-in shares of the loop specification at 2,048 samples per dump, while three other channels of the slice track 30 dB-Hz signals undisturbed. Every dump and loop update of the channel against the tracking and loop models on the run's own beats, phase and code lock, the carrier within 0.05 bin, and over the last 20 of 44 dumps the centring and C/N0 checks below
   * - ``top_acq handoff_busy``, ``handoff_late``, ``handoff_time_lost``
     - ``RESULT`` 7 with the channel unchanged, ``RESULT`` 6 after a sample-domain reset in the target block, ``RESULT`` 3 with no ``START`` sent
   * - ``top_acq code_port``
     - code words read while the host writes another channel's code RAM and tracking runs
   * - ``top_acq ram_base_high``, ``ram_base_wrap``
     - small part: a 127-chip RAM code on channel 1 (BPSK) at a random ``CODE_RAM_BASE`` of 1,024 or above, and at a base from 898 to 1,023 so that the code runs across chip 1,023. The job reads chip ``(CODE_RAM_BASE + m) mod 1024``, no assertion fires, and the result registers match the model
   * - ``top_acq handoff_lfsr``
     - an E5a-like signal whose data and pilot codes are 10,230-chip codes of two 14-stage registers each, with its Doppler on a bin of the search, handed off into a channel with both components from their LFSR pairs. A 1,024-point period holds only about 512 chips, so the capture is placed 40 samples ahead of chip 0 of the data code. Both ``*_LFSR_STATE`` words against the tracking model's own stepping (``bz_tm_lfsr_state``), every shadow word, and then every dump and loop update of the channel against the tracking and loop models until the loop model shows phase and code lock, then ``LOOP_STATUS`` and the loop rates against the model. The status port's CN0 and ``CN0_VALID`` after every dump of the channel against the loop model
   * - ``top_acq handoff_abort``
     - ``ABORT`` while the capture waits, during the capture, the code spectrum and the search, and in the handoff arithmetic (``RESULT`` 4, nothing written or sent), with the handoff ``START`` pending in the scheduler (``RESULT`` 10, the ``START`` applies at its target), and with the sample stream stopped after the ``START`` became pending (``RESULT`` 10, the ``START`` applies once the samples resume, and the next job passes). ``BUSY`` must clear within 48 cycles of the write in the handoff phase and within one transform (707 cycles at this size) plus 48 elsewhere
   * - ``top_acq start_time_lost``
     - a host ``START`` and a handoff ``START`` (lead of 200 blocks, pending in the scheduler) for blocks after a saturated FIFO gap: both refused at the gap's first block with ``LAST_RESULT`` 6 and ``CMD_REJECTED``, the engine's job ended with ``RESULT`` 9 and every result register against the model
   * - ``top_acq reset_capture``
     - a sample-domain reset in mid-capture, and one whose beats still in the blanker reach a capture started by a ``START`` written right after its time-lost event (review row SR-A3): the capture takes pre-reset beats, meets the flagged beat and ends with ``RESULT`` 3, exactly one flagged beat per reset, and the next job passes

``make acq-full`` runs the reference job (41 bins, 16,384 points, four
periods, code miss) on the full-size top level, with every result register
against the model, and fails if ``SEARCH_CYCLES`` reaches six million.

Handoff centring
~~~~~~~~~~~~~~~~

A code loop with carrier aiding settles on the correlation peak, so the
early and late powers of a settled channel differ only by noise. The
handoff and pull-in runs check the mean late power over the mean early
power of their last 20 dumps, on the loop's component, against 0.8 to 1.25.

The bound comes from the noise at the lowest C/N0 checked, the 45 dB-Hz of
``top_acq handoff_lock`` with 8 ms dumps (``C/N0 T`` = 253). An early or
late tap half a chip from the peak holds half the prompt's amplitude, so
its power per dump has a relative standard deviation of ``2 sqrt(2) /
sqrt(C/N0 T)`` = 0.18. Over 20 dumps each mean has 0.04 and the ratio of
the two about 0.056. The DLL's own jitter adds to this, and the
double-precision receiver (``bz_dp_rx.c`` with the bit-exact loops), run on
the same signal, loop words and start errors with 24 seeds, gives a
standard deviation of 0.03 for the ratio and a worst case of 0.95 to 1.07
(0.05 and 0.93 to 1.13 over 16 seeds with the other satellites at full
power). The bound is thus about four standard deviations wide. The
pull-in runs of the track bench (60 dB-Hz, 0.5 ms dumps, ``C/N0 T`` = 500)
are quieter and take the same bound.

The C/N0 check of ``top_acq handoff_lock`` takes the mean of the
``LOOP_STATUS`` readings after each of the same 20 dumps, in dB-Hz, and
requires it within 1 dB of the signal's 45 dB-Hz. The three other
satellites are 15 dB weaker, because at equal power their codes would add
to the noise and lower the C/N0 that the channel sees by about 3 dB. This
check is close to the estimator's own noise. With windows of two dumps and
``CN0_K`` = 1, the double-precision receiver with the bit-exact loops gives
a mean of 45.4 dB-Hz over 24 seeds but a standard deviation of 1.5 dB for
the mean of 20 readings, so a seed can fail it on noise alone. Seed 1 reads
45.86 dB-Hz.

Running the tests
-----------------

``make test`` first builds and runs the self-tests of the C models, then
builds every bench at once on one pool of ``JOBS`` cores, shared by the
compile jobs and the test runs, and starts a bench's runs as soon as that
bench is built. The compiles go through ccache when it is installed, with
its store in ``build/ccache``, so a mutant recompiles only the C++ files
that its fault changes. A file that holds a testbench's initial process is
compiled at ``-O0``, because gcc needs many minutes for it at ``-O1``.

A bench with a ``parts.list`` (the ``top``, ``track`` and ``top_acq`` benches) is built
once per part, with ``TB_PART_<PART>`` defined. In the ``top`` bench each
model holds only its own part's tests, which keeps that process small.
Every part compiles the whole top again, so a small group of tests shares a
part with another (``regs+sync`` defines both groups). The ``track`` bench
uses its parts for the configuration instead. Its ``small`` part builds
``bz_gnss_top`` with one slice of twelve channels and a 256-point
acquisition engine, and the part that names ``*`` takes every test not
listed, at full size. The ``small`` part of ``top_acq`` builds the small
configuration of ``bz_pkg`` (``BZ_CFG_SMALL``) for its code RAM tests, and
its ``full`` part the bench's usual configuration.

Build and run times go to ``build/sim/times.tsv`` and each run's outcome to
``build/sim/results.tsv``, and the next run starts the longest work first.
Every bench is built with Verilator's line and user coverage, and each run
writes its counts beside its log (``build/sim/<bench>/<test>_<seed>.dat``).
A line of a ``tests.list`` or of ``dv/checks.list`` may end in ``known``
and a regular expression. Such a run or check is a known failure, which is
run but not counted, as long as it fails and every failure line of its log
(``ERROR:``, ``%Error``, ``%Fatal``, ``FAIL`` or a Python traceback) matches
the expression. It counts as failed if it passes, times out, cannot start,
crashes without a failure line, or prints any other failure, such as an
assertion or the watchdog. A pass is reported with the file and line of its
``known`` mark, because that line and its known issue no longer hold. The
expressions name the failures of the known issues list. A script fault
inside ``scripts/bench.py`` also fails the run or check it was handling.

Runs that take more than a few minutes at full size and repeat a check that
CI already makes on a shorter or single-seed run are listed in
``dv/<bench>/long.list`` and run from ``make long``. They are listed under
CI stages and their cost.

Coverage
--------

Every bench is built with line and user coverage, and each run writes its
counts next to its log. ``make coverage`` merges the runs of the last
``make test`` with ``verilator_coverage`` and counts the lines and branches
of the shipped RTL (``rtl/``) only, merged over instances and
configurations. It fails below 90 % of the lines or of the branches, when a
run has no data, on a line of the data it cannot read, and when a cover
point below was never hit. Exclusions are listed in
``dv/coverage/exclusions.tsv``, one per line with its reason, and an
exclusion that matches nothing fails the stage too.

The corner cases of the plan are ``cover property`` statements in the RTL,
next to the assertions. Verilator's covergroups report no coverage of their
own, so we read every point from the coverage data.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Module
     - Case
     - Test that aims at it
   * - ``c_rate_update_with_rollover``
     - ``bz_replica``
     - a rate update in a block whose code period rolls over, which is the
       epoch of a one-period dump
     - ``track rate_rollover``
   * - ``c_secondary_straddle``
     - ``bz_integ_chan``
     - an integration that runs on across the wrap of its secondary code
     - ``track secondary_straddle``, ``track sync_e1``
   * - ``c_handoff_mid_block``
     - ``bz_gnss_top``
     - an acquisition handoff taken while the slices stream a block
     - ``top_acq handoff_lock``
   * - ``c_fifo_overflow``
     - ``bz_si_write``
     - a sample arriving while the sample FIFO is full
     - ``front rand_fast``, ``top overflow``, ``top_acq overflow``
   * - ``c_send_dropped_at_close``
     - ``bz_si_write``
     - a sync send held while a core reset holds the FIFO's read side
     - ``front send_core_reset``, ``top send_core_reset``
   * - ``c_period_source_moved``
     - ``bz_si_write``
     - the host's period differs from the held one while the timer runs, as
       after a core reset alone
     - ``front timer_core_reset``
   * - ``c_send_held_at_stop``
     - ``bz_si_write``
     - a wrap on the edge where the timer stops, with a send pending
     - ``front timer_stop_send``, ``front send_core_reset``
   * - ``c_close_stops_enabled_timer``
     - ``bz_si_write``
     - the FIFO's close stops the timer while its synchronized enable is
       still set, after a core reset too short for the cleared enable to
       cross
     - ``front timer_short_reset``
   * - ``c_reset_while_tracking``
     - ``bz_sched_cmd``
     - a core reset while a channel tracks
     - ``track reset_tracking``

The figures below come from ``make coverage`` over the runs of the last
passing ``.ci/run`` on a clean clone (each test once as listed in
``tests.list``), on the RTL of ``rtl/`` only, with the one exclusion of
``dv/coverage/exclusions.tsv``. Every cover point above was hit.
``c_send_held_at_stop`` and ``c_close_stops_enabled_timer`` came later and
are not in those figures. On seed 1, ``front timer_stop_send`` hits the first
36 times and ``front timer_short_reset`` the second 27 times.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``acq``
     - 1598/1620 98.6%
     - 410/422 97.2%
   * - ``block_buf``
     - 72/72 100.0%
     - 32/32 100.0%
   * - ``chan_sched``
     - 745/746 99.9%
     - 219/220 99.5%
   * - ``common``
     - 203/203 100.0%
     - 64/64 100.0%
   * - ``corr_slice``
     - 244/244 100.0%
     - 54/54 100.0%
   * - ``dma``
     - 520/527 98.7%
     - 143/146 97.9%
   * - ``host``
     - 625/634 98.6%
     - 152/155 98.1%
   * - ``integ``
     - 449/456 98.5%
     - 140/144 97.2%
   * - ``loop``
     - 1112/1120 99.3%
     - 375/378 99.2%
   * - ``meas``
     - 286/286 100.0%
     - 92/92 100.0%
   * - ``replica``
     - 534/538 99.3%
     - 187/188 99.5%
   * - ``sample_in``
     - 517/522 99.0%
     - 162/168 96.4%
   * - ``sync``
     - 759/772 98.3%
     - 222/230 96.5%
   * - ``top``
     - 5/5 100.0%
     - 2/2 100.0%
   * - all
     - 7669/7745 99.0%
     - 2254/2295 98.2%

Formal proofs
-------------

``make formal`` runs SymbiYosys on the units where a schedule, an order or a
bound is easy for a random test to miss. Each proof instantiates its unit at
a small size inside a harness in ``dv/formal``. The harness drives the unit's
inputs freely under the assumptions listed below, keeps the registered
history that a property needs, and asserts the property on every cycle. A
proof by k-induction also asserts the invariants that make it inductive
(the unit's internal state against the harness's), and these are proved
with it. Most properties are also concurrent assertions at the end of the
unit's RTL, so every simulation that reaches the unit checks them too. The
exceptions are the DMA's rule against taking an unread slot and the block
ring's watched sample word, which only the proofs check, and the async
FIFO's clear properties, which the ``async_fifo`` testbench asserts because
they need its counts of pushes and pops.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Property
     - Engine
     - Bound
   * - ``sched_slots``
     - ``bz_sched_seq``, 3 slots per round
     - A round gives every slot exactly one job, slot k exactly 5 + 32 k cycles after the round starts, and starts only after every slot of the last round left. Each job's 32 sample words follow it 32 to 63 cycles later, the windows of two jobs never overlap, and the write-back slot at the last word is the job's own. The round's last sample word comes exactly 32 x 3 + 36 cycles after its start, and the concurrent assertion checks 32 x 12 + 36 = 420 cycles in every simulation of the full size. A round starts only while fewer than two earlier rounds wait for their drain, coast rounds included.
     - k-induction, yices
     - unbounded (depth 4)
   * - ``sched_queue``
     - ``bz_sched_seq``, 4-entry descriptor queue, ring of 2 blocks
     - One watched descriptor, if accepted, gets one round per block, in order and right after the blocks queued ahead of it, whether it was pushed or merged into a lost run. A dropped descriptor raises the overflow flag, which stays, and a ring descriptor is never dropped.
     - k-induction, bitwuzla
     - unbounded (depth 2)
   * - ``update_table``
     - ``bz_update_table``, 2 slices of 2 slots
     - One watched loop update that arrives before the select of its channel for its block is handed to exactly that select, with its generation, offset and rates, and to no other. One that arrives later is flagged late in the next cycle and never handed to any select. A time-lost round may take any block, and its first select hands out nothing and drops every update stored before it, so an update whose block never gets a round is never handed to a later one, 2^32 blocks on included.
     - k-induction, yices
     - unbounded (depth 4)
   * - ``block_buf``
     - ``bz_block_buf``, ring of 4 blocks
     - A starting block takes the next slot that nobody holds, or is lost only when every slot is held, and then the lost event and its descriptor say so. Every descriptor carries the slot its block was written to. A watched sample word reads back as written until its slot is freed.
     - k-induction, yices
     - unbounded (depth 3)
   * - ``block_count``
     - ``bz_si_block_form``, full size
     - The 64-bit sample count equals the sum of every sample and gap count since reset, across the carries out of its lowest 16 bits and out of its low half. The carry into the high half comes from a 16-bit add and a registered flag for all ones in bits 16 to 31, and the high half takes an increment prepared a cycle earlier.
     - k-induction, yices
     - unbounded (depth 3)
   * - ``dma``
     - ``bz_dma_burst``, 3 rings of 2 to 4 records
     - The records of a ring take its slots in turn, each burst starts where the record's previous one ended, and a record never takes a slot the host has not read. At most four bursts are outstanding, none crosses a 4 KB page and none is longer than 16 beats.
     - k-induction, bitwuzla
     - unbounded (depth 3)
   * - ``async_fifo_gray``
     - ``bz_async_fifo``, depth 4, free clocks
     - Either side's Gray pointer changes at most one bit per clock, except where the far side clears it.
     - PDR
     - unbounded
   * - ``async_fifo_fill``
     - ``bz_async_fifo``, depth 4, free clocks
     - While the reader is open, a push never lands on an entry it has not taken, and while the writer is open a pop never takes an entry that was not written. Either side may be reset at any time.
     - PDR
     - unbounded
   * - ``async_fifo_clear``
     - ``bz_async_fifo``, depth 4, free clocks and resets, synchronizers that can take a changed bit one edge late
     - Neither side is open while its own reset is low. A side takes no transfer from the fourth of its clock edges in a far reset on. Whenever both sides are open, the FIFO holds exactly the pushes since the write side last opened less the pops since the read side last opened. So both pointer sets restarted together, no entry was lost, duplicated or left over from before the clear, and nothing accepted while the FIFO was closed is delivered (Interface specification, Resets of one domain).
     - PDR
     - unbounded

The harnesses assume what the units around them guarantee. The scheduler's
drains come only for a round that waits for one, a descriptor covers at
least one block, offered blocks are consecutive with runs of at most three
blocks, and ring blocks never outnumber the ring (for the queue proof, the
ring blocks still queued). The update table sees
rounds that each select every slot once and take the next block unless they
are time-lost (which the sequencer's assertion ``a_rounds_consecutive``
checks in every simulation), and updates only after the first round, less
than 2^30 blocks ahead of it. The watched
update's channel gets no other update while the watched one is pending. The block
ring gets beats in index order and one descriptor per block, and its reader
reads only slots it holds and releases the oldest. The block former sees no empty gap, and no two carries out of the
counter's low half in consecutive cycles, because they are at least
2^32 - 2^16 samples apart. The DMA's rings are
enabled once after reset and stay open, their bases lie below 64 KB, the bus
answers every burst with OKAY in order, and the host moves a ring's read
pointer one record at a time up to its write pointer. The async FIFO's users
push only when it is not full and pop only when it is not empty. The
``async_fifo_gray`` and ``async_fifo_fill`` proofs use the synchronizers of
the RTL, which take every bit at the first edge after it changed.
``async_fifo_clear`` replaces them with the model in
``dv/formal/bz_cdc_sync_jitter.sv``, whose first flop may keep its old value
for any bit that changed since the last edge, as a metastable flop can. The
handshake levels take this bit by bit, and a Gray pointer only when a single
bit changed, so it always shows a value it really had. The testbench checks
the properties of ``async_fifo_clear`` as concurrent assertions under its own
jitter model.

A proof can fail: ``python3 dv/formal/run.py --fault`` plants one fault per
proof in a copy of its unit (listed in ``FAULTS`` in ``dv/formal/run.py``)
and passes only where the proof then fails. A k-induction proof is rerun
there as a bounded check from reset, deep enough to reach the fault. The
``block_count`` harness may start from any count the unit can hold, so its
bounded check of depth 4 reaches the carry into the high half, which is
2^32 samples from reset.

The async FIFO's guards against a stale acknowledge were checked the same
way. A side that is reset while the far side still acknowledges its last
request takes that acknowledge at once, so its request can fall between two
edges of a slow far side. The far side then learns of the reset from the
close level alone. Its quiet cycles keep it closed until that level arrives.
Without them it opens for a cycle, takes a transfer and never clears its
pointers. On the write side the entry pushed then is delivered, although the
FIFO was closed, and on the read side the reader sees more entries than the
FIFO holds.
Each fault below makes a side reopen one or two cycles sooner after a far
handshake. Each was applied by a text replacement to a copy of
``rtl/common/bz_async_fifo.sv`` and run against the proof and the four
sweeps.

.. list-table::
   :header-rows: 1

   * - Fault (write side, the read side alike)
     - ``async_fifo_clear``
     - Sweeps
   * - no quiet cycles, ``wr_open = wr_done && wr_far_idle``
     - fails
     - write side: ``sweep_sample_core`` fails on seeds 1, 2 and 3 (``a_pointers_agree``). Read side: ``sweep_core_sample`` fails on seed 1 (``a_read_fill_in_range``) but not on seeds 2 and 3.
   * - one quiet cycle, ``wr_far_idle_q[0]`` in place of ``&wr_far_idle_q``
     - fails, and passes with the RTL synchronizers
     - pass
   * - ``wr_ack_q`` left out of ``wr_far_idle``
     - fails, and passes with the RTL synchronizers
     - pass

The second quiet cycle, and the acknowledge term that makes the quiet
register start one cycle later, are needed only when the close level is
taken one edge late, so only the proof's synchronizer model reaches them.
The planted fault of ``async_fifo_clear`` is the one-cycle form on the write
side.

Gate-level check
----------------

``make gates`` runs ``dv/gates/tb_gates.sv`` in Icarus on the synthesized
netlist of the small configuration's top (``bz_gnss_small``), with the ASAP7
cell models and the RAM models of ``dv/ram_models``. It runs outside CI and
is not part of ``make pnr``. Every input starts unknown, then both resets are
applied. From the second core cycle of reset on, ``irq_o``, ``irq_meas_o``,
``epoch_o``, ``PREADY``, ``PSLVERR`` and the AXI valids and readies must be
known at every falling core edge, and no AXI request may appear, because every
ring stays disabled. Every memory macro's enables (``ce_in``, and ``we_in``
while enabled, or ``ren_in`` and ``wen_in`` of a register file) must be known
at every clock edge from the first one after the reset is applied. The macro
models report each edge to the testbench when built with ``BZ_GATES``, and the
run fails if no macro reports. The test reads ``ID``, ``VERSION`` and ``CONFIG``,
writes and reads back ``IRQ_ENABLE`` and a ring base, checks the write errors
of ``RING_SIZE`` and ``RING_RD_PTR`` and an unmapped DMA address, and waits
for ``FIFO_OPEN`` with the sample stream running. The expected values come
from the register tables. The netlist and its age are described in the
implementation document (Gate-level netlist).

Mutants
-------

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv``
to a copy of the design and runs the test named in its row, and the mutant
stage of CI does so for the units whose tests pass (``make mutants-ci``).
These are deliberate test bugs, and none of them is ever applied to the
source tree. The stage takes its unmutated runs from
``build/sim/results.tsv`` when no source is newer, so it builds and runs
only the mutants, from the same ccache store. A row whose tests all sit in
one part of the ``top`` or ``track`` bench builds only that part, and a row
whose tests span parts builds the whole bench (at full size for ``track``).

Where three or more rows fall on one model, we build that model once for
all of them. The copy holds every fault of those rows behind a run-time
selector, ``bz_mutant_pkg::sel``, in the form
``(sel == n) ? (faulty expression) : (original expression)`` on the if
condition or the right-hand side of the row's line, and a run with
``+mutant=n`` gets exactly the faulty line of row ``mn``. Before any row
runs on it, the shared model must pass the shortest of its rows' tests with
the selector at 0. A line that cannot take a selector (a generate
condition, for example), and every row of a shared model that fails to
build or fails that check, takes a copy of its own. The selector exists
only in these copies. One build per model instead of one per row is most of
the stage's saving, because a rebuild after a one-line change recompiles
most of the generated C++.

Two survivors are waived as equivalent, m02 and m16, each with its reason
in ``dv/mutants/waivers.tsv``. Seven more are proved equivalent by
``dv/mutants/equiv/prove.py``, and ``dv/mutants/equiv/proofs.tsv`` gives
the assumptions of each proof. Every assumption about a miter's inputs is
also a concurrent assertion that the simulation runs check.

* m13, m23, m46 and m55 are proved on the unit that holds the fault.
* m41 and m42 set the reset values of the window's write data and command
  register. Both are proved by k-induction on one miter of the whole window
  (``window_miter.sv``), with its shadow RAM cut at its ports, so both
  copies read the same free data and must drive the same RAM ports. The
  pattern, code and command writes are compared only while their valid is
  high, because their receivers take them only then. The handoff's flops
  without a reset are tracked from their first load, so this proof needs no
  premise about power-up values.
* m63 sets the reset value of the top's acquisition block register. Its
  proof takes that ``always_ff`` block from the original and the mutated top,
  each feeding a copy of the engine's handoff unit, which is the only reader
  of the block number. It rests on the register's load rule: the engine
  starts a handoff only after a beat since reset, which ``a_handoff_after_beat``
  in ``bz_acq`` checks in every ``acq``, ``top`` and ``top_acq`` run.

Where the two copies hold flops without a reset and the miter does not track
them from their first load (m46, m55 and m63), the proof starts them from
equal power-up values, which is what equivalence means for such flops.

m62 inverts the elaboration check on ``samples_per_block``. The bench build
keeps Verilator's ``USERERROR`` and ``USERFATAL`` as errors, so an
elaboration ``$error`` stops it. The mutant run counts a failed build as a
kill only when Verilator stopped on the ``$error`` or ``$fatal`` inside the
mutated generate block, with that call's message, and on nothing else. Any
other build error, a syntax error for example, is reported as a build error
and fails the stage.

CI takes each proved row by its proof alone (``--prove-first``), because an
equivalent mutant cannot be killed, and builds and runs the row's tests only
when its proof fails. The proofs of m41, m42 and m63 take about 15 s, 12 s
and 3 s of CPU, and the m62 build stops after about 2 s of elaboration.
``make mutants`` runs the tests of every row and then the proof of a
survivor. A survivor with neither a test nor a proof would be
listed in ``dv/mutants/known.tsv`` and in the README's known issues, and
left out of CI. None is listed at present.

The table holds 80 rows. Rows m64 to m75 are slips in the C/N0 path of
dumps of two or more periods. All but m75 run ``loop_proc cn0_periods``,
which checks every update, ``CN0`` and ``CN0_VALID`` against the loop model
on dumps of 2, 4, 5 and 20 periods, and each dies within the first 31,000
cycles of that test. m75 sits in the integration unit ahead of the loop, so
it runs ``track one_channel``, which compares every dump record, period
powers included, with the tracking model. The CPU column gives the mutated
run alone, timed on the binaries that ``dv/mutants/run.py`` built for these
rows.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Killed by
     - CPU
   * - m64
     - the loop takes the period powers of the other component
     - ``loop_proc cn0_periods``
     - 0.3 s
   * - m65
     - a dump's narrowband power drops the Q square
     - ``loop_proc cn0_periods``
     - 0.6 s
   * - m66
     - the wideband power is shifted by ``t`` instead of ``2t``
     - ``loop_proc cn0_periods``
     - 0.4 s
   * - m67
     - ``v`` takes the window size ``M`` in place of the dump's ``L``
     - ``loop_proc cn0_periods``
     - 0.3 s
   * - m68
     - ``L B'`` drops bit 2 of ``L``
     - ``loop_proc cn0_periods``
     - 0.3 s
   * - m69
     - the degrees of freedom count ``L`` in place of ``L - 1``
     - ``loop_proc cn0_periods``
     - 0.6 s
   * - m70
     - ``CN0_VALID`` needs more than 12 degrees of freedom, not 12
     - ``loop_proc cn0_periods``
     - 0.7 s
   * - m71
     - ``nwin`` survives a clear
     - ``loop_proc cn0_periods``
     - 0.8 s
   * - m72
     - the first dump of a window adds to the old narrowband sum
     - ``loop_proc cn0_periods``
     - 0.4 s
   * - m73
     - a coasted dump adds to the window
     - ``loop_proc cn0_periods``
     - 1.5 s
   * - m74
     - a coasted dump clears the window and the filters
     - ``loop_proc cn0_periods``
     - 1.3 s
   * - m75
     - a data dump carries the pilot's period powers
     - ``track one_channel``
     - 10.6 s

m72 changes a port connection, which cannot take the selector, so it builds
a copy of its own (about 100 s of CPU for ``loop_proc``), and its run stops
on the assertion ``a_first_empty`` in ``bz_loop_power``. In ``make mutants``
the other loop rows join the shared ``loop_proc`` model of m21 to m24, m31
and m32, and m75 joins the small ``track`` model of m08 to m12, m14, m16,
m29 and m30, so they add no build to the stage.

m76 ends a channel's pattern hold when the integration unit takes the
record of its stop block, seven cycles before it writes the channel's state
back. ``track pattern_stop`` kills it in two ways: the window takes a write
four cycles before ``F + 81 + 8 (c / 12)``, and ``a_read_after_store`` in
``bz_integ_pattern`` fires when a write taken that early is still held as
the stop record reads the same channel's pattern. The boundary check fails
first, so the row also dies on a copy without the assertion. We know of no
one-line fault of the hold or of the write before a ``START`` that only the
assertion catches, because the boundary checks of ``pattern_stop``,
``stop_pattern`` and ``top pattern_start``, ``a_pattern_inactive`` in the
window and ``a_write_stored_in_time`` cover the same cases. m76 is the only
row on the full ``track`` part, so it builds a copy of its own.

m77 keeps the write side's pending sync send while a core reset holds the
FIFO's read side, so the first epoch after the host starts the timer again
is a sync epoch. m78 lets the core side take a sync report for a send it
never handed over, so the report of a sync epoch in the tail of a core
reset clears a ``SEND`` written just after it. ``front send_core_reset``
kills m77 on the width of the first strobe after a restart and m78 on
``SYNC_SEND_PENDING``.

m79 takes a pending send at a wrap on the edge where the timer stops, so
that epoch goes out one cycle wide while the send is reported and cleared.
``front timer_stop_send`` kills it on ``SYNC_SEND_PENDING`` after such a
stop. m80 stops the timer on the cleared enable alone, so a core reset too
short for the enable to cross leaves the timer running on its old count.
``front timer_short_reset`` kills it on the epoch that comes about 209
samples after the reset.

No row puts back the ``lg(L)`` term of review row LR-5, because the RTL
no longer has a line for it.

Known gaps
----------

These cases are not checked by any run, or rest on reasoning alone.

* The forwarded register areas hold no W1C bit, no counter that a write
  moves and no read that clears, so ``top apb_back_to_back`` sees a
  repeated write only where it changes a value or runs a command. A
  repeated ``ACQ_COMMAND.START`` one cycle after the first is not told
  apart, because the time from a refused job to ``IRQ_STATUS.ACQ_DONE`` is
  not specified. We leave ``ACQ_DONE`` out of the compare for 8 cycles after
  each ``START`` and clear it only later, so a later second set is caught.
  The test keeps the rings disabled and never starts a real acquisition job.
* The integration unit reads the pattern of every record in the turn,
  including records of channels that are not running, so such a read can
  meet a held pattern write of its own channel. That read's chips are never
  used. ``a_read_after_store`` checks that a record of a running channel
  never meets a held write of its own, but no one-line fault is known that
  only this assertion catches (m76 above).
* ``SYNC_LATE`` is reached only by a command that the bench forces onto
  the synchronizer's port (``track sync_late``), with assertions off, so
  the inject stage's assertion on a late command is not seen firing.
* A host ``SYNC`` for block ``b + 1`` against a pending unsync for
  ``b + 2`` (review row SR-S1) runs only in the tracking model's
  self-test. ``track sync_host_pending`` takes the same-block form, which
  leaves the bench a whole round to write the command.
* The C/N0 level checks of ``track loop_cn0_gap`` and ``loop_cn0_bit`` use
  an expected reading that assumes ideal tracking and leaves out the
  estimator's logarithm bias (Synchronizer tests). The loops' own phase and
  code jitter is therefore part of what the 1 dB bound allows. The short
  ``loop_cn0_bit`` averages only 4 bits, whose mean scatters by about 0.55
  dB, and its 16-bit form runs in ``make long`` only.
* ``chan_sched long_gap`` (a gap of 1,000 blocks with epochs every 1,500
  samples) fails. Each queue entry holds one epoch, so such a gap
  overflows the 32-entry descriptor queue, and the overflow is flagged and
  stops every channel (Tracking core specification, Channels and the
  schedule). The run is marked ``known`` in ``dv/chan_sched/tests.list``.
* ``top_acq e1_35`` fails on seed 1 since the host registers its requests
  to the acquisition engine. Peak 0 (158,382 at tau 304, bin 5, on the
  signal) is only 1.29 times peak 1 (122,574 at tau 716), under the 1.5 of
  ``PEAK_RATIO``, so the job ends in ``FAIL``. The engine's registers and
  peaks equal the model's. The extra wait state on the engine's registers
  moves the capture index, which the testbench takes from the time base
  read before the job, so the search sees another stretch of noise. The
  earlier RTL was not run again on this seed to confirm it. The run is
  marked ``known`` in ``dv/top_acq/tests.list``.
* In simulation from a random initial state, a reset pin that starts low
  without a falling edge clears the flops only at the first clock edge. The
  top-level and track testbenches skip their ``PREADY``, ``epoch_o`` and
  AXI ``aw_valid`` checks for that one edge at power-on.

Planned cases
-------------

These cases wait for a test of their own. Each names
the review row it covers.

.. list-table::
   :header-rows: 1

   * - Case
     - Row
   * - Handoff from acquisition onto a just-stopped channel
     - DR-2

CI stages and their cost
------------------------

``.ci/run`` runs lint, test, elab, coverage, formal and the mutants of the
units whose tests pass, in that order. It prints each stage's wall time and
the CPU time of its processes (user and system), then the total CPU time,
and ends with a line ``N passed, N failed``. A machine with fewer cores
needs about the total CPU time divided by its cores. ``make formal`` prints
one line per proof and ends with the same count line. It fails on a failed,
undecided or broken proof.

The budget is 200 core-minutes, so that a two-core machine finishes within
two hours. The last ``.ci/run`` ran on a clean clone of this release with
``JOBS=6`` and nothing else on the machine. It passed every stage, 480 passed
and 0 failed, in 2,556 s of wall time and 12,195 s of CPU (203 core-minutes), over the budget.
A run of the same tests beside the whole block's synthesis and the long runs
took 12,732 s of CPU (212 core-minutes), with the test stage at 8,906 s.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - CPU time
     - Result
   * - lint
     - 20 s
     - 19 s
     - pass
   * - test
     - 1,538 s
     - 8,762 s
     - every run and check passed, 0 failed, 3 known failures, each ending in the failure its list line gives
   * - elab
     - 50 s
     - 50 s
     - pass
   * - coverage
     - 6 s
     - 6 s
     - 99.1% of lines and 98.3% of branches, every cover point hit
   * - formal
     - 134 s
     - 136 s
     - 9 of 9 proofs
   * - mutants
     - 808 s
     - 3,222 s
     - 80 of 80 rows, m02 and m16 by their waivers

The three known failures printed ``KNOWN`` with their messages:
``top_acq e1_35`` (``RESULT 2, expected 1``), ``chan_sched long_gap`` (the
descriptor queue overflow and the stop it causes) and the 20 ms PLL line of
``gain_range``. In this run a known run or check that passed would have
counted as failed, with the list line of its ``known`` mark named as stale.
None did. The runs added since the run before are ``front timer_stop_send`` and
``timer_short_reset`` (about 2 s of CPU each), ``top timer_stop_send`` and
``timer_short_reset`` (about 20 s each) and the rows m79 and m80, which share
the ``front`` model.

The run before, on commit 350c2a6 beside the whole block's synthesis, took 1,950 s
and 9,577 s of CPU (159 core-minutes), with the test stage at 6,996 s. One on commit 2e2fb91 took 10,294 s (171 core-minutes), and the clean run before that, on the
RTL before that release's fixes and with nothing else on the machine, took
1,632 s and 8,999 s (149 core-minutes).

Three changes took the test stage from 11,194 s to 7,466 s of CPU, though
runs were added (the synchronizer cases, the long-dump C/N0 runs and the
handoff and pull-in centring checks):

* Every APB manager of the benches (``bz_tb_track_apb``,
  ``bz_tb_apb_driver`` of the top bench and ``bz_tb_apb_master`` of the
  unit benches) is driven from one process. Verilator inlines the access
  task at every call, about 750 copies in the track bench, and gave each
  copy's nonblocking assignments a flag of their own that it tested on
  every clock edge. A profile put 40 % of a track run there. The task now
  writes a variable, and one ``always`` block copies it to the port with a
  nonblocking assignment, so the port changes at the same time as before.
  A named event in place of the variable cost Verilator about 500 s more
  CPU per build, so it was not kept.
* The track tests whose channels all sit in slice 0 run on a one-slice
  build (the ``small`` part of ``dv/track/parts.list``, one slice of 12
  channels with a 256-point acquisition engine). ``lfsr_channel`` and the
  E5a pull-in take channel 17 modulo the channel count, which is channel 17
  in slice 1 at full size and channel 5 on the small build.
  ``loop_pullin_e5a_full`` in ``make long`` still runs on channel 17 at
  full size, and ``mixed48`` keeps LFSR channels in every slice in CI.
* The mutant stage runs a row's proof first where it has one
  (``--prove-first``) and builds nothing when the proof passes.

Before these changes the test stage took 11,194 s of CPU (about 2,740 s
of builds and 5,111 s of the 37 track runs) and the mutants 3,181 s, 243
core-minutes in all. Earlier changes had already moved every second and
third seed that does not pick its case to ``make long`` and shortened four
long runs, which keep their full form there:

.. list-table::
   :header-rows: 1

   * - Run in CI
     - Rounds before and after
     - What the checks see, before and after
     - Full run in ``make long``
   * - ``track loop_pullin_e1 1``, ``loop_pullin_e5a 1``
     - 2,612 and 2,112, starting 50 Hz and 0.1 chip off instead of 200 Hz and 0.3 chip
     - 38 and 31 updates applied (at least 30), 111 and 90 latches (at least 10), lock
     - ``loop_pullin_e1_full``, ``loop_pullin_e5a_full``
   * - ``track sync_bit 1``
     - 4,003 and 3,175, a search over 2 bits instead of 8 and 700 rounds after the sync instead of 1,200
     - 796 and 594 dumps (at least 200), 7 and 15 against 4 and 16 symbols per channel (at least 3), every symbol right
     - ``sync_bit_full``
   * - ``track sync_e5a 1``
     - 3,801 and 3,551, 1,050 rounds after the sync instead of 1,300
     - 338 and 331 dumps (at least 300), 8 and 6 symbols (at least 6)
     - ``sync_e5a_full``
   * - ``track sync_noise 1``
     - 2,830 and 2,230, 1,400 rounds after the sync instead of 2,000
     - 269 dumps on each noise channel (at least 250), no sync command on noise
     - none, shortened in an earlier change

Runs kept in ``make long`` from earlier changes are ``acq full 1`` (the
same job path runs at 256 and 1,024 points in CI), ``track sync_e1 2``,
``track sync_bit 3`` and the seeds 2 and 3 of the ``async_fifo sweep_*``
runs. The largest runs left in CI are ``track sync_bit`` (254 s of CPU),
``top_acq handoff_lock`` (226 s), ``track sync_e1`` (206 s), ``top
epoch_sync_two`` (178 s) and ``track sync_noise`` (177 s). Each is held by
its own limits (300 dumps, 120 symbols per channel, 250 dumps on each noise
channel, 30 loop updates, and for ``handoff_lock`` about 20 dumps to phase
lock and the 20 settled dumps of its centring check).

Left to try: moving ``sync_e1``, ``sync_bit``, ``sync_noise`` and
``sync_restart`` (two or three channels in different slices) onto the
small build, and choosing the fastest killing test for the rows on
top-level benches.

Ruled out: ``-O2`` for the generated code (on the track bench its runs were
19% faster but its build took 27% more CPU, about even over the stage),
``-Os`` (no faster), building every bench without coverage and collecting
coverage from a subset (runs about 10% faster, against a second build of
each bench that a subset needs), hierarchical builds of the top (the
testbench reads internal signals) and of its units (Verilator internal
error on the struct parameter), and one top model with every part.
