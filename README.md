# Batz-GNSS

Batz-GNSS is a 48-channel GNSS acquisition and tracking baseband for one band
(L1/E1 or L5/E5a), written in SystemVerilog for ASAP7 at a 600 MHz core clock.
It takes 4-bit complex samples at up to 75 Msps, closes the code and carrier
loops in hardware on a fixed slot schedule, and latches every channel's
measurements on one sample. An FFT acquisition engine searches a snapshot
of the sample stream over code phase and Doppler and can start a tracking
channel on what it finds. Two instances share an epoch net so that both
latch the same sample.

This release contains the front end, the tracking core (scheduler, replica
generators, four correlator slices, integration and dump), the loop
processor that closes every channel's carrier and code loops, the
secondary-code and bit synchronizer that aligns each channel and turns its
data into soft symbols, the measurement latch, the record DMA that writes
dump, symbol and measurement records to memory, the FFT acquisition engine
with its handoff into tracking, and the register file.

```
 sample_clk_i domain              clk_i domain (600 MHz)
+---------------------+   +-----------------------------------------------+
| bz_si_write         |   | bz_si_agc -> bz_si_dc -> bz_si_blank ->       |
|  input registers    |   |   bz_si_block_form (index, time base, epochs) |
|  epoch marks, timer |==>|        |                        |             |
|  drop and gap count |   |        v beats, descriptors     v beats       |
+---------------------+   |   bz_block_buf (8 x 64 samples)   bz_acq      |
   bz_async_fifo (16)     |        |                                      |
                          |        v samples, two per cycle               |
                          |   bz_chan_sched -> jobs -> 4 x bz_corr_slice |
                          |     ^ rate updates   (bz_replica each)       |
                          |     |                 | partial sums, latches |
                          |     |  partial sums -> bz_sync_inject         |
                          |     |  (sync commands)    |    ^              |
                          |     |                     v    |              |
                          |   bz_loop_proc <- dumps <- bz_integ           |
                          |     | lock, C/N0      |      \-> bz_sync      |
                          |     v                 |          | symbols    |
                          |   bz_meas (records) --+--> bz_dma (3 rings)   |
 APB4 ------------------->| bz_host: registers, windows, irq_o, irq_meas_o|
 AXI4 (writes) <----------|   <- bz_dma                                   |
                          +-----------------------------------------------+
```

## Features

| Feature | State |
| --- | --- |
| Sample port, 4-bit I and Q with valid, up to 75 Msps | built |
| 16-entry async FIFO, overflow counted as gap entries, index kept true | built |
| Reset of either clock domain alone, with a clear handshake on both pointer sets | built |
| DC removal, pulse blanking with pre-blank and hold, AGC histogram | built |
| 64-bit sample counter, time base with armed time sync | built |
| Epoch strobe in and out, epoch timer, sync epoch sent on command | built |
| 64-sample blocks, descriptors, ring of eight blocks with lost-block policy | built |
| Scheduler: 12 slots of 32 cycles per slice, rounds within 420 cycles, commands at a target block, pending updates, coasting, 32-entry descriptor queue | built |
| Replica: 32-bit carrier NCO, 40-bit code NCO, 8,192-chip code RAM per channel, LFSR pairs, subcarrier patterns, taps in 1/32 chip | built |
| Four correlator slices, nine complex taps at two samples per cycle, epoch capture | built |
| Integration and dump: per-component lengths and secondary codes, dump records | built |
| Loop processor: early-minus-late, HRC and dot-product code discriminators, Costas and pilot arctangent by CORDIC, FLL cross-dot, second- and third-order PLL with FLL assist, first- and second-order DLL with carrier aiding, external Doppler aiding, lock detectors, C/N0 from the narrowband-to-wideband power ratio, with windows kept inside data bits after bit sync (`LOOP_CTRL.CN0_BIT`) | built |
| Every rate update applied at exactly 128 samples after the end of its integration | built |
| Measurement latch: every channel's NCO state, lock flags and C/N0 at the epoch sample in one record | built |
| Record DMA: dump, symbol and measurement rings over a 128-bit AXI4 manager, bursts of up to 16 beats, four outstanding, drops counted and never stalling tracking | built |
| APB4 register file, channel shadows and windows, byte strobes, sticky interrupts, C register header (`sw/bz_gnss_regs.h`) | built for the units above |
| Secondary-code synchronizer: pilot sign history against a pattern of up to 128 chips in either polarity with tolerated mismatches and confirmations, automatic sync and unsync through the partial-sum path, loss of sync with status and interrupt | built |
| Data-only bit synchronizer (GPS C/A-like, no pilot): sign changes counted at each offset within a bit, winner against the runner-up | built |
| Soft symbols: data prompts summed over a symbol, rotated by quarter turns, written to ring 2 | built |
| FFT acquisition: decimated capture, radix-4 FFT at two butterflies per cycle, two-entry code-spectrum cache, Doppler bins by bin rotation and fine pre-rotation, non-coherent accumulation, top-four peaks with exclusion window and pass test, handoff arithmetic | built |
| Acquisition code read port into the slices' code RAM, at the lowest priority | built |
| Handoff: a passed search starts a tracking channel through the channel window and the scheduler's command path, landing at a block boundary mid-round. The window forms the LFSR states of the `START` from the channel's shadows by a jump-ahead, and `ABORT` ends a handoff in every state | built |

