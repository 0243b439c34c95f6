Implementation
==============

We synthesize the block with the OpenROAD flow on the ASAP7 PDK, against a
600 MHz core clock (1,667 ps) at the slow corner. ``make synth`` runs the
whole block (``bz_gnss_top``) with ``syn/constraints.sdc``, and
``make synth-unit UNIT=<module>`` runs one unit as its own top with
``syn/unit.sdc``, which treats every unit port as a flop of a neighbouring
unit. Both report timing straight after synthesis and again after the
floorplan's repair. ``make pnr`` lays out one reduced top (``PNR_DESIGN``)
from ``syn/config.mk``, checks its sign-off figures and then runs
``make gates``. None of these targets runs in CI.

The whole block does not meet 600 MHz, and no top has been laid out. The
figures below are the latest of each run. Each synthesis of a top takes one
to two hours.

Units alone
-----------

.. list-table::
   :header-rows: 1

   * - Unit at 600 MHz, slow corner
     - Result
     - Measured by
   * - Correlator slice
     - +151 ps worst setup slack with the acquisition read port (67,209 cells, 16,003 µm²). The worst path is the host write's strobes to ``code_write_ready_o``
     - ``make synth-unit UNIT=bz_corr_slice``
   * - Integration and dump unit
     - +122 ps worst setup slack (109,715 cells, 17,119 µm², 8 macros)
     - ``make synth-unit UNIT=bz_integ``
   * - Scheduler
     - +191.8 ps worst setup slack after synthesis, unchanged by the floorplan's repair (79,373 cells, 31,278 µm², 88 macros)
     - ``make synth-unit UNIT=bz_chan_sched``
   * - Loop lock stage and front half
     - +400 ps and +86 ps worst setup slack after the floorplan's repair, measured before the five-bit gain shift and the ``RATES`` seeding and not repeated since
     - ``make synth-unit UNIT=bz_loop_lock`` (and ``bz_loop_front``)
   * - Loop processor, with the five-bit gain shift, ``RATES`` seeding and the C/N0 bit windows
     - +77.12 ps worst setup slack and +22.83 ps hold slack (28,503 µm²). The worst path is in the filter's DLL multiplier
     - ``make synth-unit UNIT=bz_loop_proc``
   * - Loop filter, with the five-bit gain shift and the ``RATES`` seeding
     - +37.58 ps worst setup slack after synthesis and after the floorplan's repair (48,419 cells, 6,744 µm²)
     - ``make synth-unit UNIT=bz_loop_filter``
   * - Record DMA
     - +285 ps worst setup slack after synthesis
     - ``make synth-unit UNIT=bz_dma``
   * - Synchronizer and its inject stage
     - +362 ps and +349 ps worst setup slack after the floorplan's repair (12,061 µm² with 7 macros, and 3,325 µm²)
     - the flow steps of ``make synth-unit UNIT=bz_sync`` (and ``bz_sync_inject``), run with the unit's own file list before it joined ``rtl/bz_gnss.f``
   * - LFSR state unit of the handoff
     - +436 ps worst setup slack after synthesis (2,129 cells, 269 µm²)
     - ``make synth-unit UNIT=bz_acq_lfsr_jump``
   * - FFT engine
     - +172.6 ps worst setup slack after synthesis (about 112,000 cells, 16 macros)
     - the flow steps of ``make synth-unit UNIT=bz_acq_fft``, run with the unit's own file list
   * - Acquisition unit, with the capture's carry-select adds
     - +0.05 ps worst setup slack and no failing endpoint after the floorplan's repair (335,347 cells, 201,917 µm², 104 macros). Straight after synthesis the figure is -980.98 ps
     - ``make synth-unit UNIT=bz_acq``

