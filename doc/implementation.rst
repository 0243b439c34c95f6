Implementation
==============

We synthesize the block with the OpenROAD flow on the ASAP7 PDK, against a
600 MHz core clock (1,667 ps) at the slow corner. ``make synth`` runs the
whole block (``bz_gnss_top``) with ``syn/constraints.sdc``, and
``make synth-unit UNIT=<module>`` runs one unit as its own top with
``syn/unit.sdc``, which treats every unit port as a flop of a neighbouring
unit. Both report timing straight after synthesis and again after the
floorplan's repair. ``make pnr`` lays out one unit's flow top at the small
configuration (``PNR_DESIGN``) and checks its sign-off figures. None of
these targets runs in CI.

The whole block does not meet 600 MHz (-152.37 ps after the repair in its last synthesis, -134.60 ps at best) and has not been laid out. The record
DMA, the sample input, the measurement latch and the synchronizer are routed
clean as units. The host register file routes clean but misses setup.
The figures below are the latest of each run. Each synthesis of a top takes
one to two hours.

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
   * - Integration and dump unit, with the pattern writes taken into a holding register and the power RAM access registered per macro
     - +225.38 ps worst setup slack after synthesis and after the floorplan's repair, which had nothing to do, and -2.28 ps hold slack before the clock tree (121,831 cells, 22,552 µm², 18 macros, of which 10 hold the 48 power words of 300 bits). The worst endpoint is the accumulator RAM's address (``phase_q`` to ``addr_in``). Read from the same netlist with ``report_checks`` on those pins, the pattern port's ready now leaves a flop with +898.11 ps, and the power macros' ``ce_in`` and ``addr_in`` have +1,492 ps. Before this change the unit gave -84.41 ps after synthesis and +11.34 ps after the repair, both on that ready output
     - ``make synth-unit UNIT=bz_integ``
   * - Scheduler, with the update table cleared at a time-lost round and the context store split into four column groups
     - +263.44 ps worst setup slack and +28.80 ps hold slack after synthesis
     - ``make synth-unit UNIT=bz_chan_sched``
   * - Loop lock stage and front half
     - +400 ps and +86 ps worst setup slack after the floorplan's repair, measured before the five-bit gain shift and the ``RATES`` seeding and not repeated since
     - ``make synth-unit UNIT=bz_loop_lock`` (and ``bz_loop_front``)
   * - Loop processor, with the C/N0 of long dumps from their code-period powers
     - +72.15 ps worst setup slack and +22.83 ps hold slack after synthesis (184,886 cells, 30,780 µm²), on the filter's code rate, and the five worst endpoints are all there. Before this change it gave +15.35 ps, on the lock stage's slot select into its C/N0 sums (``tag_q`` to ``slot_q``)
     - ``make synth-unit UNIT=bz_loop_proc``
   * - Loop filter, with the external aiding taken from its slot a cycle ahead of the carrier rate's add
     - +77.51 ps worst setup slack after synthesis and after the floorplan's repair (48,565 cells, 6,762 µm²), on the aiding product (``u_mul_aid.low_part_q``). The carrier rate ``rate_q`` ends at +155.17 ps. With the five-bit gain shift and the ``RATES`` seeding, before this change, the unit gave +37.58 ps (48,419 cells, 6,744 µm²)
     - ``make synth-unit UNIT=bz_loop_filter``
   * - Record DMA
     - +285 ps worst setup slack after synthesis
     - ``make synth-unit UNIT=bz_dma``
   * - Host register file at the small configuration, with the requests to the other units' register blocks registered
     - +125.59 ps worst setup slack and +36.88 ps hold slack after synthesis, unchanged by the floorplan's repair (21,587 cells, 2,958 µm², no macro). The worst paths run from port to port, ``handoff_i`` to ``handoff_ready_o`` (+125.59 ps) and the units' ``PREADY`` to ``apb_rsp_o`` (+128.30 ps). The forwarded requests now leave flops with +854.25 ps, where they had +40.50 ps
     - ``make synth-unit UNIT=bz_host_small``
   * - Host register file at full size, with the shadow RAM writes registered per macro
     - -45.02 ps worst setup slack after synthesis and -23.94 ps after the floorplan's repair (14,400 cells, 5,274 µm², 12 macros), and -2.28 ps hold slack from the address copies into ``waddr_in`` (Macro pins). The shadow macros' write pins have +1,492 ps, and the APB decode ends on the copy flops with +385.45 ps. Both failing endpoints are port-to-port paths, which the unit constraints leave 20% of the period: ``handoff_i`` to ``handoff_ready_o`` through the channel's PENDING and written flags (-23.71 ps after the repair), and ``chan_status_i`` to ``pattern_write_valid_o`` through the channel's ACTIVE (-23.94 ps). The RTL before this change gave -82.80 ps and -22.83 ps on the same two endpoints, with the write pins at +10.91 ps (13,366 cells)
     - ``make synth-unit UNIT=bz_host``
   * - Synchronizer, with each channel's job hit and length compare registered at the job port
     - +391.43 ps worst setup slack after synthesis and after the floorplan's repair (71,565 cells), on the register file's staged settings from ``apb_req_i``. The paths from the job registers into the channel status end at +746.41 ps. The same flow steps on the RTL before this change (commit f5418e7) gave +446.97 ps on the same register path and +525.49 ps from the job registers into the status (71,271 cells)
     - ``make synth-unit UNIT=bz_sync``
   * - Synchronizer and its inject stage
     - +362 ps and +349 ps worst setup slack after the floorplan's repair (12,061 µm² with 7 macros, and 3,325 µm²)
     - the flow steps of ``make synth-unit UNIT=bz_sync`` (and ``bz_sync_inject``), run with the unit's own file list before it joined ``rtl/bz_gnss.f``
   * - LFSR state unit of the handoff
     - +436 ps worst setup slack after synthesis (2,129 cells, 269 µm²)
     - ``make synth-unit UNIT=bz_acq_lfsr_jump``
   * - FFT engine, with the twiddle split into three 6-bit parts, a copy of the access register per buffer macro and the multiplier's twiddle operand in 3-bit digits
     - +245.67 ps worst setup slack after synthesis and after the repair, which had nothing to do (118,314 cells, 69,420 µm², 16 macros), RTL of commit f78ce37. The worst endpoint is a middle sum of the twiddle generator's product (``g_twiddle[4]`` ``u_product.imag_middle_q``). The multipliers' results end at +265.68 ps and the butterfly outputs at +314.73 ps. Before the 3-bit digits the engine gave +232.03 ps (112,818 cells), with the RAM wrapper's enable and write copies reset (Macro pins)
     - ``make synth-unit UNIT=bz_acq_fft``
   * - FFT complex multiplier, with the twiddle operand in six 3-bit digits
     - -31.20 ps worst setup slack after synthesis and -2.18 ps after the repair (10,676 cells, 1,322 µm²), with its ports at the unit budget of 40% of the period, on a digit product from the ``a_i`` port. The second stage, which pairs the digit products, ends at +525.01 ps. Inside the engine its inputs come from flops. The 6-bit parts before gave -87.13 ps and -69.65 ps (9,800 cells, 1,206 µm²), rerun on the same flow, and with the ports taken as flops +514.61 ps. The 9-bit split before that gave -336.09 ps and +280.71 ps
     - ``make synth-unit UNIT=bz_acq_fft_cmul``
   * - Acquisition capture, with local copies of the mix and decimation rates, the requantizer shift and the start index, phase adds in four 8-bit sections, and the successor index loaded on every beat
     - +436.46 ps worst setup slack after synthesis and after the repair (6,696 cells, 8 macros), on ``beat_q`` into ``expected_high_q``. Before the start index copy and the successor change: +147.88 ps (6,617 cells), and before the 8-bit sections -49.61 ps
     - ``make synth-unit UNIT=bz_acq_capture``
   * - Acquisition peak, with the grid sum's own copy of the merge step
     - +230.61 ps worst setup slack after synthesis and after the repair (53,178 cells, 7,053 µm²), from the ``exclusion_code_i`` port into a lane list's ``point_q``. The grid sum's ``sum_high_q`` ends at +581.58 ps. The unit was not run before the copy
     - ``make synth-unit UNIT=bz_acq_peak``
   * - Handoff, with the bin step inverted a cycle ahead of the bin walk
     - +103.90 ps worst setup slack after synthesis and after the repair (7,405 cells, 995 µm²), from the ``dec_rate_i`` port into ``carrier_q``. The bin walk's ``rate_q`` ends at +730.06 ps and ``rate_step_q`` at +889.70 ps. A first version that negated the step gave +32.26 ps, on ``lead_i`` into ``target_low_q`` (logic that neither version changed), with ``rate_step_q`` at +57.63 ps behind the negation's carry chain. The unit was not run before these changes
     - ``make synth-unit UNIT=bz_acq_handoff``
   * - Block former, with the sample counter's carry into the high half from a 16-bit add and a registered flag
     - +81.67 ps worst setup slack after synthesis and after the floorplan's repair (4,728 cells), on the epoch count from the entry port. The paths into ``count_high_q`` end at +260.34 ps, where they had +257.07 ps. Before this change the unit gave +71.39 ps (4,795 cells), and before the epoch offset's first stage held only its operands +50.21 ps
     - ``make synth-unit UNIT=bz_si_block_form``
   * - Acquisition unit, with the macro pin copies, the capture's local rates and 8-bit sections, and the 6-bit splits of the twiddle and of the search's code operand
     - +15.65 ps worst setup slack after synthesis and after the floorplan's repair, and -2.28 ps hold slack before the clock tree (352,910 cells, 204,876 µm², 104 macros). The five worst endpoints are an FFT middle partial product (``u_fft.g_product[6].u_cmul.re_im_middle_q``, +15.65 ps), the search's final add (``u_search.g_product[0].imag_q``, +31.72 ps and +41.39 ps), the capture's ``expected_high_q`` (+39.54 ps) and another FFT middle product (+42.60 ps). The search's partial products end at +45.66 ps. Before the code split the figures were -5.38 ps and +0.31 ps (346,697 cells, 204,155 µm²)
     - ``make synth-unit UNIT=bz_acq``
   * - Acquisition search alone, with each lane's copies of the product and power shifts and of the rounding term
     - -413.05 ps worst setup slack after synthesis and -387.13 ps after the repair (174,999 cells, 45,608 µm²), RTL of commit f78ce37. Every failing path starts at an input port, to which the unit budget adds 40% of the period: ``post_data_i`` into the power squares, ``bin_step_i`` into ``rate_q`` and ``load_index_i`` into the phase products. Inside the acquisition unit these ports are registers. Between registers the worst endpoints are the accumulator write data (+121.55 ps), the low sums (+123.71 ps), the final add (+132.02 ps) and the partial products (+135.10 ps). Before the copies the unit gave -518.76 ps, every failing path from the ``prod_shift_i`` port through the rounding term's shift into the low sums
     - ``make synth-unit UNIT=bz_acq_search``

