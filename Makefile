# Pipit-VPU checks. Every target runs on each configuration in CONFIG (default: both).
#   make lint    Verilator -Wall and slang on pip_top, Verible format check of rtl/ and dv/
#   make test    dv/run_tests.py: builds and runs every bench in dv/tests (BENCH=glob selects);
#                with -jN it shares make's N job slots (.ci/run: make -k -j$(nproc))
#   make elab    Yosys (read_slang): no unintended latch, combinational loop, undriven or
#                multiply driven net, no asynchronous set or reset; the RAM macros of the
#                synthesis view are the PIP_MACROS of syn/<config>/config.mk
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
# The OpenROAD flow and its ASAP7 platform (make elab reads the kit's Liberty, make synth and
# make pnr run the flow); the machines set FLOW_HOME, the default is where they install it.
FLOW_HOME ?= /opt/orfs/flow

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
# Macro check: the synthesis view (SYNTHESIS, PIP_ASAP7_CELLS) read again with the kit's clock
# gate and RAM macros as black boxes; the macros it instantiates must be exactly the PIP_MACROS
# of syn/<config>/config.mk, whose Liberty and LEF files synthesis and layout read.
KIT_NLDM := $(FLOW_HOME)/platforms/asap7/lib/NLDM
KIT_LIBS = $(KIT_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $(wildcard $(KIT_NLDM)/fake*.lib)
ELAB_SCRIPT = read_slang --best-effort-hierarchy --ignore-assertions -f rtl/$*.f --top $(TOP); \
  hierarchy -check -top $(TOP); proc; \
  select -assert-none $(LATCH_CELLS) $(ICG_CELLS) %d; \
  select -assert-none $(ASYNC_CELLS); \
  flatten; check -assert; opt_clean; \
  write_rtlil $(BUILD)/$*/elab.il; \
  design -reset; read_liberty -lib $(KIT_LIBS); \
  read_slang -D SYNTHESIS -D PIP_ASAP7_CELLS --ignore-assertions -f rtl/$*.f --top $(TOP); \
  hierarchy -top $(TOP) -purge_lib; tee -q -o $(BUILD)/$*/macros.txt ls =*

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
	@mkdir -p $(BUILD)/$* && rm -f $(BUILD)/$*/elab.il $(BUILD)/$*/macros.txt
	tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
	  TMPDIR=$$tmp TERM=xterm yosys -q -l $(BUILD)/$*/elab.log -p '$(ELAB_SCRIPT)' || \
	  { grep -iE '^(error|warning)|: (error|warning):' $(BUILD)/$*/elab.log | head -20; exit 1; }
	@if grep -nE "^  connect .*[0-9]+'[01z]*x" $(BUILD)/$*/elab.il; then \
	  echo "elab $*: undriven nets above ($(BUILD)/$*/elab.il)"; exit 1; fi
	@want=$$({ sed -n 's/^export PIP_MACROS *= *//p' syn/$*/config.mk || true; } | xargs -n1 | \
	    sort | xargs); \
	  got=$$({ grep -oE '^ *fake(ram|regfile)[0-9A-Za-z_]*$$' $(BUILD)/$*/macros.txt || true; } | \
	    sort | xargs); \
	  test -n "$$want" || { echo "elab $*: no PIP_MACROS in syn/$*/config.mk"; exit 1; }; \
	  test -n "$$got" || { echo "elab $*: no macro in $(BUILD)/$*/macros.txt"; exit 1; }; \
	  test "$$got" = "$$want" || { echo "elab $*: the design instantiates $$got;" \
	    "syn/$*/config.mk has PIP_MACROS = $$want"; exit 1; }
	@echo "elab $*: no latch, loop, undriven or multiply driven net; macros as PIP_MACROS"

elab: $(ELAB)

format:
	$(VERIBLE) --inplace $(SV_FILES)

include dv/spike/programs.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

# ---------------------------------------------------------------------------------------------
# Netlist smoke test (doc/test-plan.rst, "Netlist smoke test"): the smoke_* tests of the top_vpu
# bench in port-only mode on tb_top_smoke, which binds nothing into pip_top (the bench's file
# list without its probes, checker and harness), on the RTL or on a gate-level netlist.
#   make smoke [CONFIG=<config>] [NETLIST=<netlist.v>]
#        default sensor_hub; NETLIST: a netlist of pip_top or of one unit, whose modules take
#        the place of the RTL modules of the same names (Verilator keeps the first declaration),
#        with the kit's combinational cell models where they lie ($(SMOKE_CELLS)), the project's
#        models of its sequential cells and of the RAM macros under their names; output in
#        $(BUILD)/smoke/<config>/<rtl|netlist_<top>>/, wall time and peak memory in its summary
SMOKE_CONFIG := $(if $(filter command line environment,$(origin CONFIG)),$(CONFIG),sensor_hub)
NETLIST ?=
# The netlist's top module (its first module with a plain name), which names the output folder
NETLIST_TOP := $(if $(NETLIST),$(shell grep -m1 -oE '^module [A-Za-z_][A-Za-z0-9_]*' \
  $(NETLIST) 2>/dev/null | cut -d' ' -f2))
SMOKE_DIR = $(BUILD)/smoke/$(SMOKE_CONFIG)/$(if $(NETLIST),netlist_$(NETLIST_TOP),rtl)
SMOKE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# The kit's combinational cells where they lie; its sequential cells from the project's models
# (dv/cells/asap7_seq.sv: the kit's primitive-based flops do not sample in Verilator as the RTL's
# flops on the same clock do)
SMOKE_CELL_FILES = dv/cells/asap7_seq.sv $(addprefix $(SMOKE_CELLS)/, \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v empty.v)
# A netlist instantiates the RAM macros by name; the kit's own Verilog of them does not hold its
# read data (common-cells specification, "Flop or macro"), so the project's models stand in.
SMOKE_MACROS := dv/macros/macros.f
# Files of the top_vpu bench that bind into the design or read inside it
SMOKE_DROP := -e '_probe\.sv$$' -e 'pip_top_checker\.f$$' -e 'tb_harness\.sv$$' \
  -e 'tb_top_vpu\.sv$$' -e '^--top-module'
SMOKE_VFLAGS := --cc --exe --main --timing --assert -Wall --x-initial unique --x-assign unique \
  -O3 -CFLAGS -I$(CURDIR) --quiet-stats --output-groups 8 lint/verilator.vlt \
  lint/verilator-test.vlt dv/tests/top_vpu/smoke.vlt
# The cell models: Verilog-1995 primitives and specify blocks (ignored), one timescale
SMOKE_NL_FLAGS := -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-MODDUP \
  -Wno-TIMESCALEMOD --timescale 1ns/10ps
SMOKE_TESTS = $(shell sed -n 's/^\(smoke_[A-Za-z0-9_]*\) .*/\1/p' dv/tests/top_vpu/tests.list)
TIME := /usr/bin/time -f '%e s wall, %M KB peak'

.PHONY: smoke

smoke: traces
	@test -z "$(NETLIST)" || test -f "$(NETLIST)" || { echo "smoke: no netlist $(NETLIST)"; exit 1; }
	@test -z "$(NETLIST)" || test -f $(SMOKE_CELLS)/empty.v || \
	  { echo "smoke: no cell models in $(SMOKE_CELLS)"; exit 1; }
	@test -n "$(SMOKE_TESTS)" || { echo "smoke: no smoke_ test in tests.list"; exit 1; }
	@mkdir -p $(SMOKE_DIR) && rm -f $(SMOKE_DIR)/summary
	@grep -v $(SMOKE_DROP) dv/tests/top_vpu/tb.f > $(SMOKE_DIR)/smoke.f
	@echo dv/tests/top_vpu/tb_top_smoke.sv >> $(SMOKE_DIR)/smoke.f
	@if grep -lE '^\s*bind\s' $$(grep -E '^dv/.*\.sv$$' $(SMOKE_DIR)/smoke.f); then \
	  echo "smoke: the files above bind into the design"; exit 1; fi
	@echo "smoke $(SMOKE_CONFIG): $(or $(NETLIST),RTL), log $(SMOKE_DIR)/build.log"
	@$(TIME) -o $(SMOKE_DIR)/verilator.time verilator $(SMOKE_VFLAGS) \
	  $(if $(NETLIST),$(SMOKE_NL_FLAGS)) --Mdir $(SMOKE_DIR)/obj -o sim \
	  --top-module tb_top_smoke $(NETLIST) $(if $(NETLIST),$(SMOKE_CELL_FILES) -f $(SMOKE_MACROS)) \
	  -f rtl/$(SMOKE_CONFIG).f -f $(SMOKE_DIR)/smoke.f > $(SMOKE_DIR)/build.log 2>&1 || \
	  { grep -E '%Error' $(SMOKE_DIR)/build.log | head -20; exit 1; }
	@$(TIME) -o $(SMOKE_DIR)/compile.time $(MAKE) --no-print-directory -C $(SMOKE_DIR)/obj \
	  -f Vtb_top_smoke.mk OPT_FAST=-O1 OPT_SLOW=-O0 sim >> $(SMOKE_DIR)/build.log 2>&1 || \
	  { grep -E 'error' $(SMOKE_DIR)/build.log | head -20; exit 1; }
	@echo "build: verilator $$(cat $(SMOKE_DIR)/verilator.time), C++ $$(cat \
	  $(SMOKE_DIR)/compile.time)" | tee $(SMOKE_DIR)/summary
	@fail=0; for t in $(SMOKE_TESTS); do \
	  args=$$(sed -n "s/^$$t  *\(all\|$(SMOKE_CONFIG)\)  *//p" dv/tests/top_vpu/tests.list); \
	  test -n "$$args" || continue; \
	  seed=$$(echo "$$args" | sed -n 's/.*+seed=\([0-9]*\).*/\1/p'); \
	  $(TIME) -o $(SMOKE_DIR)/$$t.time $(SMOKE_DIR)/obj/sim +verilator+rand+reset+2 \
	    +verilator+seed+$${seed:-1} $$args > $(SMOKE_DIR)/$$t.log 2>&1 || true; \
	  if grep -qx 'TEST PASSED' $(SMOKE_DIR)/$$t.log && \
	    ! grep -qE 'TEST FAILED|%Error|%Fatal|Assertion failed' $(SMOKE_DIR)/$$t.log; then \
	    r=PASS; else r=FAIL; fail=1; fi; \
	  echo "$$r $$t: $$(cat $(SMOKE_DIR)/$$t.time) ($(SMOKE_DIR)/$$t.log)" | \
	    tee -a $(SMOKE_DIR)/summary; \
	done; test $$fail = 0

# ---------------------------------------------------------------------------------------------
# Synthesis and layout: the OpenROAD flow ($FLOW_HOME, ASAP7) with the settings in syn/
# (doc/units/syn.rst). Output in $(BUILD)/syn/<config>/; nothing of the kit is copied.
#   make synth [CONFIG=<config>] [SYN_TOP=<module> SYN_F=<file lists>]
#        synthesis and post-synthesis timing at the slow and fast corners (default edge_dsp,
#        pip_top; SYN_F adds the file lists of a unit top not yet in rtl/core.f); prints the
#        cell count, worst setup slack and worst paths per corner
#   make pnr [SYN_TOP=<block>] [PNR_SMOKE=0]
#        Sensor-Hub pip_top, or one partition block with the block budget of syn/block.sdc,
#        through detailed route, then routed timing at both corners, the router's DRC count and
#        the smoke step: make smoke on the routed netlist (a block's netlist in place of its
#        RTL in pip_top); PNR_SMOKE=0 leaves the smoke step out (not in CI: about an hour per
#        30,000 cells, the smoke build 20 to 60 minutes more)
SYN_CONFIG := $(if $(filter command line environment,$(origin CONFIG)),$(CONFIG),edge_dsp)
SYN_TOP ?= pip_top
SYN_F ?=
SYN_ORFS = tmp=$$(mktemp -d /tmp/pip.XXXXXX) && trap 'rm -rf "$$tmp"' EXIT && \
  TMPDIR=$$tmp TERM=xterm $(MAKE) --no-print-directory -C "$(FLOW_HOME)" \
  DESIGN_CONFIG=$(CURDIR)/syn/$*/config.mk WORK_HOME=$(abspath $(BUILD))/syn/$* \
  PIP_TOP=$(SYN_TOP) PIP_FLISTS='$(SYN_F)'
SYN_LOG = $(BUILD)/syn/$*/$(SYN_TOP)
PNR_SDC = $(if $(filter pip_top,$(SYN_TOP)),,block.sdc)
PNR_SMOKE ?= 1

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
	@$(SYN_ORFS) PIP_SDC=$(PNR_SDC) route > $(SYN_LOG).pnr.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).pnr.log | head -20; exit 1; }
	@$(SYN_ORFS) PIP_SDC=$(PNR_SDC) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl \
	  RUN_LOG_NAME_STEM=5_4_pnr_check > $(SYN_LOG).pnr_check.log 2>&1 || \
	  { grep -iE 'error' $(SYN_LOG).pnr_check.log | head -20; exit 1; }
	@grep '^pnr: ' $(SYN_LOG).pnr_check.log | sed 's/^pnr: //' | tee $(SYN_LOG).pnr.summary
	@ok=1; if [ "$(PNR_SMOKE)" = 1 ]; then $(MAKE) --no-print-directory smoke CONFIG=$* \
	  NETLIST=$(BUILD)/syn/$*/results/asap7/$(SYN_TOP)/base/5_route.v || ok=0; \
	  else echo "pnr $*: smoke step not run (PNR_SMOKE=0)"; ok=0; fi; \
	  grep -qx "$(SYN_TOP) routed, no DRC violation, no negative slack" \
	    $(SYN_LOG).pnr.summary || ok=0; test $$ok = 1
