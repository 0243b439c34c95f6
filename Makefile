# Batz-GNSS lint, test, elaboration, mutant and flow targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
FLOW_HOME ?= /opt/orfs/flow
FLOW_BUILD ?= $(BUILD)/flow
TEST_TIMEOUT ?= 1500

# Units whose mutants join CI once their own tests pass
CI_MUTANT_UNITS ?= sample_in block_buf chan_sched replica corr_slice integ loop_proc sync acq meas host \
  dma host_regs host_window acq_lfsr_jump acq_capture acq_fft acq_search acq_peak acq_code_port \
  async_fifo host_irq top

RTL_LIST := rtl/bz_gnss.f

# Simulation models of the memory macros, which lint needs as well
MODEL_LIST := dv/ram_models/files.f

# ASAP7 memory macros, read as black boxes from the flow's platform
MACROS := fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64
MACRO_LIBS := $(foreach m,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
LINT_TOPS := bz_gnss_top bz_gnss_small

# Every RTL file must be left unchanged by Verible with the flags in lint/verible.flags
VERIBLE_FILES := $(wildcard rtl/*/*.sv) lint/bz_gnss_small.sv
ELAB_TOPS := bz_gnss_top

# The flow runs in a clean make so that none of our variables leak into it
FLOW_MAKE = env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
            make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
            WORK_HOME=$(abspath $(FLOW_BUILD)) NUM_CORES=$(JOBS)

# Yosys's abc hangs where TMPDIR is long
export TMPDIR := /tmp
export PYTHONDONTWRITEBYTECODE := 1

.PHONY: all lint test elab coverage formal long mutants mutants-ci accuracy acq-full synth synth-unit pnr gates clean

all: lint test elab

# Lint
# Each shipped build is linted by Verilator and slang, after the format check. The small
# configuration goes through a wrapper because a struct parameter
# cannot be given with -G.
lint:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	command -v verible-verilog-format > /dev/null || { echo "FAIL  verible-verilog-format not found"; exit 1; }; \
	for file in $(VERIBLE_FILES); do \
	  verible-verilog-format --flagfile=lint/verible.flags --verify $$file > /dev/null 2>&1 || \
	    { echo "FAIL  verible format $$file"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && echo "PASS  verible format"; \
	for top in $(LINT_TOPS); do \
	  log=$(BUILD)/lint/verilator_$$top.log; \
	  if verilator --lint-only -Wall -Irtl/pkg lint/verilator.vlt -f $(RTL_LIST) -f $(MODEL_LIST) \
	       lint/bz_gnss_small.sv --top-module $$top > $$log 2>&1; then \
	    echo "PASS  verilator $$top"; \
	  else \
	    cat $$log; echo "FAIL  verilator $$top"; status=1; \
	  fi; \
	  log=$(BUILD)/lint/slang_$$top.log; \
	  if slang -f lint/slang.f -Irtl/pkg -f $(RTL_LIST) -f $(MODEL_LIST) lint/bz_gnss_small.sv \
	       --top $$top > $$log 2>&1; then \
	    echo "PASS  slang $$top"; \
	  else \
	    cat $$log; echo "FAIL  slang $$top"; status=1; \
	  fi; \
	done; \
	exit $$status

# Simulation
# The tracking model's own test runs first, since every track run leans on it
test:
	@mkdir -p $(BUILD)/model
	gcc -std=c99 -O1 -Wall -Wextra -Werror -o $(BUILD)/model/bz_model_test \
	  dv/model/tests/bz_model_test.c dv/model/bz_track_model.c dv/model/bz_siggen.c -lm
	$(BUILD)/model/bz_model_test
	gcc -std=c99 -O1 -Wall -Wextra -Werror -o $(BUILD)/model/bz_loop_model_test \
	  dv/model/tests/bz_loop_model_test.c dv/model/bz_loop_model.c -lm
	$(BUILD)/model/bz_loop_model_test
	gcc -std=c99 -O1 -Wall -Wextra -Werror -o $(BUILD)/model/bz_loop_closed_test \
	  dv/model/tests/bz_loop_closed_test.c dv/model/bz_track_model.c dv/model/bz_loop_model.c \
	  dv/model/bz_siggen.c dv/model/bz_sync_model.c -lm
	$(BUILD)/model/bz_loop_closed_test
	gcc -std=c99 -O1 -Wall -Wextra -Werror -o $(BUILD)/model/bz_acq_model_test \
	  dv/model/tests/bz_acq_model_test.c dv/model/bz_acq_model.c -lm
	$(BUILD)/model/bz_acq_model_test $(BUILD)/model
	gcc -std=c99 -O1 -Wall -Wextra -Werror -o $(BUILD)/model/bz_sync_model_test \
	  dv/model/tests/bz_sync_model_test.c dv/model/bz_sync_model.c
	$(BUILD)/model/bz_sync_model_test
	$(PYTHON) scripts/bench.py --build $(BUILD)/sim --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT)

# Coverage of the shipped RTL, from the data that the test runs wrote
coverage:
	$(PYTHON) scripts/coverage.py --build $(BUILD)/sim --out $(BUILD)/coverage

# Runs at full size, outside CI, each with a shorter run of its check in make test
long:
	$(PYTHON) scripts/bench.py --build $(BUILD)/long --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout 3600 --list long.list

# Elaboration checks
elab:
	@mkdir -p $(BUILD)/elab
	@status=0; \
	for top in $(ELAB_TOPS); do \
	  sed "s/bz_gnss_top/$$top/g" syn/elab.ys > $(BUILD)/elab/elab_$$top.ys; \
	  if yosys -q -l $(BUILD)/elab/elab_$$top.log -p "read_liberty -lib $(MACRO_LIBS)" \
	       -p "script $(BUILD)/elab/elab_$$top.ys" > /dev/null 2>&1; then \
	    echo "PASS  elab $$top"; \
	  else \
	    grep -E "ERROR|Warning|problem" $(BUILD)/elab/elab_$$top.log | head -40; \
	    echo "FAIL  elab $$top (log: $(BUILD)/elab/elab_$$top.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# Mutants
# The unmutated runs are taken from the last make test when no source is newer
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) --reuse $(BUILD)/sim

# CI leaves out the known survivors of dv/mutants/known.tsv, which count
# neither way and need a full rebuild each, and takes a proved survivor by its
# proof alone. make mutants runs both through their tests.
mutants-ci:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) --units $(CI_MUTANT_UNITS) --reuse $(BUILD)/sim --skip-known \
	  --prove-first

# SymbiYosys proofs at small sizes, listed in dv/formal/run.py
formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal

# Accuracy campaign, outside CI: every point against the double-precision
# receiver. A point that misses its target fails the target.
accuracy:
	$(PYTHON) scripts/accuracy.py --build $(BUILD)/accuracy --cache $(BUILD)/ccache --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT)

# The acquisition target on the full-size top level, outside CI: 41 bins at
# 16,384 points with K = 4 and a code miss, about 12 minutes of simulation
acq-full:
	$(PYTHON) dv/top_acq_full/run.py --build $(BUILD)/top_acq_full --cache $(BUILD)/ccache \
	  --jobs $(JOBS)

# OpenROAD flow, outside CI
synth:
	@mkdir -p $(FLOW_BUILD)
	cd $(FLOW_BUILD) && $(FLOW_MAKE) synth
	cd $(FLOW_BUILD) && $(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=synth_timing run
	cd $(FLOW_BUILD) && $(FLOW_MAKE) RUN_SCRIPT=$(CURDIR)/syn/repair_timing.tcl \
	  RUN_LOG_NAME_STEM=repair_timing run

# One unit as its own top, e.g. make synth-unit UNIT=bz_corr_slice
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	@mkdir -p $(FLOW_BUILD)
	cd $(FLOW_BUILD) && $(FLOW_MAKE) DESIGN_NAME=$(UNIT) synth
	cd $(FLOW_BUILD) && $(FLOW_MAKE) DESIGN_NAME=$(UNIT) RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=synth_timing run
	cd $(FLOW_BUILD) && $(FLOW_MAKE) DESIGN_NAME=$(UNIT) RUN_SCRIPT=$(CURDIR)/syn/repair_timing.tcl \
	  RUN_LOG_NAME_STEM=repair_timing run

# Layout of one flow top at the small configuration, e.g.
# make pnr PNR_DESIGN=bz_sample_in_small. The check script fails on any
# missing figure. The gate-level run is a target of its own, because it
# reads the small top's synthesized netlist and not a layout.
PNR_DESIGN ?= bz_gnss_small
PNR_REPORTS = $(FLOW_BUILD)/reports/asap7/$(PNR_DESIGN)/base
PNR_LOGS = $(FLOW_BUILD)/logs/asap7/$(PNR_DESIGN)/base

pnr:
	@mkdir -p $(FLOW_BUILD)
	cd $(FLOW_BUILD) && $(FLOW_MAKE) DESIGN_NAME=$(PNR_DESIGN) finish
	cd $(FLOW_BUILD) && $(FLOW_MAKE) DESIGN_NAME=$(PNR_DESIGN) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=pnr_report run
	$(PYTHON) scripts/pnr_check.py --reports $(PNR_REPORTS) --log $(PNR_LOGS)/pnr_report.log \
	  --route-log $(PNR_LOGS)/5_2_route.log

# Gate-level run of the small top's synthesized netlist in Icarus
GATE_NETLIST ?= $(FLOW_BUILD)/results/asap7/bz_gnss_small/base/1_2_yosys.v
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gates:
	@test -f $(GATE_NETLIST) || { echo "FAIL  no netlist $(GATE_NETLIST), run make synth-unit UNIT=bz_gnss_small"; exit 1; }
	@mkdir -p $(BUILD)/gates
	iverilog -g2012 -DBZ_GATES -o $(BUILD)/gates/tb_gates -s tb_gates dv/gates/tb_gates.sv $(GATE_NETLIST) \
	  $(CELL_MODELS) $(shell cat $(MODEL_LIST))
	vvp -n $(BUILD)/gates/tb_gates | tee $(BUILD)/gates/tb_gates.log
	@grep -q "^PASS  gates" $(BUILD)/gates/tb_gates.log

clean:
	rm -rf $(BUILD)