The acquisition unit meets 600 MHz straight after synthesis. The search's
complex product now splits its code operand like the FFT multiplier, into a
signed high part and two unsigned 6-bit parts, with the same latency. Its
worst path moved from the partial products (-5.38 ps) to the three-term add
behind them (+31.72 ps). The unit's worst path was then the FFT
multiplier's 18 x 7 middle product. The multiplier now splits its twiddle
operand into six 3-bit digits, and the capture, peak and handoff changes
above target the paths that failed at the top. The acquisition unit row
still gives the run before these changes, because its synthesis on them
had not finished.

In this flow the final add of each product is mapped as a ripple carry
chain (the worst multiplier path ends in 12 majority gates in a row), so
the width of a product, and not only its number of rows, sets its delay.

Whole block and small top
-------------------------

.. list-table::
   :header-rows: 1

   * - Top at 600 MHz, slow corner
     - Result
     - Measured by
   * - Whole block, every unit wired in, RTL of commit f78ce37
     - -164.47 ps worst setup slack and TNS -248,364 ps straight after synthesis (3,246 failing endpoints), and -152.37 ps and TNS -52,937 ps after the floorplan's repair (1,714 failing endpoints). 1,338,831 cells, 399,836 µm², 215 macros. Worst hold with ideal clocks -2.28 ps (the FFT address copies, Macro pins)
     - ``make synth``
   * - Small configuration's top
     - -215.13 ps worst setup slack after the floorplan's repair (TNS -23,914 ps, 1,110 failing endpoints, from -216.77 ps and 3,235 endpoints after synthesis; 915,876 cells, 129,050 µm², 2 macros), RTL before the capture and block former fixes
     - ``make synth-unit UNIT=bz_gnss_small``

