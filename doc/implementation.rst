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
   * - Scheduler, with the update table cleared at a time-lost round and the context store split into four column groups
     - +263.44 ps worst setup slack and +28.80 ps hold slack after synthesis
     - ``make synth-unit UNIT=bz_chan_sched``
   * - Loop lock stage and front half
     - +400 ps and +86 ps worst setup slack after the floorplan's repair, measured before the five-bit gain shift and the ``RATES`` seeding and not repeated since
     - ``make synth-unit UNIT=bz_loop_lock`` (and ``bz_loop_front``)
   * - Loop processor, with the generation checked again at every write-back
     - +15.35 ps worst setup slack and +22.83 ps hold slack after synthesis, on the lock stage's slot select into its C/N0 sums (``tag_q`` to ``slot_q``). Before the write-back check it gave +77.12 ps, on the filter's DLL multiplier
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
   * - FFT engine, with the twiddle split into three 6-bit parts and a copy of the access register per buffer macro
     - +206.32 ps worst setup slack after synthesis (112,256 cells, 16 macros), on a twiddle register into a middle partial product. Before these changes it gave +172.6 ps
     - ``make synth-unit UNIT=bz_acq_fft``
   * - FFT complex multiplier
     - -87.13 ps worst setup slack after synthesis (9,800 cells) with its ports at the unit budget of 40% of the period. Inside the engine its inputs come from flops, and with the ports taken as flops the unit has +514.61 ps. The 9-bit split before gave -336.09 ps and +280.71 ps
     - ``make synth-unit UNIT=bz_acq_fft_cmul``
   * - Acquisition capture, with local copies of the mix and decimation rates and the requantizer shift, and phase adds in four 8-bit sections
     - +147.88 ps worst setup slack after synthesis (6,617 cells, 8 macros), unchanged by the repair. The decimation add ends at +308.49 ps. Before: -49.61 ps
     - ``make synth-unit UNIT=bz_acq_capture``
   * - Block former, with the epoch offset's first stage holding only its operands
     - +71.39 ps worst setup slack after synthesis (4,795 cells), on the epoch count from the entry port. The offset's first stage ends at +219.07 ps, where ``offset_epoch_q`` had +155.82 ps. Before: +50.21 ps
     - ``make synth-unit UNIT=bz_si_block_form``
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

The small configuration's top ended its repair at -215.13 ps. Its worst
paths were the capture's decimation add (``dec_rate`` to ``decimation_q``),
a carry select of two 17-bit halves behind the parent's rate register, and
the block former's epoch offset (``offset_epoch_q``, -161.58 ps), a 32-bit
subtract behind a select. The capture now adds from a local copy of the
rate in four 8-bit sections, and the block former's first offset stage only
holds its operands. Both units were measured alone (above), but neither top
was synthesized again, so the top figures above are from the RTL before
these fixes, before the handoff moved into ``bz_host_handoff`` and before
the C/N0 bit windows.

Macro pins
----------

A RAM wrapper (``bz_ram_sp``, ``bz_ram_1r1w``) with ``RegisterInputs`` set
takes each access a cycle early and holds the final access register itself,
one copy per macro, so that no macro pin hangs on a net shared with other
macros. The copies carry a ``keep`` attribute on their ``always_ff``,
because synthesis would otherwise merge equal flops (on the signal
declaration the attribute is not honoured). The search banks, the FFT
buffers and the capture banks' write side use it, and the context store is
split into four groups of three macros, each with its own slot and enable
copies. Assertions check every cycle that the early access equals the one
it replaces. The capture banks' read address still comes from the FFT's
read index register, which drives all eight capture macros and two code
macros, and the context store's write enable still reaches all twelve
macros. The loader payload, the host shadow, the integration accumulators,
the loop processor, the measurement buffer and the synchronizer state keep
one register per access, because their units met 600 MHz alone.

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