The ports, registers and records are specified in `doc/interface.rst`, the
tracking core's registers, commands and arithmetic in `doc/tracking.rst`,
the loop processor's in `doc/loops.rst`, the measurement and dump records
and their rings in `doc/records.rst`, the synchronizer and its symbols in
`doc/sync.rst`, the acquisition engine in `doc/acquisition.rst`, and the
accuracy campaign in `doc/accuracy.rst`.
The units and their shared rules are in `doc/architecture.rst`, the design
review table is in `doc/design_review.rst` and the tests in
`doc/test_plan.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `rtl/bz_gnss.f` lists it in compile order |
| `dv/` | testbenches, the C reference model (`dv/model`), RAM macro models, mutants |
| `doc/` | specification and design documents |
| `syn/` | OpenROAD flow set-up, constraints, report scripts, the Yosys elaboration script and the small-configuration flow tops |
| `sw/` | C register header |
| `lint/` | lint waivers (each with its reason) and the small-configuration wrapper |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3
with NumPy (the acquisition model's self-test), and for `make synth` and
`make pnr` the OpenROAD flow in `$FLOW_HOME`.

```
make lint      # Verilator -Wall and slang on each shipped configuration
make test      # every testbench run listed in dv/*/tests.list and the script checks of dv/checks.list
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make coverage  # line, branch and cover point coverage of the last make test
make formal    # SymbiYosys proofs at small sizes, see doc/test_plan.rst
make mutants   # planted faults, see dv/mutants/mutants.tsv
make long      # the runs of dv/*/long.list, at full size (outside CI)
make accuracy  # the accuracy campaign of doc/accuracy.rst (outside CI)
make acq-full  # the acquisition target on the full-size top (outside CI)
make synth     # ASAP7 synthesis and timing (outside CI)
make synth-unit UNIT=bz_chan_sched   # one unit alone, with syn/unit.sdc
make pnr       # layout of one reduced top (PNR_DESIGN), its sign-off check, then make gates
make gates     # Icarus run of the small top's synthesized netlist (outside CI)
```

`.ci/run` runs lint, test, elab, coverage, formal and the mutants of the
units whose tests pass, in that order. It prints each stage's wall time and
the CPU time of its processes (user and system), then the total CPU time,
and ends with a line `N passed, N failed`. A machine with fewer cores needs
about the total CPU time divided by its cores.

`make formal` prints one line per proof and ends with the same count line.
It fails on a failed, undecided or broken proof. All seven proofs pass,
unbounded, in 4 minutes 14 seconds on one core (250 s of CPU time, of which
`async_fifo_fill` took 151 s and `sched_queue` 85 s).

`make test` builds every bench at once on one pool of `JOBS` cores, shared
by the compile jobs and the test runs, and starts a bench's runs as soon as
that bench is built. The compiles go through ccache when it is installed,
with its store in `build/ccache`, so a mutant recompiles only the C++ files
that its fault changes. A file that holds a testbench's initial process is
compiled at `-O0`, because gcc needs many minutes for it at `-O1`. A bench
with a `parts.list` (the `top` bench) is built once per part, each model
holding only its own part's tests, which keeps that process small. Every part
compiles the whole top again, so a small group of tests shares a part with
another (`regs+sync` defines both groups). Built alone on one core, the `regs`
part took 452 s of CPU and the `sync` part 339 s, and `regs+sync` took 540 s
(191 s of it in Verilator). `top epoch_sync_two 1` passes on the joined model
(665 s of CPU on the shared machine, not compared with the `sync` model). Build and
run times go to `build/sim/times.tsv` and each run's outcome to
`build/sim/results.tsv`, and the next run starts the longest work first.

Every bench is built with Verilator's line and user coverage, and each run
writes its counts beside its log (`build/sim/<bench>/<test>_<seed>.dat`).
`make coverage` merges them and checks the RTL's lines and branches and the
test plan's cover points (`doc/test_plan.rst`, Coverage). The mutant stage
takes its unmutated runs from `build/sim/results.tsv` when no source is newer,
so it builds and runs only the mutants, from the same ccache store.

Runs that take more than a few minutes at full size and repeat a check that
CI already makes on a shorter or single-seed run are listed in
`dv/<bench>/long.list` and run from `make long`:

| Run | Time in CI before | Check that stays in CI |
| --- | --- | --- |
| `acq full 1` | 557 s | the same job path at 256 and 1,024 points (`acq bpsk`, `mid_*` and the rest) |
| `top epoch_sync_two 2` | 474 s | seed 1. Most of each run is the 65,536 samples that must pass between two time syncs, at full rate on two tops |
| `track sync_e1 2` | 284 s | seed 1 |
| `track sync_bit 3` | 336 s | seeds 1 and 2 |

One track run stops sooner after its last event, with every check and
limit kept, and was repeated with the shorter wait and passed.

| Run | Rounds before and after | What the checks still see |
| --- | --- | --- |
| `track sync_noise 1` | 2,830 and 2,230 (1,400 rounds after the sync instead of 2,000) | 269 dumps on each noise channel (at least 250), no sync command on noise, one on the side-lobe channel |

`track sync_e5a` cannot be cut the same way: 297 of its 338 dumps come before
the sync, and the run must end with at least 300. A mutant rebuild of the
track bench takes about 75 s of CPU (61 s in Verilator, 11 s of compiles, 82
of its 87 compiles taken from ccache), so building mutants at `-O0` or
without coverage would only add a full compile of each bench.

## Measured results

| Result | Value | Measured by |
| --- | --- | --- |
| Sample accepted to processed sample, 75 Msps, 600 MHz | 149 ns minimum (the blanker holds eight entries) | `make test` (`front rand_r8`) |
| Block's last sample to descriptor out of the block buffer | 1 cycle | `make test` (`front` runs) |
| Round of 48 active channels, first context read to last partial-sum record | 419 cycles (`ROUND_CYCLES_MAX`), limit 420 | `make test` (`track round_time`, `chan_sched rounds48`) |
| Dump after its channel's partial-sum record | exactly 20 + 8 (c / 12) cycles for channel c, checked for every dump (limit 64 after the slot) | `make test` (`track` runs) |
| Catch-up after a gap of 1,000 blocks, epochs 8,192 samples apart | 2,994 block times until one descriptor is queued | `make test` (`chan_sched long_gap_8192`) |
| Catch-up after an erased run of 42 blocks at the top level | 112 blocks after the last erased one | `make test` (`track long_gap`) |
| Loop processor, dump record to rate update | at most 66 cycles, limit 256 | `make test` (`loop_proc` runs, `track loop_e128_all48`) |
| Loop latency with all 48 channels dumping on the same sample | every update (576 of 576) applied at exactly 128 samples after the end of its integration, which is 1,024 cycles at 75 Msps; no late update | `make test` (`track loop_e128_all48`) |
| Closed-loop pull-in from 200 Hz and 0.3 chip at 60 dB-Hz, notional 8.4 Msps, with the pull-in gains of `doc/loops.rst` (shift 16) | phase and code lock after 2,600 blocks with 1.9 Hz and 0.005 chip left for E5a-like BPSK (seed 1) and 8.3 Hz and 0.002 chip for E1-like SinBOC(1,1) (seed 1, 1.8 Hz with seed 2), phase lock from about block 1,800 to 2,000 | `make test` (`track loop_pullin_e5a`, `loop_pullin_e1`) |
| The same pull-ins and data-only channels closed in the C models over 20 seeds | 40 of 40 E1-like and 40 of 40 E5a-like pull-ins locked (worst 12.6 Hz and 0.023 chip), 20 of 20 data-only runs with every symbol right | `make test` (`bz_loop_closed_test`) |
| Epoch sample to the measurement record's last write response, memory answering within 800 cycles | worst 2,737 cycles, limit 4,096, timed from the sample-clock edge that writes the epoch sample into the FIFO, so an upper bound | `make test` (`top meas_records`, `top meas_sync_two`) |
| Both instances latch on the same sample | identical reported epoch indices in both instances' measurement records after a time sync armed on either side of an epoch | `make test` (`top meas_sync_two`) |
| Correlator slice alone at 600 MHz, ASAP7 slow corner | +151 ps worst setup slack with the acquisition read port (67,209 cells, 16,003 µm²); the worst path is the host write's strobes to `code_write_ready_o` | `make synth-unit UNIT=bz_corr_slice` |
| Acquisition code read port | word back 2 cycles after the slice takes the read, checked exactly | `make test` (`code_port` runs) |
| Integration and dump unit alone at 600 MHz, slow corner | +122 ps worst setup slack (109,715 cells, 17,119 µm², 8 macros) | `make synth-unit UNIT=bz_integ` |
| Scheduler alone at 600 MHz, slow corner | +191.8 ps worst setup slack after synthesis, unchanged by the floorplan's repair (79,373 cells, 31,278 µm², 88 macros) | `make synth-unit UNIT=bz_chan_sched` |
| Loop lock stage and front half alone at 600 MHz, slow corner | +400 ps and +86 ps worst setup slack after the floorplan's repair, measured before the five-bit gain shift and the `RATES` seeding and not repeated since | `make synth-unit UNIT=bz_loop_lock` (and `bz_loop_front`) |
| Loop processor alone at 600 MHz, slow corner, with the five-bit gain shift, `RATES` seeding and the C/N0 bit windows | +77.12 ps worst setup slack and +22.83 ps hold slack (28,503 µm²); the worst path is in the filter's DLL multiplier | `make synth-unit UNIT=bz_loop_proc` |
| Loop filter alone at 600 MHz, slow corner, with the five-bit gain shift and the `RATES` seeding | +37.58 ps worst setup slack after synthesis and after the floorplan's repair (48,419 cells, 6,744 µm²) | `make synth-unit UNIT=bz_loop_filter` |
| Record DMA alone at 600 MHz, slow corner | +285 ps worst setup slack after synthesis | `make synth-unit UNIT=bz_dma` |
| Synchronizer and its inject stage alone at 600 MHz, slow corner | +362 ps and +349 ps worst setup slack after the floorplan's repair (12,061 µm² with 7 macros, and 3,325 µm²) | the flow steps of `make synth-unit UNIT=bz_sync` (and `bz_sync_inject`), run with the unit's own file list before it joined `rtl/bz_gnss.f` |
| LFSR state unit of the handoff alone at 600 MHz, slow corner | +436 ps worst setup slack after synthesis (2,129 cells, 269 µm²) | `make synth-unit UNIT=bz_acq_lfsr_jump` |
| Acquisition capture alone at 600 MHz, slow corner | +147.88 ps worst setup slack after synthesis (6,617 cells, 8 macros), from -49.61 ps before the local copies of the rates and the shift. The decimation add ends at +308.49 ps (from +125.96 ps) | `make synth-unit UNIT=bz_acq_capture` |
| Block former alone at 600 MHz, slow corner | +71.39 ps worst setup slack after synthesis (4,795 cells), from +50.21 ps, both on the epoch count from the entry port. The epoch offset's first stage ends at +219.07 ps, where `offset_epoch_q` had +155.82 ps | `make synth-unit UNIT=bz_si_block_form` |
| FFT complex multiplier alone at 600 MHz, slow corner | -87.13 ps worst setup slack after synthesis (9,800 cells) with the ports at the unit budget of 40% of the period, from -336.09 ps with the 9-bit split. With the ports taken as flops the unit has +514.61 ps, from +280.71 ps | `make synth-unit UNIT=bz_acq_fft_cmul` |
| FFT engine alone at 600 MHz, slow corner, with the 6-bit twiddle split and a copy of the access register per buffer macro | +206.32 ps worst setup slack after synthesis (112,256 cells, 16 macros), from +172.6 ps, on a twiddle register into a middle partial product | `make synth-unit UNIT=bz_acq_fft` |
| Whole block at 600 MHz, slow corner, every unit wired in | -976.68 ps worst setup slack and TNS -788,623 ps straight after synthesis (1,088,080 cells, 368,557 µm², 252 macros), on the unbuffered address nets of the acquisition search banks' macros, as in the unit run before its repair. The floorplan's repair of this netlist had not finished at the time of writing | `make synth` |
| Small configuration's top at 600 MHz, slow corner | -215.13 ps worst setup slack after the floorplan's repair (TNS -23,914 ps, 1,110 failing endpoints, from -216.77 ps and 3,235 endpoints after synthesis; 915,876 cells, 129,050 µm², 2 macros). The worst paths are the capture's decimation add (`dec_rate` to `decimation_q`, -215.13 ps) and the block former's epoch offset (`offset_epoch_q`, -161.58 ps) | `make synth-unit UNIT=bz_gnss_small` |
| Gate-level run of the small top's synthesized netlist in Icarus with the ASAP7 cell models, every input unknown at the start | every control output (`irq_o`, `irq_meas_o`, `epoch_o`, `PREADY`, `PSLVERR`, the AXI valids and `bready`, `rready`) known at all 102 core edges checked from the second cycle of reset on, identification and ring registers read and written through APB with the expected values and errors, the sample FIFO open | `make gates` |
| Synchronizer, dump to sync command and dump to symbol | 11 and 13 cycles, fixed and asserted in every run, limit 32 | `make test` (`track sync_*`) |
| Data-only (C/A-like) channels at 40 dB-Hz in `BIT` mode, bits of 20 periods, data-only gains of `doc/loops.rst` | every symbol gives the data bit, up to the Costas half-cycle (15 and 7 symbols with seed 1, 9 and 7 with seed 2), limit 98% | `make test` (`track sync_bit`) |
| All 48 channels syncing in one block | every channel synced on block 807, 624 symbols in ring 2, none dropped | `make test` (`track sync_all48`) |
| FFT transform of 16,384 points in the acquisition unit | 14,424 to 14,427 cycles, against 7 x 2,048 plus pipeline | `make test` (`acq fft`, `acq full`) |
| Acquisition job of 41 bins at 16,384 points, K = 4, code miss, from capture end to result | 4,780,534 cycles (`SEARCH_CYCLES`), limit 6,000,000, on the full-size top level and in the unit bench | `make acq-full`, and `acq full` in `make test` before it moved to `make long` |
| Acquisition handoff, peak result to `START` offered | 142 cycles plus one per bin from the centre, at most 162, checked exactly; the lead is at least 2,048 cycles | `make test` (`acq handoff` and other handoff runs) |
| Handoff in the channel window, take to `START` sent, with the LFSR states | 97 cycles with the read port free (80 of them for the states), checked exactly; states equal to stepping the registers in 740 unit cases and 192 window handoffs | `make test` (`acq lfsr_jump`, `window_handoff lfsr_states`) |
| `ABORT` in the handoff phase, write to `ACQ_DONE` | at most 22 cycles seen with the bench's window stand-in answering a cancel after 12 cycles, limit 48, in every state of the handoff | `make test` (`acq abort_handoff`) |
| Handoff into a tracking channel at the top level, E5a-like signal at 45 dB-Hz | `RESULT` 5, the `START` pending 103 cycles after the last slot job, so between two rounds, phase lock about 1,760 blocks after the target block; the other channels' dumps equal a reference instance's | `make test` (`top_acq handoff_lock`) |
| Handoff into an LFSR channel at the top level, E5a-like signal with 10,230-chip codes at 48 dB-Hz, 20,480 samples per period | state words equal to the tracking model's, every dump and loop update of the channel equal to the models, phase and code lock on the third dump, 1,223 blocks after the target block (seed 1) | `make test` (`top_acq handoff_lfsr`) |
| FFT engine alone at 600 MHz, slow corner | +172.6 ps worst setup slack after synthesis (about 112,000 cells, 16 macros) | the flow steps of `make synth-unit UNIT=bz_acq_fft`, run with the unit's own file list |
| Acquisition unit alone at 600 MHz, slow corner | +0.05 ps worst setup slack and no failing endpoint after the floorplan's repair (335,347 cells, 201,917 µm², 104 macros), with the capture's carry-select adds. Straight after synthesis the figure is -980.98 ps, on the unbuffered address nets of the search banks' macros, which the repair resizes. The worst path left is the FFT multiplier's low partial product from a twiddle register | `make synth-unit UNIT=bz_acq` |
| Code-tracking RMSE and C/N0 against the double-precision receiver on the same 4-bit samples: E1-like and E5a-like pilot points at 30, 40 and 50 dB-Hz, one and two paths, EML and HRC, and C/A-like data-only points with 1 ms and 20 ms dumps after bit sync, seeds 1 to 3 pooled, with a 95% interval of the ratio from independent segments | 22 of 30 points meet the target. RMSE ratio 0.75 to 1.18 where neither receiver slipped (30 dB-Hz intervals reach from 0.21 to 1.46), every interval within 0.65 to 1.14 at 40 and 50 dB-Hz. C/N0 error -1.64 to -0.15 dB, and -7.37 dB for 20 ms data dumps at 50 dB-Hz. 1 ms data-only dumps with `LOOP_CTRL.CN0_BIT` read -0.57, -0.53 and -0.43 dB. The table is in `doc/accuracy.rst` | `make accuracy` |
| Loop gain range, one-sided noise bandwidth that the gain words reach with 6 dB of gain margin and 30 degrees of phase margin, 1 and 20 ms dumps at 2, 8.4, 20 and 75 Msps | PLL up to 469 to 494 Hz on 1 ms dumps and 24.7 Hz on 20 ms dumps, FLL and DLL up to 449 to 498 Hz and 24.8 to 25.0 Hz, lowest below 0.01 Hz in every case, gain steps at most 0.0023% at the edges of the required ranges. The table is in `doc/loops.rst` | `make test` (check `gain_range`) |

## Coverage

`make coverage` over every run of a whole `make test` (a `.ci/run` on a clean
clone, 412 runs), on the RTL of `rtl/` only, with the one exclusion of
`dv/coverage/exclusions.tsv`. In that run the six `loop_front` runs stopped at
their first dump on a testbench fault (its model lacked the C/N0 bit flags),
so they gave no counts. The fault is fixed and the six runs pass, but the
table was not taken again:

| Unit | Lines | Branches |
| --- | --- | --- |
| `acq` | 1536/1554 98.8% | 385/398 96.7% |
| `block_buf` | 72/72 100.0% | 32/32 100.0% |
| `chan_sched` | 737/738 99.9% | 215/216 99.5% |
| `common` | 174/174 100.0% | 58/58 100.0% |
| `corr_slice` | 244/244 100.0% | 54/54 100.0% |
| `dma` | 520/527 98.7% | 143/146 97.9% |
| `host` | 618/627 98.6% | 150/153 98.0% |
| `integ` | 380/382 99.5% | 121/122 99.2% |
| `loop` | 991/996 99.5% | 332/334 99.4% |
| `meas` | 284/284 100.0% | 92/92 100.0% |
| `replica` | 534/538 99.3% | 187/188 99.5% |
| `sample_in` | 516/521 99.0% | 164/170 96.5% |
| `sync` | 747/763 97.9% | 216/224 96.4% |
| `top` | 5/5 100.0% | 2/2 100.0% |
| all | 7358/7425 99.1% | 2151/2189 98.3% |

Every cover point of the test plan was hit.

## Known issues

| Item | Reason |
| --- | --- |
| The acquisition unit has not been synthesized since its timing changes | its last run met 600 MHz by only 0.05 ps after the floorplan's repair, on a twiddle register through a 10-way buffer and 31 cells of the array multiplier into a low partial product of `bz_acq_fft_cmul` (1,648 ps). The multiplier now splits the twiddle into three 6-bit parts, and the search banks, FFT buffers and capture banks hold one copy of their final access register per macro, and only the FFT engine was run again (+206.32 ps after synthesis, above) |
| A whole-period search of a code longer than N / 2 chips, such as the 10,230-chip E5a code, is not supported | the replica must stay below half a chip per sample, so such a code is searched by sections from a coarse time, with the capture placed shortly before a period begins and the peak keeping (N - tau) / N of its amplitude (`doc/acquisition.rst`, Code spectrum). A cold E5a search without a coarse time needs a longer transform |
| Neither the handoff's code chip against the channel's `CODE_LENGTH` nor host code RAM writes while the engine reads that channel's code are checked | the host keeps both consistent; the cache cannot see code RAM writes, as `doc/acquisition.rst` says |
| C/N0 after a top-level handoff is shown, not checked | `top_acq handoff_lock` prints 40.70 dB-Hz for a 45 dB-Hz signal, averaged over 59 dumps with the pull-in loop settings |
| Accuracy target missed at 8 of 30 points | `make accuracy` exits 1. On C/N0: `e1_30_one_eml` -1.06 dB, `e1_30_one_hrc` -1.29 dB and `e1_40_one_hrc` -1.01 dB, where the model reads within 0.35 dB of the hardware, because the fast code loop that the ratio needs loses SinBOC(1,1) prompt power (the slow loops of the earlier campaign read -0.39 and -0.06 dB at `e1_30_one`). On the 20 ms data-only channel at 30, 40 and 50 dB-Hz (below). On the RMSE ratio, unresolved: `e5a_30_two_eml` 1.13 (interval 0.71 to 1.44) and `ca_30_one_1ms` 1.18 (0.85 to 1.44), where six segments cannot resolve 10% within the hour. No interval lies wholly above 1.10, so no fixed-point step was traced. At `e5a_30_one_hrc` the model's channel slipped in two seeds, so that point says nothing. Both CI short runs (`accuracy e1_40_two 1`, `accuracy ca_40_one 1`) pass |
| In mode `BIT` the synchronizer never drops a sync | after sync the data dumps cover whole bits, so there is no sign to check; the host watches the loop's lock flags |
| Not run at the top level: `SYNC_LATE`, a host `SYNC` meeting a pending synchronizer command, a `SETTINGS` that changes the secondary length, byte strobes on the synchronizer registers, the dump and symbol rings running together, a time sync with symbols | the rules are in `doc/sync.rst` and in the models' self-tests; `dma turns` runs both rings together at unit level |
| A core reset cuts a ring's bursts short | the AXI interconnect is reset with the core, or the host disables the rings and waits for every `RING_STATUS.DRAINED` first (review row LR-7) |
| C/N0 of 20 ms data dumps reads low at high C/N0: -1.42, -1.64 and -7.37 dB at 30, 40 and 50 dB-Hz, about 43 dB-Hz for a 50 dB-Hz signal | carrier phase jitter between dumps counts as noise in the narrowband-to-wideband method, and the double-precision receiver reads the same within 0.5 dB. A narrowband power that ignores phase on whole-bit dumps would be needed. 1 ms data dumps after a sync with `LOOP_CTRL.CN0_BIT` set are within 1 dB (review row LR-4) |
| The PLL on 20 ms dumps reaches 24.7 Hz of noise bandwidth, not the 30 Hz asked for | at 30 Hz one update per 20 ms dump gives B_L T = 0.6, a gain margin of 6.8 dB and a phase margin of 27 degrees. The limit is the update rate, not the gain fields. `gain_range --length 20 --loop PLL` in `dv/checks.list` is marked `known` |
| The block does not meet 600 MHz | `make synth` of the whole block gives -976.68 ps straight after synthesis, on the search banks' macro address nets, which the floorplan's repair fixed in the acquisition unit alone (-980.98 ps to +0.05 ps); that repair of the whole block had not ended when this was written. The small configuration's top ends its repair at -215.13 ps. Its worst paths were the capture's decimation add, a carry select of two 17-bit halves behind the parent's rate register, and the block former's epoch offset (-161.58 ps), a 32-bit subtract behind a select. The capture now adds from a local copy of the rate in four 8-bit sections, and the block former's first offset stage only holds the operands. Both units were measured alone (above), but each synthesis of a top takes one to two hours, so neither top was run again. Two runs of the whole block were made (-212.3 ps before the acquisition engine was wired in, and this one). Both top runs of this release were synthesized from the RTL before the handoff moved into `bz_host_handoff` and the C/N0 bit windows were added; the loop processor alone was synthesized after (+77.12 ps) |
| `make pnr` has no routed result | the small configuration's top is 915,876 cells after synthesis, far past the 40,000 that route here, so the layout goes unit by unit at the small configuration, from `syn/config.mk` with `syn/unit.sdc`. Only the record DMA has a flow top (`bz_dma_small`, 29,812 cells). Its first layout failed hold in clock tree synthesis (-106.8 ps after repair, with a minimum input delay of 5% of the period), and with a quarter period the second and third passed clock tree synthesis with no hold violation. After global routing the third had +29.42 ps of setup slack at the slow corner, +39.07 ps of hold slack at the fast corner, no overflow and 201,505 µm of wire. Neither reached the end of detailed routing: the second was stopped at 80% of the first iteration (4,583 violations), and the third was killed by the out-of-memory killer at 70% of its first iteration (3,165 violations, 10 GB) while a gate-level compile shared the memory. It needs the machine to itself for about two hours and 12 GB, and flow tops for the other units |
| `make gates` runs the small top's netlist straight after synthesis, not the routed one | no top is laid out (above). The netlist was synthesized from the RTL before the handoff moved into `bz_host_handoff`, the LFSR step became a package function and the C/N0 bit windows were added, and was not synthesized again |
| Mutants m02 and m16 waived as equivalent | see `dv/mutants/waivers.tsv`. m13 and m23 are proved equivalent (`dv/mutants/equiv/`), and the mutant run repeats both proofs |
| No mutants are drawn for the acquisition read port, the handoff window or the top-level wiring | the table's shares were drawn before they existed |
| `chan_sched long_gap` (a gap of 1,000 blocks with epochs every 1,500 samples) fails | each queue entry holds one epoch, so such a gap overflows the 32-entry descriptor queue; the overflow is flagged and stops every channel (`doc/tracking.rst`). Marked `known` in `dv/chan_sched/tests.list`, run but not counted |
| A pending loop update for a block that never gets a round stays in the update table | found by reasoning beside the update-table proof, not run: when a queue overflow drops the descriptors of block b, the entry for b stays valid, and since the table compares the low 32 bits of the block number it would be handed to block b + 2^32. An overflow stops every channel and a restarted channel takes a new generation, so the job drops the entry; the proof assumes every block gets a round |
| Three async FIFO faults that only shift handshake timing were not caught by its testbench | the stale-acknowledge timings they guard are not reached; those parts rest on reasoning |
| A sample-domain reset close after a core reset, with no sample read in between, is not reported | it is taken as part of the core reset (`doc/interface.rst`, Resets of one domain) |
| In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge | the top-level and track testbenches skip their `PREADY`, `epoch_o` and AXI `aw_valid` checks for that one edge at power-on |
| The last eight samples wait in the blanker until more samples arrive | the pre-blank delay line moves only on new entries, so a stream that stops leaves its tail there |
| CI is above its budget of about 200 core-minutes, so a 2-core machine would need well over two hours | measured by `.ci/run` on a clean clone on 8 cores, with a whole-block synthesis sharing the machine: 5,036 s of wall time and 22,019 s of CPU (366 core-minutes), of which the test stage took 18,683 s (3,464 s of wall time, 412 runs and checks) and the mutants 2,815 s. Earlier attempts cut about 2,000 s (four runs moved to `make long`, `top_acq handoff_lock` cut to 12 pull-in steps, `track sync_noise` shortened, the `regs` and `sync` top parts built as one). Ruled out: mutants at `-O0` or without coverage (a track mutant rebuild is 61 s of Verilator and 11 s of compiles), hierarchical builds of the top (the testbench reads internal signals) and of its units (Verilator internal error on the struct parameter), one top model with every part (over 10 CPU-minutes in Verilator). Not tried: joining further top parts, fewer and larger C++ files, a shorter `track loop_pullin_*` (locked by block 2,010 of 2,600) |