The whole-block run above is on commit f78ce37, which holds every RTL
change of this release. Later commits add only two cover points to the
sample input, which synthesis removes, and comments. It ran on four threads
beside a layout and simulation jobs. Yosys took 1 h 8 min (ABC alone 34
minutes, 6.0 GB peak), the repair 33 minutes and the whole target 1 h 44
min. A second run on commit caa2cdb, with the cover points, gave the same
netlist size and the same figures straight after synthesis (-164.47 ps,
TNS -248,364.05 ps). Its repair was stopped before it ended.

The figure depends on one path more than on any unit's own margin. The
flow hands ABC the clock period with ``-D``, but Yosys puts that target
only into its own default scripts, and the flow's speed script has no
place for it. So ABC maps for the least delay it can reach on the worst
path of the whole netlist, and its area recovery then lets every other path
grow up to that delay. The longest path decides how slow all the others may
become. Before this release the search took its product shift and rounding
term straight from the acquisition's configuration register: a 5-bit
decrement and a decode into the 33-bit rounding term, fanned out to the 16
low sums, and the shift amount fanned out to 16 barrel shifters. How ABC
mapped that decode and its fanout moved with any change to the netlist.
Commit 1be8dfe gave -139.17 ps after the repair and commit f12cbd5, whose
RTL differs only in the sample input, -290.19 ps, with the worst path on
this decode in both and failures spread to units that meet timing alone.
Each search lane now keeps registered copies of the shifts and of the
rounding term (Units alone, acquisition search), so the decode no longer
sits on a path.