The acquisition unit meets 600 MHz by only 0.05 ps. Straight after
synthesis its worst paths are the unbuffered address nets of the search
banks' macros, which the repair resizes. The worst path left after the
repair runs from a twiddle register through a 10-way buffer and 31 cells of
the array multiplier into a low partial product of ``bz_acq_fft_cmul``
(1,648 ps). The FFT engine alone gave +172.6 ps straight after synthesis,
and the two runs were not compared path by path. Splitting the twiddle's low
part further would give margin, at the cost of one more term in the second
stage.

Whole block and small top
-------------------------

.. list-table::
   :header-rows: 1

   * - Top at 600 MHz, slow corner
     - Result
     - Measured by
   * - Whole block, every unit wired in
     - -976.68 ps worst setup slack and TNS -788,623 ps straight after synthesis (1,088,080 cells, 368,557 µm², 252 macros)
     - ``make synth``
   * - Small configuration's top
     - -215.13 ps worst setup slack after the floorplan's repair (TNS -23,914 ps, 1,110 failing endpoints, from -216.77 ps and 3,235 endpoints after synthesis; 915,876 cells, 129,050 µm², 2 macros)
     - ``make synth-unit UNIT=bz_gnss_small``

The whole block's worst paths straight after synthesis are the unbuffered
address nets of the acquisition search banks' macros, as in the unit run
before its repair. The repair fixed them in the acquisition unit alone
(-980.98 ps to +0.05 ps), and the repair of the whole block had not ended
when these figures were taken. Two runs of the whole block were made: one at
-212.3 ps before the acquisition engine was wired in, and the one above.

The small configuration's top ends its repair at -215.13 ps. Its worst path
is the capture's decimation add (``dec_rate`` to ``decimation_q``), a carry
select of two 17-bit halves that met timing in the acquisition unit alone
(+0.05 ps) but misses here after placement. It needs four 8-bit sections or
one more stage. Next comes the block former's epoch offset
(``offset_epoch_q``, -161.58 ps), a 32-bit subtract behind a select. Neither
fix was made and measured.

Both top runs were synthesized from the RTL as it was before the handoff
moved into ``bz_host_handoff`` and the C/N0 bit windows were added. The loop
processor alone was synthesized after that (+77.12 ps, above).

Layout
------

``make pnr`` has no routed result. The small configuration's top is 915,876
cells after synthesis, far past the 40,000 that route here, so
the layout goes unit by unit at the small configuration, from
``syn/config.mk`` with ``syn/unit.sdc``. Only the record DMA has a flow top
so far (``bz_dma_small`` in ``syn/``, 29,812 cells).

Three layouts of ``bz_dma_small`` were run:

.. list-table::
   :header-rows: 1

   * - Run
     - Minimum input delay
     - Outcome
   * - First
     - 5% of the period
     - failed hold in clock tree synthesis, -106.8 ps after repair
   * - Second
     - a quarter period
     - passed clock tree synthesis with no hold violation, stopped at 80% of the first detailed routing iteration (4,583 violations)
   * - Third
     - a quarter period
     - passed clock tree synthesis with no hold violation. After global routing +29.42 ps of setup slack at the slow corner, +39.07 ps of hold slack at the fast corner, no overflow and 201,505 µm of wire. Killed by the out-of-memory killer at 70% of the first detailed routing iteration (3,165 violations, 10 GB) while a gate-level compile shared the memory

A routed result needs the machine to itself for about two hours and 12 GB,
and flow tops for the other units.

Gate-level netlist
------------------

``make gates`` (Gate-level check in the test plan) runs the small top's
netlist straight after synthesis, not a routed one, because no top is laid
out. That netlist was synthesized from the RTL before the handoff moved into
``bz_host_handoff``, the LFSR step became a package function and the C/N0
bit windows were added, and it was not synthesized again. On it every
control output (``irq_o``, ``irq_meas_o``, ``epoch_o``, ``PREADY``,
``PSLVERR``, the AXI valids and ``bready``, ``rready``) was known at all 102
core edges checked from the second cycle of reset on, the identification
and ring registers read and wrote through APB with the expected values and
errors, and the sample FIFO opened.
