# Batz-GNSS

Batz-GNSS is a 48-channel GNSS acquisition and tracking baseband for one band
(L1/E1 or L5/E5a), written in SystemVerilog for ASAP7 at a 600 MHz core clock.
It takes 4-bit complex samples at up to 75 Msps, closes the code and carrier
loops in hardware on a fixed slot schedule, and latches every channel's
measurements on one sample. Two instances share an epoch net so that both
latch the same sample.

This release contains the front end, the tracking core (scheduler, replica
generators, four correlator slices, integration and dump) and the register
file that controls both. The loop processor, synchronizer, acquisition,
measurement latch and record DMA are planned and listed under known issues,
so the loops are not yet closed and dump records do not leave the block.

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
                          |   (bz_replica each) -> partial sums ->       |
                          |   bz_integ -> dumps (loops, DMA: planned)    |
 APB4 ------------------->| bz_host: registers, channel windows, irq_o   |
 AXI4 (writes, planned) <-|                                               |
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
| APB4 register file, channel shadows and windows, sticky interrupts, C register header (`sw/bz_gnss_regs.h`) | built for the units above |
| Loop processor, bit sync, measurement latch, record DMA | planned |
| FFT acquisition | planned |

The ports, registers and records are specified in `doc/interface.rst`, and
the tracking core's registers, commands and arithmetic in `doc/tracking.rst`.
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
| Correlator slice alone at 600 MHz, ASAP7 slow corner | +562 ps worst setup slack (66,348 cells, 15,902 µm², 2 macros) | `make synth-unit UNIT=bz_corr_slice` |
| Integration and dump unit alone at 600 MHz, slow corner | +122 ps worst setup slack (109,715 cells, 17,119 µm², 8 macros) | `make synth-unit UNIT=bz_integ` |
| Scheduler alone at 600 MHz, slow corner | -1,553 ps worst setup slack after synthesis and +7.5 ps after the floorplan's repair (79,036 cells, 31,272 µm², 88 macros) | `make synth-unit UNIT=bz_chan_sched` |

## Known issues

| Item | Reason |
| --- | --- |
| Loop processor, bit sync, measurement latch, acquisition not built | planned; rate updates come only from `RATES` commands, and the pending-update table is tested in the `chan_sched` unit bench only |
| Dump records and epoch captures leave no port | they wait for the loop processor, the measurement latch and the record DMA; the testbench reads them at the unit ports |
| The whole block has not been synthesized with the tracking core | the loop filter's slot array (4 × 1,054 bits) is taken for a memory and stops the flow at its 4,096-bit check, in `make synth` and in `make synth-unit UNIT=bz_loop_proc`. The scheduler, correlator slice and integration unit are synthesized alone (`make synth-unit`) |
| The scheduler misses 600 MHz straight after synthesis (worst setup slack -1,553 ps) | the failing paths are abc buffer chains on the slot selects with three to seven gates of logic, which the floorplan's repair takes out. What is left is +7.5 ps on the `job_o` output with its 40 % budget |
| Record DMA not built | the AXI write channels stay idle and `irq_meas_o` is low |
| Coverage, formal and the full mutant set are not run | they join CI once every unit runs at the top level |
| `make pnr` not run | the flow set-up is in `syn/`, with the ASAP7 memory macros; only synthesis of the front end was run |
| Loop latency, measurement latency, accuracy and acquisition targets not measured | the units that they measure are not built |
| Mutants m02 and m16 waived as equivalent | see `dv/mutants/waivers.tsv` |
| `chan_sched long_gap` (a gap of 1,000 blocks with epochs every 1,500 samples) fails | each queue entry holds one epoch, so such a gap overflows the 32-entry descriptor queue; the overflow is flagged and stops every channel (`doc/tracking.rst`). Marked `known` in `dv/chan_sched/tests.list`, run but not counted |
| Mutants m13 and m15 survive every `track` test | m13 sets the reset value of the capture's epoch offset, which the load at each slot's first word replaces before any capture. m15 starts the integration unit's eight-cycle turn one cycle later, which moves dumps by a cycle and leaves their contents alone. Both look equivalent at the ports, but m02 and m16 hold the two waivers the table allows |
| Loop updates are tested only in the `chan_sched` unit bench | the top level has no source of updates until the loop processor is built |
| Three async FIFO faults that only shift handshake timing were not caught by its testbench | the stale-acknowledge timings they guard are not reached; those parts rest on reasoning |
| A sample-domain reset close after a core reset, with no sample read in between, is not reported | it is taken as part of the core reset (`doc/interface.rst`, Resets of one domain) |
| In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge | the top-level testbench skips its `PREADY` and `epoch_o` checks for that one edge at power-on |
| The last eight samples wait in the blanker until more samples arrive | the pre-blank delay line moves only on new entries, so a stream that stops leaves its tail there |