The failing endpoints now end within about 25 ps of each other in several
units, which fits that reading. They were read from the run's netlist
straight after synthesis with one path per endpoint, and their count and
TNS equal the flow's own report. The repair writes no netlist, so there is
no table after it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Failing endpoints
     - Worst setup slack
     - Worst path
   * - loop lock stage
     - 54
     - -164.47 ps
     - the C/N0 window's ``long_low_q`` into the ratio ``ratio_v_q``, 36 stages of AO, OA and OR gates
   * - acquisition search
     - 2,629
     - -162.31 ps
     - a lane's copy of the rounding term into its low sum ``real_low_q``. 2,075 of the endpoints are the accumulator banks' write data, from the period flag ``capture_period_o`` through a buffer tree (-136.1 ps)
   * - integration power and dump
     - 32
     - -153.55 ps
     - a square ``square_i_q`` through the power add into ``word_q`` and into the dump record
   * - acquisition peak
     - 7
     - -144.49 ps
     - ``sum_step_q`` into ``sum_low_q``, a chain of 22 majority gates
   * - loop filter
     - 57
     - -140.2 ps
     - the aid multiplier's ``high_part_q``
   * - record DMA registers
     - 349
     - -113.5 ps
     - the register decode into ``ring_rd_ptr_o``
   * - correlator slices, FFT, DC removal, loop front, synchronizer, reported indices, integration channel and accumulator, capture, scheduler, handoff
     - 126
     - -89.4 to -8.1 ps
     - the carrier NCO's ``wraps_next_s2_q``, a multiplier's ``product_o``, ``estimate_q_q``, the divider's ``rem_q``, ``status_q``, ``carry_q``, ``chip_index_o``, an accumulator RAM address, ``expected_high_q``, ``due_q``, ``high_q``

The repair sized 416 cells up and swapped pins on 965, and it left the
search's low sum as the worst endpoint (-152.37 ps). The best figure before
this release was -134.60 ps after the repair, on commit 21c9a40.

Macro pins
----------

The single-port RAM wrapper (``bz_ram_sp``) with ``RegisterInputs`` set
takes each access a cycle early and holds the final access register itself,
one copy per macro, so that no macro pin hangs on a net shared with other
macros. The copies carry a ``keep`` attribute on their ``always_ff``,
because synthesis would otherwise merge equal flops (on the signal
declaration the attribute is not honoured). The enable and write copies,
and the access and row registers of the read mux, take the asynchronous
reset, so no macro sees a random enable or write on the first edge after
power-on. The address and data copies have no reset.

