# Batz-GNSS

Batz-GNSS is a 48-channel GNSS acquisition and tracking baseband for one band
(L1/E1 or L5/E5a), written in SystemVerilog for ASAP7 at a 600 MHz core clock.
It takes 4-bit complex samples at up to 75 Msps, closes the code and carrier
loops in hardware on a fixed slot schedule, and latches every channel's
measurements on one sample. An FFT acquisition engine searches a snapshot
of the sample stream over code phase and Doppler and can start a tracking
channel on what it finds. Two instances share an epoch net so that both
latch the same sample.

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

- Sample port for 4-bit I and Q with valid, up to 75 Msps
- 16-entry async FIFO whose overflows are counted as gap entries, so the sample index stays true
- Reset of either clock domain alone, with a clear handshake on both pointer sets
- DC removal, pulse blanking with pre-blank and hold, and an AGC histogram
- 64-bit sample counter and time base with an armed time sync
- Epoch strobe in and out, epoch timer, and a sync epoch sent on command
- 64-sample blocks with descriptors, in a ring of eight blocks with a lost-block policy
- Scheduler of 12 slots of 32 cycles per slice, rounds within 420 cycles, commands at a target block, pending updates, coasting and a 32-entry descriptor queue
- Replica with a 32-bit carrier NCO, a 40-bit code NCO, an 8,192-chip code RAM per channel, LFSR pairs, subcarrier patterns and taps in 1/32 chip
- Four correlator slices with nine complex taps at two samples per cycle and epoch capture
- Integration and dump with per-component lengths and secondary codes
- Loop processor with early-minus-late, HRC and dot-product code discriminators, Costas and pilot arctangent by CORDIC, FLL cross-dot, second- and third-order PLL with FLL assist, first- and second-order DLL with carrier aiding, external Doppler aiding and lock detectors
- C/N0 from the narrowband-to-wideband power ratio, with windows kept inside data bits after bit sync (`LOOP_CTRL.CN0_BIT`)
- Every rate update applied exactly 128 samples after the end of its integration
- Measurement latch of every channel's NCO state, lock flags and C/N0 at the epoch sample, in one record
- Record DMA of dump, symbol and measurement rings over a 128-bit AXI4 manager, with bursts of up to 16 beats, four outstanding, and drops counted without ever stalling tracking
- APB4 register file with channel shadows and windows, byte strobes, sticky interrupts and a C register header (`sw/bz_gnss_regs.h`)
- Secondary-code synchronizer matching the pilot sign history against a pattern of up to 128 chips in either polarity, with tolerated mismatches, confirmations, automatic sync and unsync, and loss of sync with status and interrupt
- Data-only bit synchronizer for GPS C/A-like signals without a pilot, counting sign changes at each offset within a bit
- Soft symbols of data prompts summed over a symbol and rotated by quarter turns, written to ring 2
- FFT acquisition with decimated capture, a radix-4 FFT at two butterflies per cycle, a two-entry code-spectrum cache, Doppler bins by bin rotation and fine pre-rotation, non-coherent accumulation, and top-four peaks with an exclusion window and a pass test
- Acquisition code read port into the slices' code RAM, at the lowest priority
- Handoff of a passed search into a tracking channel through the channel window and the scheduler's command path, with the LFSR states formed by a jump-ahead, and `ABORT` ending a handoff in every state

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, front-end registers, the whole register map and the requests that meet |
| `doc/tracking.rst` | tracking core registers, commands and arithmetic |
| `doc/loops.rst` | loop processor registers, arithmetic and gain ranges |
| `doc/records.rst` | measurement and dump records, rings and DMA registers |
| `doc/sync.rst` | synchronizer and soft symbols |
| `doc/acquisition.rst` | FFT acquisition engine and handoff |
| `doc/architecture.rst` | units and their shared rules |
| `doc/accuracy.rst` | accuracy campaign and its results |
| `doc/implementation.rst` | synthesis, timing and layout results |
| `doc/test_plan.rst` | testbenches, coverage, proofs, mutants, known gaps and CI cost |
| `doc/design_review.rst` | design review table |

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, listed in compile order by `rtl/bz_gnss.f` |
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
make pnr       # layout of one unit's flow top (PNR_DESIGN=bz_sample_in_small, ...) and its sign-off check
make gates     # Icarus run of the small top's synthesized netlist (outside CI)
```

`.ci/run` runs lint, test, elab, coverage, formal and the mutants of the
units whose tests pass, in that order, and ends with a line
`N passed, N failed`. CI runs each test once, on seed 1, except where the
seed picks the case. The other seeds and the full-length forms of the
shortened runs (`_full` names, `acq full`) are in `make long`, because they
repeat a check that CI makes on a shorter or single-seed run. The last
`.ci/run` on a clean clone on 8 cores, with other jobs on the machine for
its first half, took:

| Stage | Wall time | CPU time |
| --- | --- | --- |
| lint | 14 s | 15 s |
| test | 2,074 s | 10,554 s |
| elab | 38 s | 39 s |
| coverage | 5 s | 5 s |
| formal | 161 s | 162 s |
| mutants | 1,069 s | 3,162 s |
| all | 3,361 s | 13,937 s (232 core-minutes) |

How the tests are built and run, what moved to `make long` and why, and
what the remaining runs cost are in `doc/test_plan.rst` (CI stages and
their cost).

## Measured results

Synthesis results of the single units and the layout runs are in
`doc/implementation.rst`, the coverage table in `doc/test_plan.rst`
(Coverage) and every accuracy point in `doc/accuracy.rst`.

| Result | Value | Measured by |
| --- | --- | --- |
| Sample accepted to processed sample, 75 Msps, 600 MHz | 149 ns minimum (the blanker holds eight entries) | `make test` (`front rand_r8`) |
| Block's last sample to descriptor out of the block buffer | 1 cycle | `make test` (`front` runs) |
| Round of 48 active channels, first context read to last partial-sum record | 419 cycles (`ROUND_CYCLES_MAX`), limit 420 | `make test` (`track round_time`, `chan_sched rounds48`) |
| Dump after its channel's partial-sum record | exactly 20 + 8 (c / 12) cycles for channel c, checked for every dump (limit 64 after the slot) | `make test` (`track` runs) |
| Catch-up after a gap of 1,000 blocks, epochs 8,192 samples apart | 2,994 block times until one descriptor is queued | `make test` (`chan_sched long_gap_8192`) |
| Catch-up after an erased run of 42 blocks at the top level | 112 blocks after the last erased one | `make test` (`track long_gap`) |
| Loop processor, dump record to rate update | at most 66 cycles, limit 256 | `make test` (`loop_proc` runs, `track loop_e128_all48`) |
| Loop latency with all 48 channels dumping on the same sample | every update (576 of 576) applied at exactly 128 samples after the end of its integration, which is 1,024 cycles at 75 Msps, and no late update | `make test` (`track loop_e128_all48`) |
| Closed-loop pull-in from 200 Hz and 0.3 chip at 60 dB-Hz, notional 8.4 Msps, with the pull-in gains of `doc/loops.rst` (shift 16) | phase and code lock after 2,600 blocks with 1.9 Hz and 0.005 chip left for E5a-like BPSK and 8.3 Hz and 0.002 chip for E1-like SinBOC(1,1) (seed 1), phase lock from about block 1,800 to 2,000 | `make long` (`track loop_pullin_e5a_full`, `loop_pullin_e1_full`) |
| The same pull-ins from 50 Hz and 0.1 chip | phase and code lock by block 1,510 of 2,100, with 1.87 Hz and 0.003 chip left for E1-like and 0.48 Hz and 0.011 chip for E5a-like signals (seed 1) | `make test` (`track loop_pullin_e1`, `loop_pullin_e5a`) |
| The same pull-ins and data-only channels closed in the C models over 20 seeds | 40 of 40 E1-like and 40 of 40 E5a-like pull-ins locked (worst 12.6 Hz and 0.023 chip), 20 of 20 data-only runs with every symbol right | `make test` (`bz_loop_closed_test`) |
| Epoch sample to the measurement record's last write response, memory answering within 800 cycles | worst 2,737 cycles, limit 4,096, timed from the sample-clock edge that writes the epoch sample into the FIFO, so an upper bound | `make test` (`top meas_records`, `top meas_sync_two`) |
| Both instances latch on the same sample | identical reported epoch indices in both instances' measurement records after a time sync armed on either side of an epoch | `make test` (`top meas_sync_two`) |
| Acquisition code read port | word back 2 cycles after the slice takes the read, checked exactly | `make test` (`code_port` runs) |
| Synchronizer, dump to sync command and dump to symbol | 11 and 13 cycles, fixed and asserted in every run, limit 32 | `make test` (`track sync_*`) |
| Data-only (C/A-like) channels at 40 dB-Hz in `BIT` mode, bits of 20 periods, data-only gains of `doc/loops.rst` | every symbol gives the data bit, up to the Costas half-cycle, limit 98%: 16 and 4 symbols with a 2-bit search, and 15 and 7 with the 8-bit search (seed 1) | `make test` (`track sync_bit`), `make long` (`track sync_bit_full`) |
| All 48 channels syncing in one block | every channel synced on block 807, 624 symbols in ring 2, none dropped | `make test` (`track sync_all48`) |
| FFT transform of 16,384 points in the acquisition unit | 14,424 to 14,427 cycles, against 7 x 2,048 plus pipeline | `make test` (`acq fft`) and `make long` (`acq full`) |
| Acquisition job of 41 bins at 16,384 points, K = 4, code miss, from capture end to result | 4,780,534 cycles (`SEARCH_CYCLES`), limit 6,000,000, on the full-size top level and in the unit bench | `make acq-full`, and `acq full` in `make test` before it moved to `make long` |
| Acquisition handoff, peak result to `START` offered | 142 cycles plus one per bin from the centre, at most 162, checked exactly. The lead is at least 2,048 cycles | `make test` (`acq handoff` and other handoff runs) |
| Handoff in the channel window, take to `START` sent, with the LFSR states | 97 cycles with the read port free (80 of them for the states), checked exactly. States equal to stepping the registers in 740 unit cases and 192 window handoffs | `make test` (`acq lfsr_jump`, `window_handoff lfsr_states`) |
| `ABORT` in the handoff phase, write to `ACQ_DONE` | at most 22 cycles seen with the bench's window stand-in answering a cancel after 12 cycles, limit 48, in every state of the handoff | `make test` (`acq abort_handoff`) |
| Handoff into a tracking channel at the top level, E5a-like signal at 45 dB-Hz | `RESULT` 5, the `START` pending 103 cycles after the last slot job, so between two rounds, phase lock about 1,760 blocks after the target block. The other channels' dumps equal a reference instance's | `make test` (`top_acq handoff_lock`) |
| Handoff into an LFSR channel at the top level, E5a-like signal with 10,230-chip codes at 48 dB-Hz, 20,480 samples per period | state words equal to the tracking model's, every dump and loop update of the channel equal to the models, phase and code lock on the third dump, 1,223 blocks after the target block (seed 1) | `make test` (`top_acq handoff_lfsr`) |
| Code-tracking RMSE and C/N0 against the double-precision receiver on the same 4-bit samples, 30 points, seeds 1 to 3 pooled | 22 of 30 points meet the target. RMSE ratio 0.75 to 1.18 where neither receiver slipped, every 95% interval within 0.65 to 1.14 at 40 and 50 dB-Hz. C/N0 error -1.64 to -0.15 dB, and -7.37 dB for 20 ms data dumps at 50 dB-Hz | `make accuracy` |
| Loop gain range, one-sided noise bandwidth reached with 6 dB of gain margin and 30 degrees of phase margin, 1 and 20 ms dumps at 2, 8.4, 20 and 75 Msps | PLL up to 469 to 494 Hz on 1 ms dumps and 24.7 Hz on 20 ms dumps, FLL and DLL up to 449 to 498 Hz and 24.8 to 25.0 Hz, lowest below 0.01 Hz in every case, gain steps at most 0.0023% at the edges of the required ranges | `make test` (check `gain_range`) |
| Acquisition unit alone at 600 MHz, slow corner | -5.38 ps worst setup slack straight after synthesis (from -980.98 ps before the macro pin copies) and +0.31 ps with no failing endpoint after the floorplan's repair (346,697 cells, 204,155 µm², 104 macros) | `make synth-unit UNIT=bz_acq` |
| Whole block at 600 MHz, slow corner, every unit wired in | -976.68 ps worst setup slack straight after synthesis (1,088,080 cells, 368,557 µm², 252 macros) | `make synth` |
| Host register file's flow top alone at 600 MHz, slow corner | +40.50 ps worst setup slack and +35.77 ps hold slack straight after synthesis and after the floorplan's repair (21,421 cells, 2,906.77 µm²), from -61.71 ps before the handoff ready was taken off the APB setup phase | `make synth-unit UNIT=bz_host_small` |
| Small configuration's top at 600 MHz, slow corner | -215.13 ps worst setup slack after the floorplan's repair (915,876 cells, 129,050 µm², 2 macros) | `make synth-unit UNIT=bz_gnss_small` |
| Routed unit layouts at the small configuration, 600 MHz, slow (WC) and fast (BC) corners | record DMA (31,259 cells, 4,973.8 µm², 2 macros): setup +79.54 and +526.68 ps, hold +83.47 and +21.26 ps. Sample input with its two clocks (18,274 cells, 2,413.8 µm²): setup +270.50 and +654.32 ps, hold +60.91 and +25.65 ps. Measurement latch (13,317 cells, 1,984.1 µm²): setup +158.54 and +577.15 ps, hold +82.33 and +38.44 ps. Synchronizer (39,025 cells, 5,639.4 µm², RTL of commit 9d8b136): setup +286.79 and +764.28 ps, hold +47.40 and +15.94 ps. No router DRC violation and no unrouted net in any of them | `make pnr` (`PNR_DESIGN=bz_dma_small`, `bz_sample_in_small`, `bz_meas_small`, `bz_sync_small`) |
| Gate-level run of the small top's synthesized netlist in Icarus with the ASAP7 cell models, every input unknown at the start | every control output known at all 102 core edges checked from the second cycle of reset on, identification and ring registers read and written with the expected values and errors, the sample FIFO open | `make gates` |

## Known issues

Each line names the document that gives the detail.

- The block does not meet 600 MHz: -976.68 ps from `make synth` straight after synthesis and -215.13 ps for the small top after its repair, both on RTL from before the capture, block former and macro pin fixes, which were measured on their units only (`doc/implementation.rst`)
- The acquisition unit misses 600 MHz by 5.38 ps straight after synthesis, on the search's complex product, and meets it by 0.31 ps after the floorplan's repair (`doc/implementation.rst`, Units alone)
- `make pnr` routes units, not the whole block (about 1.1 million cells): the record DMA, the sample input with its two clocks, the measurement latch and the synchronizer are routed clean, and the host register file has a flow top but no layout (`doc/implementation.rst`, Layout)
- `make gates` runs the small top's netlist straight after synthesis, from RTL older than the handoff module, the LFSR step function, the C/N0 bit windows and the timing fixes, and its check of every macro enable from the first edge of reset has not run on a netlist yet (`doc/implementation.rst`, Gate-level netlist)
- CI is above its budget of 200 core-minutes, at 232 core-minutes (13,937 s of CPU) on 8 cores, so a two-core machine needs about two hours for it (`doc/test_plan.rst`, CI stages and their cost)
- The accuracy target is missed at 8 of 30 points, so `make accuracy` exits 1, while both CI short runs (`accuracy e1_40_two 1`, `accuracy ca_40_one 1`) pass (`doc/accuracy.rst`, Results)
- C/N0 of 20 ms data dumps reads low at high C/N0, -7.37 dB at 50 dB-Hz, while 1 ms data dumps with `LOOP_CTRL.CN0_BIT` are within 1 dB (review row LR-4, `doc/accuracy.rst`, Results)
- The PLL on 20 ms dumps reaches 24.7 Hz of noise bandwidth, not the 30 Hz asked for, and its `gain_range` line is marked `known` (`doc/loops.rst`, Bandwidth range)
- A whole-period search of a code longer than N / 2 chips, such as the 10,230-chip E5a code, is not supported, so such a code is searched by sections from a coarse time (`doc/acquisition.rst`, Code spectrum)
- Neither the handoff's code chip against the channel's `CODE_LENGTH` nor host code RAM writes while the engine reads that channel's code are checked, so the host keeps both consistent (`doc/acquisition.rst`, LFSR states and Cache)
- `track loop_cn0_gap` (a 40 dB-Hz data-only signal, 10 dB per 1 ms period, bits found by the synchronizer, a 0.8 ms gap) reads 8.92 dB per period on 20 ms dumps and 8.85 dB on 1 ms dumps inside the bits after the gap, just outside 1 dB, with every CN0 and `CN0_VALID` equal to the model. The one-period path reads as low as the new long-dump path, so the loss lies ahead of the estimator, and the test is marked `known` (`doc/test_plan.rst`, Known gaps)
- In mode `BIT` the synchronizer never drops a sync, so the host watches the loop's lock flags (`doc/sync.rst`, Loss of sync)
- `SYNC_LATE` is reached only through a command forced onto the synchronizer's port with assertions off, and a host `SYNC` for block b + 1 against an unsync for b + 2 is not run at the top level (`doc/test_plan.rst`, Known gaps)
- A core reset abandons the record DMA's bursts in flight: the manager drops its valids and `bready` with `rst_ni` and never finishes the cut burst or takes the responses still owed, so the AXI interconnect is reset with the core, or the host disables the rings and waits for every `RING_STATUS.DRAINED` first (review row LR-7, `doc/interface.rst`, AXI4 manager)
- Mutants m02 and m16 are waived as equivalent, and m13, m23, m41, m42, m46, m55 and m63 are proved equivalent rather than caught by a test (`doc/test_plan.rst`, Mutants)
- `chan_sched long_gap` (1,000 blocks with epochs every 1,500 samples) fails because such a gap overflows the 32-entry descriptor queue, and it is marked `known` (`doc/test_plan.rst`, Known gaps)
- A sample-domain reset close after a core reset, with no sample read in between, is not reported (`doc/interface.rst`, Resets of one domain)
- In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge (`doc/test_plan.rst`, Known gaps)
- The last eight samples wait in the blanker until more samples arrive (`doc/interface.rst`, Pulse blanking)
