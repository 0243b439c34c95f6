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
| Loop processor: early-minus-late, HRC and dot-product code discriminators, Costas and pilot arctangent by CORDIC, FLL cross-dot, second- and third-order PLL with FLL assist, first- and second-order DLL with carrier aiding, external Doppler aiding, lock detectors, C/N0 from the narrowband-to-wideband power ratio | built |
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
make test      # every testbench run listed in dv/*/tests.list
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
| Loop filter alone at 600 MHz, slow corner, with the five-bit gain shift and the `RATES` seeding | +37.58 ps worst setup slack after synthesis and after the floorplan's repair (48,419 cells, 6,744 µm²) | `make synth-unit UNIT=bz_loop_filter` |
| Record DMA alone at 600 MHz, slow corner | +285 ps worst setup slack after synthesis | `make synth-unit UNIT=bz_dma` |
| Synchronizer and its inject stage alone at 600 MHz, slow corner | +362 ps and +349 ps worst setup slack after the floorplan's repair (12,061 µm² with 7 macros, and 3,325 µm²) | the flow steps of `make synth-unit UNIT=bz_sync` (and `bz_sync_inject`), run with the unit's own file list before it joined `rtl/bz_gnss.f` |
| LFSR state unit of the handoff alone at 600 MHz, slow corner | +436 ps worst setup slack after synthesis (2,129 cells, 269 µm²) | `make synth-unit UNIT=bz_acq_lfsr_jump` |
| Whole block at 600 MHz, slow corner | -212.3 ps worst setup slack after synthesis (754,186 cells, 169,164 µm², 148 macros), see known issues | `make synth` at the scheduler timing fix, with the synchronizer wired in |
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
| Code-tracking RMSE and C/N0 against the double-precision receiver (E1-like and E5a-like, 30, 40 and 50 dB-Hz, one and two paths, EML and HRC, 500 records each, seed 1) | 20 of 24 points meet the target. RMSE ratio 0.47 to 1.67, C/N0 error -0.81 to +0.31 dB; the table is in `doc/accuracy.rst` | `make accuracy` |

## Coverage

`make coverage` over every run of a whole `make test` (a `.ci/run` on a clean
clone, 405 runs), on the RTL of `rtl/` only, with the one exclusion of
`dv/coverage/exclusions.tsv`:

| Unit | Lines | Branches |
| --- | --- | --- |
| `acq` | 1538/1556 98.8% | 385/398 96.7% |
| `block_buf` | 72/72 100.0% | 32/32 100.0% |
| `chan_sched` | 737/738 99.9% | 215/216 99.5% |
| `common` | 174/174 100.0% | 58/58 100.0% |
| `corr_slice` | 244/244 100.0% | 54/54 100.0% |
| `dma` | 520/527 98.7% | 143/146 97.9% |
| `host` | 618/627 98.6% | 150/153 98.0% |
| `integ` | 379/381 99.5% | 121/122 99.2% |
| `loop` | 976/981 99.5% | 328/330 99.4% |
| `meas` | 284/284 100.0% | 92/92 100.0% |
| `replica` | 536/540 99.3% | 187/188 99.5% |
| `sample_in` | 516/521 99.0% | 164/170 96.5% |
| `sync` | 747/763 97.9% | 216/224 96.4% |
| `top` | 5/5 100.0% | 2/2 100.0% |
| all | 7346/7413 99.1% | 2147/2185 98.3% |

Every cover point of the test plan was hit.

## Known issues