With the reset in place, ``make synth-unit UNIT=bz_acq_fft`` (RTL of commit
040817b) still keeps one enable and one write flop per macro. Each of the 16
buffer macros has its ``ce_in`` and ``we_in`` on a net of its own, each
driven through an inverter by an asynchronous-reset flop
(``DFFASRHQNx1``). The enable copy is merged with the wrapper's own access
register, which is the same flop because every FFT wrapper holds one macro.
The unit gives +232.03 ps worst setup slack straight after synthesis and
after the repair (112,818 cells, 68,718 µm² with 16 macros). Its worst hold
slack with ideal clocks is -2.28 ps, from the address copies into the
macros' ``addr_in``, whose 50 ps hold time exceeds the copy's clock-to-output
delay at the fast corner. A layout's hold repair puts a buffer on those
nets, and the address copies are unchanged by the reset. The search banks and the FFT
buffers use it, the capture banks hold their own copy of the write
registers per bank, and the context store is
split into four groups of three macros, each with its own slot and enable
copies. Assertions check every cycle that the early access equals the one
it replaces. The capture banks' read address still comes from the FFT's
read index register, which drives all eight capture macros and two code
macros, and the context store's write enable still reaches all twelve
macros. The loader payload, the integration accumulators, the loop
processor, the measurement buffer and the synchronizer state keep one
register per access, because their units met 600 MHz alone.

The 1R1W wrapper (``bz_ram_1r1w``) has a ``RegisterWrite`` option for the
host's channel shadows, whose write address and data come from the APB
decode in the same cycle. The wrapper registers the write itself, one enable,
address and data copy per macro, with the same ``keep`` and reset rules as
above. The data copies leave out the padding bits of the last column. The
write reaches the macro a cycle late, so a read of that word in the next
cycle would return the old word. The wrapper compares that read's address
with the registered write and returns the registered data instead, which
keeps the timing that callers see. The flop build of the wrapper does the
same with one register. A reset clears the enable copies, so a write made
in the cycle before a reset is dropped. The host does not notice, because
after a reset every channel's shadows read as 0 until its first write
zeroes them again. In ``make synth-unit UNIT=bz_host`` the twelve
shadow macros each have ``wen_in`` on a net of its own, and the netlist
holds 12 enable, 84 address and 384 data copy flops.

Layout
------

The small configuration's top is 915,876 cells after synthesis, far past
what routes here (about 30,000 cells an hour, and 60,000 cells take 18 GB),
so we lay out one unit at a time. Each unit has a flow top in ``syn/`` that
builds it at the small configuration, with packed ports in place of the
unit's unpacked arrays.
``make pnr PNR_DESIGN=<top>`` runs the flow to the end with ``syn/config.mk``
and ``syn/unit.sdc``, then ``syn/pnr_report.tcl`` reads the routed design
with its extracted parasitics and ``scripts/pnr_check.py`` checks it. The
check fails on a missing report or figure, a line it cannot parse, a router
DRC violation, an unrouted net, or negative setup or hold slack at the slow
(WC) or fast (BC) corner. An infinite slack means that nothing was timed and
also fails. The router's DRC report is empty when routing ends clean, so its
count must equal the last violation count in the routing log. The report also prints the worst paths of each
clock crossing. ``make gates`` is not part of ``make pnr``, because it reads
the small top's synthesized netlist and not a layout.

.. list-table::
   :header-rows: 1

   * - Flow top
     - Contents
     - After synthesis at 600 MHz, slow corner
   * - ``bz_dma_small``
     - record DMA
     - 29,812 cells
   * - ``bz_sample_in_small``
     - sample input and both reset synchronizers
     - 14,933 cells, 2,150 µm², no macro, +361.71 ps worst setup slack and +30.83 ps hold slack, on the RTL before the epoch timer's held period
   * - ``bz_meas_small``
     - measurement latch
     - 12,311 cells, 1,833 µm², no macro, +418.13 ps worst setup slack and +37.51 ps hold slack
   * - ``bz_sync_small``
     - synchronizer
     - 32,799 cells, 5,121 µm², no macro, +358.58 ps worst setup slack and +30.83 ps hold slack
   * - ``bz_host_small``
     - host register file, channel windows and handoff
     - 21,421 cells, 2,907 µm², no macro, +40.50 ps worst setup slack and +35.77 ps hold slack. Before the handoff ready was taken off the setup phase: -61.71 ps

