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

The sweep tests aim the resets at the clear handshake itself. Each of their
1,024 episodes resets one side, then either side at a chosen step of the
handshake that follows, then the first side again at a chosen step after that,
for every pair of steps from 0 to 15. A step is any change of the handshake
levels, their synchronized copies, the acknowledges, the quiet cycles, the
open flags or the resets of the 16-entry FIFO. Half of these later resets
come at a random point of the slow period after their step and half just
before an edge of the far clock, where the jitter below can delay the close
and request levels. They are a glitch or one cycle long. The read clock
slips by an eighth of its period in every episode, so equal clocks also meet
at every phase. Three resets are needed to reach a stale acknowledge that
matters: a side is reset while the far side still acknowledges its last
request, takes that acknowledge for the new request at once, and its short
request falls between two edges of a slow far side. The far side then learns
of the reset from the close level alone. Every episode ends with the probe.
A sweep run fails if some step never saw a later reset while the FIFO was
closed, or if either side of either FIFO never took a stale acknowledge.

Beside the scoreboard, the testbench checks the properties of the
`async_fifo_clear` proof as concurrent assertions:

| Assertion | Rule |
| --- | --- |
| `a_write_closed_in_reset`, `a_read_closed_in_reset` | a side is closed while its own reset is low, from its first clock edge on |
| `a_write_stops_in_read_reset`, `a_read_stops_in_write_reset` | after the far reset was low at three edges in a row, a side takes no transfer at the next edge |
| `a_pointers_agree` | with both sides open, the FIFO holds exactly the pushes since the write side opened less the pops since the read side opened |
| `a_pop_in_order` | with both sides open, a pop returns the tag after the last one, or after a clear the first tag pushed since the write side opened |

The third edge in a far reset covers a close level that a synchronizer takes
one edge late, in the proof's synchronizer model as in the jitter below.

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
| `sweep_<ratio>` | three resets per episode at every pair of handshake steps |

| Ratio | Write clock | Read clock |
| --- | --- | --- |
| `sample_core` | 75 MHz | 600 MHz |
| `core_sample` | 600 MHz | 75 MHz |
| `near` | 200 MHz | 200 MHz less up to 8 % |
| `equal` | 250 MHz | 250 MHz, random phase |

A run fails with `ERROR:` lines and `$fatal` on any scoreboard or reset
check, on a FIFO or testbench assertion, when the FIFO does not reopen, when
fewer than 1000 entries were read or the FIFO never filled, and when the
watchdog of four million read cycles expires.
