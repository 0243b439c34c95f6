Test plan
=========

Every test is self-checking and runs from ``make test`` on fixed seeds, with
assertions on and a random initial state. Expected values come from the C
reference model in ``dv/model`` or from the testbench's own scoreboard, both
written from ``doc/interface.rst``. Each testbench has a cycle watchdog.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Bench
     - Device under test
     - Checks
   * - ``async_fifo``
     - ``bz_async_fifo``
     - order, no loss or duplication, both pointer sets in step after every reset, reopening, far-clear reports
   * - ``front``
     - ``bz_sample_in`` and ``bz_block_buf``, with the testbench as scheduler
     - every processed sample, descriptor, counter, histogram bin and event against the model, every block read back from the ring
   * - ``block_buf``
     - ``bz_block_buf``
     - slot order, lost blocks, erased blocks, release races, don't-care data on idle cycles
   * - ``top``
     - ``bz_gnss_top``, two instances for the time sync
     - register map and header, stream through the ports, time sync across instances, resets, overflow

Tests that run today
--------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``async_fifo traffic_*``, ``*_reset_*``
     - four clock ratios, each reset alone and both, pulses from a glitch to 60 cycles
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
   * - ``front ring_full``
     - lost blocks keep their epochs
   * - ``block_buf random``, ``full_release_race``, ``reset_mid``, ``merge_any`` (each also ``_small``)
     - ring rules with junk data on idle cycles, releases racing block starts, a descriptor sharing a cycle with a later block's sample
   * - ``top reg_map``
     - every register, PSLVERR cases, byte strobes, one wait state, 64-bit pairs, header offsets
   * - ``top stream``
     - samples through the ports, descriptors at the test points, lost blocks without a consumer
   * - ``top epoch_sync_two``
     - two instances on one epoch net, hosts arming in both orders
   * - ``top resets``
     - core reset alone, sample reset alone, both, and an access in the first cycle after each
   * - ``top overflow``
     - FIFO overflow through the ports, gap counters against the samples sent

Planned cases
-------------

These cases wait for their units. Each names the review row it covers.

.. list-table::
   :header-rows: 1

   * - Case
     - Row
   * - E1 and E5a with secondary sync and multi-period integration, symbols against the model
     - DR-1
   * - Stop and restart on another satellite within three blocks of a dump, handoff onto a just-stopped channel
     - DR-2
   * - Settings update mid-integration
     - DR-3
   * - Measurement record with the epoch and dumps in slots 0 and 11
     - DR-5
   * - Gaps and lost blocks with updates in flight, schedule proof with coast rounds
     - DR-6
   * - Long gap with LFSR channels, catch-up time measured
     - DR-7
   * - Reference acquisition job measured in cycles
     - DR-9
   * - 48 channels through erased and lost blocks, every dump against the model, no record lost
     - SR-1
   * - Channel stop on a descriptor with ``time_lost``
     - SR-4
   * - C/A-like signal with random data bits, bit alignment and symbols against the model
     - SR-5
   * - A rate update landing with a dump and a code rollover in one block
     - requirements
   * - An integration that straddles a secondary-code boundary
     - requirements
   * - An acquisition handoff into a slice mid-block
     - requirements
   * - Reset during tracking
     - requirements