The synthesis figures come from ``make synth-unit UNIT=<top>``, with ideal
clocks. At the small configuration only the record DMA's flow top holds
memory macros (two, for its dump records).

Two clocks
~~~~~~~~~~

The sample input is the only unit with two clocks. ``syn/unit.sdc`` adds the
sample clock at 75 MHz (13,333 ps) when the design has a ``sample_clk_i``
port, and gives the sample ports the budget of the top-level constraints.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - core inputs
     - ``clk``
     - 40% of the period
     - 25% of the period
   * - core outputs
     - ``clk``
     - 40% of the period
     - 2% of the period
   * - ``sample_valid_i``, ``sample_i_i``, ``sample_q_i``, ``epoch_i``
     - ``sample_clk``
     - 40% of the period
     - 2% of the period
   * - ``epoch_o``
     - ``sample_clk``
     - 40% of the period
     - 1% of the period
   * - ``rst_ni``, ``sample_rst_ni``
     - own clock
     - 40% of the period
     - 5% and 2% of the period, not timed

Every path between the clocks has a maximum delay of one core period with
the clock latency left out, which is the OpenSTA form of a data-path-only
limit, and no hold check. The crossings are the Gray pointers and the clear
handshake of the sample FIFO, the pulse synchronizer levels and the control
levels (each into the first stage of a ``bz_cdc_sync``), the FIFO storage
through the read multiplexer, and the timer period into the epoch timer's
held period. The SDC gives the reason for the limit. The flow top holds the
two ``bz_rst_sync`` instances of the top level, so the raw reset pins reach only
their asynchronous clears and are not timed, while the release from their
last stage is timed as recovery and removal in its own domain. In the
synthesis of the table above, on the RTL before the held period, the worst
crossing was the timer period into ``timer_count_q`` (+361.71 ps of the
1,667 ps limit), and the FIFO storage into ``read_entry_q`` had +1,386.80
ps. The layouts below give the crossing into the held period.

Host register file
~~~~~~~~~~~~~~~~~~

The host used to miss timing as a unit because ``handoff_ready_o`` followed
the APB setup phase in the same cycle. The channel window's idle term held
``address_decode``, which comes from ``PADDR`` through the host's window
select, and the unit constraints leave such a port-to-port path 20% of the
period (-61.71 ps). The ready now looks only at the window's registered
state. A host access whose setup phase falls in the cycle of a take is still
served first, because the window holds the handoff's shadow reads and the
channel's write lock until that access ends (Acquisition, Handoff into the
command path, and ``window_handoff write_at_take``).

With that change ``make synth-unit UNIT=bz_host_small`` gives +40.50 ps
worst setup slack and +35.77 ps hold slack straight after synthesis,
unchanged by the floorplan's repair (21,421 cells, 2,906.77 µm², RTL of
commit 56f4679). The worst paths are now the APB requests that the host
forwards to the acquisition and measurement units (``acq_apb_req_o`` and
``meas_apb_req_o``, +40.50 ps), which are gated by the window select in the
same cycle, and ``handoff_ready_o`` has +131.13 ps.

Runs
~~~~

The record DMA, the sample input, the measurement latch and the synchronizer
pass the check of ``make pnr``. The host register file routes clean on both
attempts but fails setup at the slow corner, by 8.95 ps on the second. Cells leave out fillers and tap cells.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``bz_dma_small``
     - ``bz_sample_in_small``
     - ``bz_meas_small``
     - ``bz_sync_small``
     - ``bz_host_small``
   * - Cells
     - 31,259
     - 18,126
     - 13,317
     - 39,025
     - 23,286
   * - Area
     - 4,973.8 µm²
     - 2,432.3 µm²
     - 1,984.1 µm²
     - 5,639.4 µm²
     - 3,144.9 µm²
   * - Macros
     - 2
     - 0
     - 0
     - 0
     - 0
   * - Worst setup slack, WC and BC
     - +79.54 ps and +526.68 ps
     - +472.91 ps and +756.75 ps
     - +158.54 ps and +577.15 ps
     - +286.79 ps and +764.28 ps
     - -56.76 ps and +143.10 ps
   * - Worst hold slack, WC and BC
     - +83.47 ps and +21.26 ps
     - +58.85 ps and +25.57 ps
     - +82.33 ps and +38.44 ps
     - +47.40 ps and +15.94 ps
     - +79.94 ps and +35.60 ps
   * - Router DRC violations
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Unrouted nets
     - 0
     - 0
     - 0
     - 0
     - 0
   * - Detailed routing
     - 48 min, 11.1 GB, violations 8,569, 909, 620, 17 and 0
     - 16 min, 6.0 GB, violations 3,687, 150, 62, 3 and 0
     - 9 min, 5.4 GB, violations 2,533, 194, 70 and 0
     - 82 min, 12.1 GB, violations 9,339, 661, 334, 9, 1, 1 and 0
     - 29 min, 7.4 GB, violations 6,223, 796, 535, 7 and 0
   * - Wall time of the flow
     - 1 h 30 min
     - 25 min
     - 17 min
     - 2 h 10 min
     - 43 min, 7.6 GB peak