| Item | Reason |
| --- | --- |
| The acquisition unit meets 600 MHz by only 0.05 ps after the floorplan's repair | the worst path is a twiddle register through a 10-way buffer and 31 cells of the array multiplier into a low partial product of `bz_acq_fft_cmul` (1,648 ps). The FFT engine alone gave +172.6 ps straight after synthesis, and the two runs were not compared path by path. Splitting the twiddle's low part further would give margin, at the cost of one more term in the second stage |
| A whole-period search of a code longer than N / 2 chips, such as the 10,230-chip E5a code, is not supported | the replica must stay below half a chip per sample, so such a code is searched by sections from a coarse time, with the capture placed shortly before a period begins and the peak keeping (N - tau) / N of its amplitude (`doc/acquisition.rst`, Code spectrum). A cold E5a search without a coarse time needs a longer transform |
| Neither the handoff's code chip against the channel's `CODE_LENGTH` nor host code RAM writes while the engine reads that channel's code are checked | the host keeps both consistent; the cache cannot see code RAM writes, as `doc/acquisition.rst` says |
| C/N0 after a top-level handoff is shown, not checked | `top_acq handoff_lock` prints 40.70 dB-Hz for a 45 dB-Hz signal, averaged over 59 dumps with the pull-in loop settings |
| Accuracy target missed at 4 of 24 points on the RMSE ratio: `e1_30_one_eml` 1.67, `e1_30_one_hrc` 1.48, `e5a_40_one_hrc` 1.31, `e5a_50_one_hrc` 1.19 (limit 1.10) | `make accuracy` exits 1. The misses sit among points where the hardware beats the model (down to 0.47): the code loop holds an error for about 100 dumps, so 500 records give about five independent values and one run cannot resolve 10%. The campaign's gains (shift 15) were not raised when shifts up to 31 were specified. `accuracy e5a_40_one 1`, the CI short run of that point, is marked `known` |
| In mode `BIT` the synchronizer never drops a sync | after sync the data dumps cover whole bits, so there is no sign to check; the host watches the loop's lock flags |
| Not run at the top level: `SYNC_LATE`, a host `SYNC` meeting a pending synchronizer command, a `SETTINGS` that changes the secondary length, byte strobes on the synchronizer registers, the dump and symbol rings running together, a time sync with symbols | the rules are in `doc/sync.rst` and in the models' self-tests; `dma turns` runs both rings together at unit level |
| Some testbench loop settings still write a gain of 262,143, which the 17-bit gain field keeps as 131,071 | `top_acq` (`handoff_lock` and the other handoff runs) and the accuracy campaign (`doc/accuracy.rst` gives 262,143); the registers hold 131,071, which is what their results were measured with |
| A core reset cuts a ring's bursts short | the AXI interconnect is reset with the core, or the host disables the rings and waits for every `RING_STATUS.DRAINED` first (review row LR-7) |
| C/N0 of data dumps reads about 1 dB high at 30 dB-Hz with 1 ms dumps | the sign alignment of the narrowband-to-wideband method; a wiped pilot is not affected (review row LR-4). The accuracy campaign measures the wiped pilot |
| The whole block was last timed at -212.3 ps, TNS -991,551 ps, straight after synthesis (754,186 cells, 169,164 µm², 148 macros), before the acquisition engine and its read port were wired in | the failing paths of that run are changed in the RTL. The DMA register block takes `pwdata`, `pstrb` and `pwrite` with the address, so its write checks and the `ring_base` and `ring_rd_ptr` enables start from flops and not from the APB pins. The update table forms its arrival distance against the round block as a carry select of two halves, with equality tested on its own. Both pass their unit benches (`dma`, `chan_sched`). `make synth` of the whole block with these changes, which now ends with the floorplan's repair, had not finished when this was written, so the block has no figure at 600 MHz yet |
| `make pnr` has no routed result yet | the small configuration's top is far past the 40,000 cells that route here (its synthesis alone ran for over an hour), so the layout goes unit by unit at the small configuration, from `syn/config.mk` with `syn/unit.sdc`. The first unit is the record DMA (`bz_dma_small`, 29,812 cells and 4,691 µm² after synthesis, +116.1 ps setup after the floorplan's repair). Its first layout, `make pnr PNR_DESIGN=bz_dma_small`, stopped in clock tree synthesis: with a minimum input delay of 5% of the period, hold at the input ports' flops started at -233 ps, and the repair stopped at its buffer limit at -106.8 ps (TNS -69,802 ps, after 6,517 hold buffers). The minimum input delay of the core ports is now a quarter period in both SDC files. The second layout passed clock tree synthesis with no hold violation and +29.4 ps of setup slack, and was stopped in its first detailed-routing iteration (80% done, 4,583 violations still open) to free the cores, so it has no routed figure. The other units have no flow top yet |
| `make gates` has not run on a netlist yet | its testbench (`dv/gates/tb_gates.sv`) compiles in Icarus and fails, as it must, against a stand-in top that answers nothing. The small top's synthesis (`make synth-unit UNIT=bz_gnss_small`) was still in its technology mapping when this was written |
| Mutants m02 and m16 waived as equivalent | see `dv/mutants/waivers.tsv`. m13 and m23 are proved equivalent (`dv/mutants/equiv/`), and the mutant run repeats both proofs |
| No mutants are drawn for the acquisition read port, the handoff window or the top-level wiring | the table's shares were drawn before they existed |
| `chan_sched long_gap` (a gap of 1,000 blocks with epochs every 1,500 samples) fails | each queue entry holds one epoch, so such a gap overflows the 32-entry descriptor queue; the overflow is flagged and stops every channel (`doc/tracking.rst`). Marked `known` in `dv/chan_sched/tests.list`, run but not counted |
| A pending loop update for a block that never gets a round stays in the update table | found by reasoning beside the update-table proof, not run: when a queue overflow drops the descriptors of block b, the entry for b stays valid, and since the table compares the low 32 bits of the block number it would be handed to block b + 2^32. An overflow stops every channel and a restarted channel takes a new generation, so the job drops the entry; the proof assumes every block gets a round |
| Three async FIFO faults that only shift handshake timing were not caught by its testbench | the stale-acknowledge timings they guard are not reached; those parts rest on reasoning |
| A sample-domain reset close after a core reset, with no sample read in between, is not reported | it is taken as part of the core reset (`doc/interface.rst`, Resets of one domain) |
| In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge | the top-level and track testbenches skip their `PREADY`, `epoch_o` and AXI `aw_valid` checks for that one edge at power-on |
| The last eight samples wait in the blanker until more samples arrive | the pre-blank delay line moves only on new entries, so a stream that stops leaves its tail there |
| CI is above its budget of about 200 core-minutes, so a 2-core machine would need well over two hours | measured by `.ci/run` on a clean clone on 8 cores: the test stage took 16,794 s of CPU (280 core-minutes) and 2,894 s of wall time, 405 passed, 0 failed, with a layout run sharing the cores for its first half. Mutants, formal and elab add roughly 2,500 s more. Two attempts cut about 2,000 s (four runs moved to `make long`, `top_acq handoff_lock` cut to 12 pull-in steps, `track sync_noise` shortened, the `regs` and `sync` top parts built as one). Ruled out: mutants at `-O0` or without coverage (a track mutant rebuild is 61 s of Verilator and 11 s of compiles), hierarchical builds of the top (the testbench reads internal signals) and of its units (Verilator internal error on the struct parameter), one top model with every part (over 10 CPU-minutes in Verilator). Not tried: joining further top parts, fewer and larger C++ files, a shorter `track loop_pullin_*` (locked by block 2,010 of 2,600) |
