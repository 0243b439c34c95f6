# Elaboration checks on the whole design before synthesis
# The Makefile reads the memory macros as black boxes first

# Processes are left to proc, so that it can report latches
read_slang --no-proc --ignore-assertions -I rtl/pkg -f rtl/bz_gnss.f --top bz_gnss_top
hierarchy -check -top bz_gnss_top
proc
flatten

# No latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*

# No combinational loop
# An incomplete always_comb comes out of read_slang as a loop, not a latch,
# so this check also finds the latches that the one above misses.
scc -expect 0

# No undriven or multiply driven net, no initial value
check -assert -noinit -initdrv