The record DMA and the measurement latch ran on four threads while other
jobs shared the machine. The synchronizer ran on three threads beside the whole block's synthesis and
up to seven other jobs, from the RTL of commit 9d8b136. The sample input
was laid out on three threads from the RTL of commit f78ce37, which holds
every change of this release to the unit, beside the whole block's
synthesis and simulation jobs. Later commits add only two cover points to
its RTL, which synthesis removes. Its worst setup path at the slow corner
runs from the blanker's output entry into the block former's epoch count
(+472.91 ps), and the crossing of the host's period into the held period
(``period_q``, from the ``cfg_i`` port) has +926.82 ps of its 1,667 ps
limit. The measurement
latch's worst setup path runs from the read address of its output buffer to
``meas_beat_o``.

Four layouts of ``bz_dma_small`` were run:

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
   * - Fourth
     - a quarter period
     - routed clean with the figures above and 152,871 µm of wire. Global routing again gave +29.42 ps of setup slack

The host register file was laid out once, with
``make pnr PNR_DESIGN=bz_host_small``, on two threads beside two syntheses, from the RTL of commit 21c9a40.
It routes with no DRC violation and no unrouted net, but misses setup at
the slow corner by 56.76 ps on the APB request that the host forwards to
the acquisition unit (``apb_req_i`` to ``acq_apb_req_o``). That path runs
from a block input to a block output through the window select's address
decode, so the unit constraints leave it 20% of the period (333 ps), and it
took 390 ps after routing against +40.50 ps of slack after synthesis. The
forwarded requests to the acquisition and measurement units must be
registered (or their select taken from registered state) before this
layout can pass. The host now registers them (Units alone).

A second layout ran on the RTL of commit 5ae37d6, with the forwarded
requests registered in the host, on three and then four threads beside a
whole-block synthesis and the CI run. Its detailed routing was killed once
by the out-of-memory killer (8.2 GB) and was resumed from global routing.
It routes with no DRC violation and no unrouted net (23,322 cells,
3,187 µm², no macro), has +78.57 ps and +35.25 ps of hold slack at the slow
and fast corners and +182.27 ps of setup slack at the fast corner, but
misses setup at the slow corner by 8.95 ps, so ``make pnr`` fails. The
failing path was not read from the report before this was written. After
two attempts the host layout is listed as a miss with this figure.

Gate-level netlist
------------------

``make gates`` (Gate-level check in the test plan) runs the small top's
netlist straight after synthesis, not a routed one, because only units are
laid out. The last run used a netlist synthesized from commit 21c9a40, which
holds the handoff unit, the C/N0 bit windows, the long-dump C/N0 path and
the reset RAM copies (the flow's synthesis step of ``bz_gnss_small``, 35
minutes). It passed: every control output (``irq_o``, ``irq_meas_o``,
``epoch_o``, ``PREADY``, ``PSLVERR``, the AXI valids and ``bready``,
``rready``) was known at all 102 core edges checked from the second cycle of
reset on, every enable of the small top's two record macros was known at
all 416 edges checked from the first edge after the reset was applied, the
identification and ring registers read and wrote through APB with the
expected values and errors, and the sample FIFO opened. Icarus took 2 min
36 s and 10 GB. The search's operand split, the registered host forwards
and shadow writes, the pattern holding register, the power RAM's per-macro
registers and the other timing changes of the Units alone table came after
this netlist, and the run has not been repeated on them.
