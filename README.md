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
- C/N0 from the narrowband-to-wideband power ratio, over the code periods inside each dump for dumps of two or more periods, and over windows of dumps kept inside data bits for one-period dumps, with a `CN0_VALID` mark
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
shortened runs (`_full` names, `acq full`) are in `make long`. The last
`.ci/run`, on a clean clone of this release with `JOBS=6` on 8 cores and
nothing else running, passed every stage (480 passed, 0 failed, 3 known failures,
each ending in the failure its list line gives) in 2,556 s and 12,195 s of
CPU (203 core-minutes, budget 200) (`doc/test_plan.rst`, CI stages and their cost).

| Stage | Wall time | CPU time |
| --- | --- | --- |
| lint | 20 s | 19 s |
| test | 1,538 s | 8,762 s |
| elab | 50 s | 50 s |
| coverage | 6 s | 6 s |
| formal | 134 s | 136 s |
| mutants | 808 s | 3,222 s |
| all | 2,556 s | 12,195 s |

## Measured results

Each figure names the make target and run that measured it. Unit synthesis
and layout runs are detailed in `doc/implementation.rst`, coverage in
`doc/test_plan.rst` (Coverage) and every accuracy point in
`doc/accuracy.rst`.

| Result | Value | Measured by |
| --- | --- | --- |
| Sample accepted to processed sample, 75 Msps | 149 ns minimum | `make test` (`front rand_r8`) |
| Round of 48 active channels, first context read to last partial-sum record | 419 cycles, limit 420 | `make test` (`track round_time`, `chan_sched rounds48`) |
| Dump after its channel's partial-sum record | exactly 20 + 8 (c / 12) cycles for channel c, every dump | `make test` (`track` runs) |
| Loop processor, dump record to rate update | at most 66 cycles, limit 256 | `make test` (`loop_proc` runs, `track loop_e128_all48`) |
| Loop latency, all 48 channels dumping on one sample | 576 of 576 updates applied exactly 128 samples (1,024 cycles at 75 Msps) after the end of integration | `make test` (`track loop_e128_all48`) |
| Pull-in from 50 Hz and 0.1 chip at 60 dB-Hz (E1-like and E5a-like) | phase and code lock by block 1,510 of 2,100, late over early prompt power 1.015 and 0.993 over the last 20 dumps (bound 0.8 to 1.25) | `make test` (`track loop_pullin_e1`, `loop_pullin_e5a`) |
| Pull-in from 200 Hz and 0.3 chip | phase and code lock, late over early power 0.95 to 1.10 (seeds 1 and 2) | `make long` (`track loop_pullin_*_full`) |
| Closed loops in the C models, 20 seeds | 80 of 80 pull-ins locked, 20 of 20 data-only runs with every symbol right | `make test` (`bz_loop_closed_test`) |
| Epoch sample to the measurement record's last write response | at most 2,737 cycles, limit 4,096 | `make test` (`top meas_records`, `top meas_sync_two`) |
| Two instances latching on one sample | identical epoch indices in both instances' records | `make test` (`top meas_sync_two`) |
| Synchronizer, dump to sync command and to symbol | 11 and 13 cycles, asserted, limit 32 | `make test` (`track sync_*`) |
| Data-only channels at 40 dB-Hz in `BIT` mode | every symbol gives the data bit | `make test` (`track sync_bit`) |
| C/N0 of long dumps in the bit-exact model, open loop, 30/40/50 dB-Hz | 29.98, 40.03 and 50.00 dB-Hz for 20 ms data dumps, 29.73, 40.02 and 50.13 dB-Hz for 2 ms pilot dumps | `make test` (`bz_loop_model_test`) |
| C/N0 of data-only channels at 40 dB-Hz with closed loops after bit sync, against the reading expected from the generator's signal | 8.92 and 8.85 dB per period against 8.88 and 8.70 dB on 20 ms and 1 ms dumps after a 0.8 ms gap, and 8.10 and 8.21 dB against 8.70 and 8.88 dB on 1 ms dumps with windows of 4 and 16 | `make test` (`track loop_cn0_gap`, `loop_cn0_bit`) |
| FFT of 16,384 points | 14,424 to 14,427 cycles | `make test` (`acq fft`), `make long` (`acq full`) |
| Acquisition of 41 bins at 16,384 points, K = 4 | 4,780,534 cycles, limit 6,000,000 | `make acq-full` |
| Peak result to `START` offered, and take to `START` sent in the window | at most 162 cycles, and 97 cycles with the LFSR states | `make test` (`acq handoff`, `window_handoff lfsr_states`) |
| Handoff into tracking at the top level, E5a-like BPSK at 45 dB-Hz | code phase within 0.11 chip of the signal, late over early power 0.978, C/N0 45.86 dB-Hz over the last 20 of 44 dumps, every dump and update equal to the models | `make test` (`top_acq handoff_lock`) |
| Code-tracking RMSE and C/N0 against the double-precision receiver, 36 points with one code-loop setting per C/N0, 1 to 5 seeds each | 32 of 36 points meet the target, RMSE ratio 0.83 to 1.22, C/N0 error -1.01 to -0.03 dB (20 ms data dumps -0.56 to -0.35 dB) | `make accuracy` (runs pooled with `scripts/accuracy.py --logs`) |
| Loop gain range (6 dB gain and 30 degree phase margin) | PLL to 24.7 Hz on 20 ms dumps, every other required range covered | `make test` (check `gain_range`) |
| Units alone at 600 MHz, slow corner | worst setup slack after synthesis: integration +225.38 ps, host +125.59 ps at the small configuration and -45.02 ps at full size (-23.94 ps after the repair, on two port-to-port paths), synchronizer +391.43 ps, loop filter +77.51 ps, block former +81.67 ps, FFT multiplier -31.20 ps with its ports at the unit budget, acquisition capture +436.46 ps, peak +230.61 ps, handoff +103.90 ps | `make synth-unit` |
| Whole block at 600 MHz, slow corner | -164.47 ps straight after synthesis and -152.37 ps after the floorplan's repair (TNS -52,937 ps, 1,714 endpoints; 1,338,831 cells, 399,836 µm², 215 macros) on commit f78ce37. Best after the repair -134.60 ps, on commit 21c9a40 | `make synth` |
| Routed layouts at the small configuration, WC and BC corners | record DMA, sample input (two clocks, with the epoch timer's held period), measurement latch and synchronizer: no DRC violation, no unrouted net, no negative setup or hold slack (worst hold +15.94 ps). Sample input on commit f78ce37: setup +472.91 and +756.75 ps, hold +58.85 and +25.57 ps | `make pnr` |
| Gate-level run of the small top's netlist from X | every control output known from the second cycle of reset and every macro enable from the first edge after reset, on a netlist of the RTL before the search's operand split | `make gates` |

## Known issues

This is release 1.0. The timing and accuracy lines below are targets it
misses, each with its best figure, and the rest are limits of the design or
the testbench. Each line names the document that gives the detail.

- The block misses 600 MHz. `make synth` of commit f78ce37 (every RTL change of this release) gives -164.47 ps straight after synthesis and -152.37 ps after the floorplan's repair, TNS -52,937 ps on 1,714 endpoints. The failing paths end within about 25 ps of each other in the loop lock stage, the acquisition search and peak, the integration unit and the loop filter, because ABC, which the flow runs without a delay target, lets every path grow to the delay of the worst one it maps. The best figure after the repair is still -134.60 ps, on commit 21c9a40 (`doc/implementation.rst`, Whole block and small top)
- At full size the host register file alone misses 600 MHz by 23.94 ps after the repair, on two port-to-port paths that the unit constraints leave 20% of the period, `handoff_i` to `handoff_ready_o` and `chan_status_i` to `pattern_write_valid_o` (`doc/implementation.rst`, Units alone)
- `make pnr` routes units, not the whole block (about 1.1 million cells). The host register file routes clean but misses setup at the slow corner by 8.95 ps on its second layout, with the forwarded APB requests registered (56.76 ps on the first), and no correlator slice or integration unit was laid out (`doc/implementation.rst`, Layout)
- `make gates` last ran on a netlist of the RTL before the search's operand split, the registered host forwards and shadow writes, the pattern holding register and the power RAM's per-macro registers (`doc/implementation.rst`, Gate-level netlist)
- The accuracy campaign misses 4 of 36 points, none of them resolved: RMSE ratios of 1.14 to 1.22 at 30 dB-Hz (`e5a_30_two_hrc`, `e5a_30_long_4ms`, `ca_30_one_1ms`), where the traced runs of the last two put the excess on the carrier table's 0.25 dB loss, and C/N0 of `e1_40_one_hrc` at -1.01 dB. It did not reach three seeds of every point (`doc/accuracy.rst`, Results)
- `top_acq e1_35` ends in `FAIL` on seed 1 since the host's requests to the acquisition engine are registered: the capture moved to other noise, where peak 0 is only 1.29 times peak 1, under the 1.5 the test sets. The engine matches the model. The run is marked `known` with that failure's messages, so any other outcome fails CI (`doc/test_plan.rst`, Known gaps)
- The PLL on 20 ms dumps reaches 24.7 Hz of noise bandwidth, not 30 Hz, and its `gain_range` line is marked `known` with the four 24.7 Hz shortfalls, so any other outcome fails CI (`doc/loops.rst`, Bandwidth range)
- A code longer than N / 2 chips, such as the 10,230-chip E5a code, is searched by sections from a coarse time, not as a whole period (`doc/acquisition.rst`, Code spectrum)
- The host keeps the handoff's code chip within `CODE_LENGTH` and leaves a channel's code RAM alone while the engine reads it, because neither is checked (`doc/acquisition.rst`, LFSR states and Cache)
- In mode `BIT` the synchronizer never drops a sync, so the host watches the loop's lock flags (`doc/sync.rst`, Loss of sync)
- `SYNC_LATE` is reached only through a command forced onto the synchronizer's port, and a host `SYNC` for block b + 1 against an unsync for b + 2 runs only in the model (`doc/test_plan.rst`, Known gaps)
- A core reset abandons the record DMA's bursts in flight, so the AXI interconnect is reset with the core, or the host disables the rings and waits for `RING_STATUS.DRAINED` first (`doc/interface.rst`, AXI4 manager)
- `chan_sched long_gap` (1,000 blocks with epochs every 1,500 samples) overflows the 32-entry descriptor queue, which stops every channel. It is marked `known` with those two errors, so any other outcome fails CI (`doc/test_plan.rst`, Known gaps)
- Mutants m02 and m16 are waived as equivalent, and m13, m23, m41, m42, m46, m55 and m63 are proved equivalent rather than caught by a test (`doc/test_plan.rst`, Mutants)
- A sample-domain reset close after a core reset, with no sample read in between, is not reported (`doc/interface.rst`, Resets of one domain)
- With the core clock slower than the sample clock, outside the 600 MHz and 75 Msps of this block, a sample-domain reset just after a sync epoch can lose the timer's report, and the send goes out a second time. It was seen with a scratch bench at a 50 MHz core clock and at an 815 MHz sample clock (`doc/interface.rst`, Resets of one domain)
- The last `.ci/run` took 203 core-minutes of CPU, over the budget of 200. Its test stage took 8,762 s of CPU where the release before took 6,996 s, and the cause was not found (`doc/test_plan.rst`, CI stages and their cost)
- The unclocked assertion `a_offset_in_range` in `bz_sync_prepare` can fire at time 0 on a random initial state before reset takes hold: `track one_channel` on seed 5, which no list runs, stops there
- No one-line fault is known that only the restored pattern read assertion `a_read_after_store` catches. Its mutant m76 also dies on the boundary check of `track pattern_stop` (`doc/test_plan.rst`, Mutants)
- The last eight samples wait in the blanker until more samples arrive (`doc/interface.rst`, Pulse blanking)
- In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge (`doc/test_plan.rst`, Known gaps)
