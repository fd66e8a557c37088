# Pipit-VPU checks. Every target runs on each configuration in CONFIG (default: both).
#   make lint    Verilator -Wall and slang on pip_top, Verible format check of rtl/ and dv/
#   make test    dv/run_tests.py: builds and runs every bench in dv/tests (BENCH=glob selects);
#                with -jN it shares make's N job slots (.ci/run: make -k -j$(nproc))
#   make elab    Yosys (read_slang): no unintended latch, combinational loop, undriven or
#                multiply driven net, no asynchronous set or reset
#   make format  rewrites rtl/ and dv/ SystemVerilog files with the project's Verible settings
# A check whose tool is missing fails. BUILD=<dir> moves all output (default build).

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := all

CONFIG ?= edge_dsp sensor_hub
TOP := pip_top
BUILD ?= build
BENCH ?=
TIMEOUT ?= 300

# Verilator waivers (each with its reason) apply to lint and to test builds.
VLT := lint/verilator.vlt
VERIBLE := verible-verilog-format --flagfile=lint/verible-format.flags
# Generated files the formatter must not touch: lint/format-skip.txt, one path per line.
FORMAT_SKIP := $(shell sed -e 's/\#.*//' lint/format-skip.txt)
SV_FILES = $(filter-out $(FORMAT_SKIP),$(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort))

# Elaboration checks, run after proc on the hierarchy that read_slang keeps. pip_icg (named
# pip_icg$<instance path> when read_slang specializes it) holds the only intended latch.
LATCH_CELLS := t:$$dlatch t:$$adlatch %u t:$$dlatchsr %u t:$$sr %u
ASYNC_CELLS := t:$$adff t:$$adffe %u t:$$aldff %u t:$$aldffe %u t:$$dffsr %u t:$$dffsre %u
ICG_CELLS := pip_icg/* pip_icg$$*/* %u
ELAB_SCRIPT = read_slang --best-effort-hierarchy --ignore-assertions -f rtl/$*.f --top $(TOP); \
  hierarchy -check -top $(TOP); proc; \
  select -assert-none $(LATCH_CELLS) $(ICG_CELLS) %d; \
  select -assert-none $(ASYNC_CELLS); \
  flatten; check -assert; opt_clean; \
  write_rtlil $(BUILD)/$*/elab.il

LINT_VERILATOR := $(CONFIG:%=lint-verilator-%)
LINT_SLANG := $(CONFIG:%=lint-slang-%)
ELAB := $(CONFIG:%=elab-%)

.PHONY: all lint test elab format lint-format $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB)

all: lint test elab

lint: $(LINT_VERILATOR) $(LINT_SLANG) lint-format

$(LINT_VERILATOR): lint-verilator-%:
	verilator --lint-only --quiet-stats -Wall --top-module $(TOP) $(VLT) -f rtl/$*.f

$(LINT_SLANG): lint-slang-%:
	slang --quiet -f lint/slang.f --top $(TOP) -f rtl/$*.f

lint-format:
	@test -n "$(SV_FILES)" || { echo "lint-format: no .sv files under rtl/ or dv/"; exit 1; }
	$(VERIBLE) --verify --inplace $(SV_FILES)

# The spike_model bench reads the Spike traces of every program. The runner (+: it takes part
# in make's jobserver) runs its Verilator runs, C++ compiles and tests in make's job slots, so
# make -jN runs them beside the lint and elab jobs.
test: traces
	@rm -f $(BUILD)/test.summary
	+python3 dv/run_tests.py --build-dir $(BUILD) --timeout $(TIMEOUT) $(CONFIG:%=--config %) \
	  $(BENCH:%=--bench '%') --summary $(BUILD)/test.summary

# A wire left undriven is read as 'x by read_slang; after flatten it shows as a module-level
# connection to an x constant.
$(ELAB): elab-%:
	@mkdir -p $(BUILD)/$* && rm -f $(BUILD)/$*/elab.il
	tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
	  TMPDIR=$$tmp TERM=xterm yosys -q -l $(BUILD)/$*/elab.log -p '$(ELAB_SCRIPT)' || \
	  { grep -iE '^(error|warning)|: (error|warning):' $(BUILD)/$*/elab.log | head -20; exit 1; }
	@if grep -nE "^  connect .*[0-9]+'[01z]*x" $(BUILD)/$*/elab.il; then \
	  echo "elab $*: undriven nets above ($(BUILD)/$*/elab.il)"; exit 1; fi
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

