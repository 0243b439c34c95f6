# Batz-GNSS

Batz-GNSS is a 48-channel GNSS acquisition and tracking baseband for one band
(L1/E1 or L5/E5a), written in SystemVerilog for ASAP7 at a 600 MHz core clock.
It takes 4-bit complex samples at up to 75 Msps, closes the code and carrier
loops in hardware on a fixed slot schedule, and latches every channel's
measurements on one sample. Two instances share an epoch net so that both
latch the same sample.

This release contains the front end and the register file that controls it.
The tracking core, acquisition, measurement latch and record DMA are planned
and listed under known issues.

```
 sample_clk_i domain              clk_i domain (600 MHz)
+---------------------+   +-----------------------------------------------+
| bz_si_write         |   | bz_si_agc -> bz_si_dc -> bz_si_blank ->       |
|  input registers    |   |   bz_si_block_form (index, time base, epochs) |
|  epoch marks, timer |==>|        |                        |             |
|  drop and gap count |   |        v beats, descriptors     v beats       |
+---------------------+   |   bz_block_buf (8 x 64 samples)   (capture)   |
   bz_async_fifo (16)     |        |                                      |
                          |        v  (scheduler, slices, loops: planned) |
 APB4 ------------------->| bz_host: registers, interrupts -> irq_o       |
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
| APB4 register file, sticky interrupts, C register header (`sw/bz_gnss_regs.h`) | built for the units above |
| Scheduler, replica generator, four correlator slices, integration | planned |
| Loop processor, bit sync, measurement latch, record DMA | planned |
| FFT acquisition | planned |

The ports, registers and records are specified in `doc/interface.rst`. The
units and their shared rules are in `doc/architecture.rst`, and the design
review table is in `doc/design_review.rst`.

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
```

`.ci/run` runs lint, test, elab and the mutants of the units whose tests
pass, and ends with a line `N passed, N failed`.

## Measured results

| Result | Value | Measured by |
| --- | --- | --- |
| Sample accepted to processed sample, 75 Msps, 600 MHz | 149 ns minimum (the blanker holds eight entries) | `make test` (`front rand_r8`) |
| Block's last sample to descriptor out of the block buffer | 1 cycle | `make test` (`front` runs) |
| Synthesis, front end and host registers, ASAP7 slow corner | 19,149 cells, worst setup slack +319.7 ps and hold slack +30.8 ps at 600 MHz (clk minimum period 1,117 ps), before placement | `make synth` |

The ring RAM is removed by synthesis in this release because nothing reads it
yet, so the synthesis figure does not include it.

## Known issues

| Item | Reason |
| --- | --- |
| Tracking core not built (scheduler, replica, slices, integration) | planned; until then nothing consumes blocks, so after eight blocks every block is reported lost |
| Loop processor, bit sync, measurement latch, acquisition not built | planned |
| Record DMA not built | the AXI write channels stay idle and `irq_meas_o` is low |
| Coverage, formal and the full mutant set are not run | they join CI once every unit runs at the top level |
| `make pnr` not run | the flow set-up is in `syn/`; only synthesis was run |
| Loop latency, measurement latency, accuracy and acquisition targets not measured | the units that they measure are not built |
| Mutant m02 waived as equivalent | see `dv/mutants/waivers.tsv` |
| A `SYNC_CTRL.SEND` written while the sample domain is in reset can be lost or sent late | the send handshake is interrupted by the reset; the host writes `SEND` only while `FIFO_OPEN` is set (`doc/interface.rst`) |
| Three async FIFO faults that only shift handshake timing were not caught by its testbench | the stale-acknowledge timings they guard are not reached; those parts rest on reasoning |
| CDC constraints on the Gray pointer and handshake buses are not in the SDC | the two clocks are declared asynchronous; max-delay and skew limits are still to be added |
| A sample-domain reset close after a core reset, with no sample read in between, is not reported | it is taken as part of the core reset (`doc/interface.rst`, Resets of one domain) |
| In simulation from a random initial state, a reset pin that starts low without a falling edge clears the flops only at the first clock edge | the top-level testbench skips its `PREADY` and `epoch_o` checks for that one edge at power-on |
| The last eight samples wait in the blanker until more samples arrive | the pre-blank delay line moves only on new entries, so a stream that stops leaves its tail there |
