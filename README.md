# Batz-GNSS

Batz-GNSS is a 48-channel GNSS acquisition and tracking baseband for one band
(L1/E1 or L5/E5a), written in SystemVerilog for ASAP7 at a 600 MHz core clock.
It takes 4-bit complex samples at up to 75 Msps, closes the code and carrier
loops in hardware on a fixed slot schedule, and latches every channel's
measurements on one sample. Two instances share an epoch net so that both
latch the same sample.

This release contains the front end, the tracking core (scheduler, replica
generators, four correlator slices, integration and dump), the loop
processor that closes every channel's carrier and code loops, the
measurement latch, the record DMA that writes dump and measurement records
to memory, and the register file. The secondary-code synchronizer and the
FFT acquisition engine are planned and listed under known issues.

```
 sample_clk_i domain              clk_i domain (600 MHz)
+---------------------+   +-----------------------------------------------+
| bz_si_write         |   | bz_si_agc -> bz_si_dc -> bz_si_blank ->       |
|  input registers    |   |   bz_si_block_form (index, time base, epochs) |
|  epoch marks, timer |==>|        |                        |             |
|  drop and gap count |   |        v beats, descriptors     v beats       |
+---------------------+   |   bz_block_buf (8 x 64 samples)   (capture)   |
   bz_async_fifo (16)     |        |                                      |
                          |        v samples, two per cycle               |
                          |   bz_chan_sched -> jobs -> 4 x bz_corr_slice |
                          |     ^ rate updates   (bz_replica each)       |
                          |     |                 | partial sums, latches |
                          |   bz_loop_proc <- dumps <- bz_integ           |
                          |     | lock, C/N0      |          |            |
                          |     v                 |          v            |
                          |   bz_meas (records) --+--> bz_dma (rings)     |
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
| Record DMA: dump and measurement rings over a 128-bit AXI4 manager, bursts of up to 16 beats, four outstanding, drops counted and never stalling tracking | built |
| APB4 register file, channel shadows and windows, byte strobes, sticky interrupts, C register header (`sw/bz_gnss_regs.h`) | built for the units above |
| Secondary-code and bit synchronizer, symbol ring | planned |
| FFT acquisition | planned |

The ports, registers and records are specified in `doc/interface.rst`, the
tracking core's registers, commands and arithmetic in `doc/tracking.rst`,
the loop processor's in `doc/loops.rst`, and the measurement and dump
records and their rings in `doc/records.rst`.
The units and their shared rules are in `doc/architecture.rst`, the design
review table is in `doc/design_review.rst` and the tests in
`doc/test_plan.rst`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file; `rtl/bz_gnss.f` lists it in compile order |
| `dv/` | testbenches, the C reference model (`dv/model`), RAM macro models, mutants |
| `doc/` | specification and design documents |
| `syn/` | OpenROAD flow set-up, constraints and the Yosys elaboration script |
| `sw/` | C register header |
| `lint/` | lint waivers (each with its reason) and the small-configuration wrapper |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and for
`make synth` and `make pnr` the OpenROAD flow in `$FLOW_HOME`.

```
make lint      # Verilator -Wall and slang on each shipped configuration
make test      # every testbench run listed in dv/*/tests.list
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make mutants   # planted faults, see dv/mutants/mutants.tsv
make synth     # ASAP7 synthesis and timing (outside CI)
make synth-unit UNIT=bz_chan_sched   # one unit alone, with syn/unit.sdc
```

`.ci/run` runs lint, test, elab and the mutants of the units whose tests
pass, and ends with a line `N passed, N failed`.

`make test` builds every bench at once on one pool of `JOBS` cores, shared
by the compile jobs and the test runs, and starts a bench's runs as soon as
that bench is built. The compiles go through ccache when it is installed,
with its store in `build/ccache`, so a mutant recompiles only the C++ files
that its fault changes. A file that holds a testbench's initial process is
compiled at `-O0`, because gcc needs many minutes for it at `-O1`.

## Measured results

| Result | Value | Measured by |
| --- | --- | --- |
| Sample accepted to processed sample, 75 Msps, 600 MHz | 149 ns minimum (the blanker holds eight entries) | `make test` (`front rand_r8`) |
| Block's last sample to descriptor out of the block buffer | 1 cycle | `make test` (`front` runs) |
| Round of 48 active channels, first context read to last partial-sum record | 419 cycles (`ROUND_CYCLES_MAX`), limit 420 | `make test` (`track round_time`, `chan_sched rounds48`) |
| Dump after the end of its slot | within 64 cycles, checked for every dump | `make test` (`track` runs) |
| Catch-up after a gap of 1,000 blocks, epochs 8,192 samples apart | 2,994 block times until one descriptor is queued | `make test` (`chan_sched long_gap_8192`) |
| Catch-up after an erased run of 42 blocks at the top level | 112 blocks after the last erased one | `make test` (`track long_gap`) |
| Loop processor, dump record to rate update | at most 66 cycles, limit 256 | `make test` (`loop_proc` runs, `track loop_e128_all48`) |
| Loop latency with all 48 channels dumping on the same sample | every update (576 of 576) applied at exactly 128 samples after the end of its integration, which is 1,024 cycles at 75 Msps; no late update | `make test` (`track loop_e128_all48`) |
| Closed-loop pull-in from 200 Hz and 0.3 chip at 60 dB-Hz, notional 8.4 Msps | E5a-like BPSK: phase and code lock, 5.8 Hz and 0.027 chip left after 2,600 blocks (seed 1). E1-like SinBOC(1,1): seed 2 locks, seed 1 misses phase lock (known issue) | `make test` (`track loop_pullin_e5a`, `loop_pullin_e1`) |
| Epoch sample to the measurement record's last write response, memory answering within 800 cycles | worst 2,737 cycles, limit 4,096, timed from the sample-clock edge that writes the epoch sample into the FIFO, so an upper bound | `make test` (`top meas_records`, `top meas_sync_two`) |
| Both instances latch on the same sample | identical reported epoch indices in both instances' measurement records after a time sync armed on either side of an epoch | `make test` (`top meas_sync_two`) |
| Correlator slice alone at 600 MHz, ASAP7 slow corner | +562 ps worst setup slack (66,348 cells, 15,902 µm², 2 macros) | `make synth-unit UNIT=bz_corr_slice` |
| Integration and dump unit alone at 600 MHz, slow corner | +122 ps worst setup slack (109,715 cells, 17,119 µm², 8 macros) | `make synth-unit UNIT=bz_integ` |
| Scheduler alone at 600 MHz, slow corner | -1,553 ps worst setup slack after synthesis and +7.5 ps after the floorplan's repair (79,036 cells, 31,272 µm², 88 macros) | `make synth-unit UNIT=bz_chan_sched` |
| Loop filter, lock stage and front half alone at 600 MHz, slow corner | +5.4 ps, +400 ps and +86 ps worst setup slack after the floorplan's repair | `make synth-unit UNIT=bz_loop_filter` (and `bz_loop_lock`, `bz_loop_front`) |
| Record DMA alone at 600 MHz, slow corner | +285 ps worst setup slack after synthesis | `make synth-unit UNIT=bz_dma` |

## Known issues

| Item | Reason |
| --- | --- |
| Secondary-code and bit synchronizer, symbol ring and FFT acquisition not built | planned; before secondary sync a channel integrates one code period with a Costas loop, and a `SYNC` command sets the secondary alignment by hand |
| Accuracy target (code-tracking RMSE within 10% of the double-precision model, C/N0 within 1 dB) not measured | the campaign is not written yet; the double-precision loop model exists in `dv/model/bz_loop_model.c` |
| Acquisition target (41 bins at 16,384 points in under six million cycles) not measured | the acquisition engine is not built |
| `track loop_pullin_e1 1` fails: the E1-like pull-in ends 28.6 Hz off without phase lock after 2,600 blocks | every dump and update in the run matches the models bit for bit, and a closed loop of the same C models locks; the cause (gains, stimulus or the specified loop arithmetic) is not found. Marked `known` in `dv/track/tests.list` |
| The loop gains reach a loop time constant of about 2^15 samples at most, so a pull-in takes about 2,000 blocks | the 17-bit gain and 4-bit shift of `doc/loops.rst` bound the proportional terms; wider shifts are not specified yet |
| A `RATES` command to a channel whose loop is enabled is undone by the next update, and a loop enabled after `RATES` steering starts from the `START` seeds | the loop processor does not see `RATES` commands (review row LR-3); the rule is in `doc/loops.rst` |
| No register shows when a disabled ring's bursts have finished, and a core reset cuts bursts short | the host waits 4,096 cycles after a disable, and the AXI interconnect is reset with the core (review row LR-7) |
| C/N0 of data dumps reads about 1 dB high at 30 dB-Hz with 1 ms dumps | the sign alignment of the narrowband-to-wideband method; a wiped pilot is not affected (review row LR-4) |
| The whole block misses 600 MHz straight after synthesis: -1,433 ps, 655,979 cells, 151,979 µm², 141 macros | measured by `make synth` on the tree before the loop review fixes, with the loop filter's slot buffer packed as it is now. The worst path is the scheduler's RAM read enable, an abc buffer chain that the floorplan's repair removes in the scheduler alone; the repair on the whole block was not run to the end. Not re-run on this release |
| The scheduler misses 600 MHz straight after synthesis (worst setup slack -1,553 ps) | the failing paths are abc buffer chains on the slot selects with three to seven gates of logic, which the floorplan's repair takes out. What is left is +7.5 ps on the `job_o` output with its 40 % budget |
| Coverage and formal are not run | they join CI once every unit runs at the top level |
| `make pnr` not run | the flow set-up is in `syn/`, with the ASAP7 memory macros |
| Mutants m02 and m16 waived as equivalent | see `dv/mutants/waivers.tsv` |
| Mutants m13, m15, m23, m24 and m25 survive their benches | each has its reason in `dv/mutants/known.tsv`; the run reports them as known and does not count them. m13, m15 and m23 look equivalent, and m24 and m25 need a sharper check |
| The mutants of the synchronizer and acquisition are not drawn | their units are not built |
| `chan_sched long_gap` (a gap of 1,000 blocks with epochs every 1,500 samples) fails | each queue entry holds one epoch, so such a gap overflows the 32-entry descriptor queue; the overflow is flagged and stops every channel (`doc/tracking.rst`). Marked `known` in `dv/chan_sched/tests.list`, run but not counted |
| Measurements are not yet checked invalid after a `time_lost` stop at the top level | the stopped channels are inactive, so their `VALID` bits clear, but no top-level test reads such a record (review row SR-4) |
| A pattern write just after a `STOP` applies can change a pattern still read for the channel's last dump | the pattern window refuses writes only while the channel is active |
| Three async FIFO faults that only shift handshake timing were not caught by its testbench | the stale-acknowledge timings they guard are not reached; those parts rest on reasoning |
| A sample-domain reset close after a core reset, with no sample read in between, is not reported | it is taken as part of the core reset (`doc/interface.rst`, Resets of one domain) |
| In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge | the top-level testbench skips its `PREADY` and `epoch_o` checks for that one edge at power-on |
| The last eight samples wait in the blanker until more samples arrive | the pre-blank delay line moves only on new entries, so a stream that stops leaves its tail there |
| CI takes about 40 minutes, not ten (lint 8 s, test 2,132 s, elab 56 s, mutants 152 s on 8 cores) | the `top` testbench takes 938 s in Verilator's own passes because its tests sit in one large initial process, and `top epoch_sync_two` runs about 1,035 s per seed with two full instances |
