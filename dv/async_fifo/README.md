# bz_async_fifo testbench

The testbench runs two FIFOs side by side, one of 16 entries and one of 4, on
the same pair of clocks and resets. Each write side pushes a running tag
whenever its random driver asks and the FIFO is not full, and each read side
pops whenever it asks and the FIFO is not empty. The scoreboard keeps every
pushed tag with its write generation and checks each popped tag against it.

A write generation ends whenever the write pointer restarts, that is on a
write reset or when the write side clears for a read reset. Tags must come out
in order and exactly once. A tag may be skipped only when its generation has
ended, and once the read side has cleared, no tag of an older generation may
come out. Every tenth episode and at the end, a probe empties the FIFO, fills
it from the write side alone and drains it from the read side alone. Exactly
Depth entries must go in and come out, which shows that both pointer pairs are
in step.

Each test applies 60 episodes of random traffic, followed by a reset of the
kind the test names. A reset pulse is a glitch shorter than half a clock
period, one cycle, two to four cycles or up to 60 cycles, and half of the
resets are followed by a second reset of the same side, often timed just after
a step of the first handshake. After every reset the testbench checks that
the reset side is closed in the first cycle after its reset ends, that the
far side closed before the reset side reopened, that both sides reopen within
400 slow cycles and that `rd_far_clear_o` pulsed the expected number of times.

The file list defines `BZ_SYNC_JITTER`, which lets every synchronizer take a
bit that changed less than 500 ps before the edge at its old value, as a
metastable flop can. Without it the pointer and handshake synchronizers would
always agree to the cycle and the margin between them would go untested.

| Test name | Resets |
| --- | --- |
| `traffic_<ratio>` | none |
| `write_reset_<ratio>` | write side alone |
| `read_reset_<ratio>` | read side alone |
| `both_reset_<ratio>` | write alone, read alone, or both with random overlap |

| Ratio | Write clock | Read clock |
| --- | --- | --- |
| `sample_core` | 75 MHz | 600 MHz |
| `core_sample` | 600 MHz | 75 MHz |
| `near` | 200 MHz | 200 MHz less up to 8 % |
| `equal` | 250 MHz | 250 MHz, random phase |

A run fails with `ERROR:` lines and `$fatal` on any scoreboard or reset
check, on a FIFO assertion, when the FIFO does not reopen, when fewer than
1000 entries were read or the FIFO never filled, and when the watchdog of four
million read cycles expires.