elab: $(ELAB)

format:
	$(VERIBLE) --inplace $(SV_FILES)

include dv/spike/programs.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# ---------------------------------------------------------------------------------------------
# Synthesis and layout: the OpenROAD flow ($FLOW_HOME, ASAP7) with the settings in syn/
# (doc/units/syn.rst). Output in $(BUILD)/syn/<config>/; nothing of the kit is copied.
#   make synth [CONFIG=<config>] [SYN_TOP=<module> SYN_F=<file lists>]
#        synthesis and post-synthesis timing at the slow and fast corners (default edge_dsp,
#        pip_top; SYN_F adds the file lists of a unit top not yet in rtl/core.f); prints the
#        cell count, worst setup slack and worst paths per corner
#   make pnr   Sensor-Hub through detailed route, then routed timing at both corners and the
#        router's DRC count (not in CI: about an hour)
SYN_CONFIG := $(if $(filter command line environment,$(origin CONFIG)),$(CONFIG),edge_dsp)
SYN_TOP ?= pip_top
SYN_F ?=
SYN_ORFS = tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
  TMPDIR=$$tmp TERM=xterm $(MAKE) --no-print-directory -C "$(FLOW_HOME)" \
  DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk WORK_HOME=$(abspath $(BUILD))/syn/$* \
  PIP_TOP=$(SYN_TOP) PIP_FLISTS='$(SYN_F)'
SYN_LOG = $(BUILD)/syn/$*/$(SYN_TOP)

.PHONY: synth pnr syn-tools $(SYN_CONFIG:%=synth-%) pnr-sensor_hub

syn-tools:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "syn: FLOW_HOME is not an OpenROAD flow"; exit 1; }
	@for t in yosys openroad; do command -v $$t >/dev/null || { echo "syn: no $$t"; exit 1; }; done

synth: $(SYN_CONFIG:%=synth-%)

$(SYN_CONFIG:%=synth-%): synth-%: syn-tools
	@mkdir -p $(BUILD)/syn/$*
	@echo "synth $*: $(SYN_TOP), log $(SYN_LOG).synth.log"
	@$(SYN_ORFS) synth > $(SYN_LOG).synth.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).synth.log | head -20; exit 1; }
	@$(SYN_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl \
	  RUN_LOG_NAME_STEM=1_3_synth_timing > $(SYN_LOG).timing.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).timing.log | head -20; exit 1; }
	@grep '^synth: ' $(SYN_LOG).timing.log | sed 's/^synth: //' | tee $(SYN_LOG).summary
	@for c in WC BC; do grep -q "^$(SYN_TOP) $$c worst setup slack -\?[0-9]" $(SYN_LOG).summary || \
	  { echo "synth $*: no $$c timing in $(SYN_LOG).timing.log"; exit 1; }; done
	@grep -q "^$(SYN_TOP) cells [0-9]" $(SYN_LOG).summary || \
	  { echo "synth $*: no cell count in $(SYN_LOG).timing.log"; exit 1; }

pnr: pnr-sensor_hub

pnr-sensor_hub: pnr-%: syn-tools
	@mkdir -p $(BUILD)/syn/$*
	@echo "pnr $*: $(SYN_TOP), log $(SYN_LOG).pnr.log"
	@$(SYN_ORFS) route > $(SYN_LOG).pnr.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).pnr.log | head -20; exit 1; }
	@$(SYN_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=5_4_pnr_check > $(SYN_LOG).pnr_check.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).pnr_check.log | head -20; exit 1; }
	@grep '^pnr: ' $(SYN_LOG).pnr_check.log | sed 's/^pnr: //' | tee $(SYN_LOG).pnr.summary
	@grep -qx "$(SYN_TOP) routed, no DRC violation, no negative slack" $(SYN_LOG).pnr.summary
