# OpenROAD flow settings shared by both configurations (ASAP7, 500 MHz). Included by
# syn/<config>/config.mk, which the flow's Makefile reads through DESIGN_CONFIG. Set by the
# caller (the synth and pnr targets of the repository Makefile):
#   PIP_CONFIG  configuration (edge_dsp or sensor_hub); its file list is rtl/<config>.f
#   PIP_TOP     top module (default pip_top; a unit for unit-level synthesis)
#   PIP_FLISTS  extra file lists (.f) or files for a unit top that rtl/core.f does not list yet
#   PIP_MACROS  ASAP7 RAM macros the RAM wrappers instantiate in this configuration

PIP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = $(or $(PIP_TOP),pip_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# File lists: "-f <list>" nests, "+incdir+<dir>" adds an include directory, "//" starts a
# comment; paths are relative to the repository root. A file named twice is read once.
pip_f_words = $(if $(1),$(shell sed -e 's://.*::' -e 's:^[[:space:]]*-f[[:space:]]*:@:' \
  $(PIP_ROOT)/$(1)))
pip_f_expand = $(foreach w,$(call pip_f_words,$(1)),$(if $(filter @%,$(w)),$(call \
  pip_f_expand,$(w:@%=%)),$(w)))
pip_uniq = $(if $(1),$(firstword $(1)) $(call pip_uniq,$(filter-out $(firstword $(1)),$(1))))
PIP_F_WORDS := $(call pip_uniq,$(foreach f,rtl/$(PIP_CONFIG).f $(PIP_FLISTS),$(if $(filter \
  %.f,$(f)),$(call pip_f_expand,$(f)),$(f))))
export VERILOG_FILES = $(addprefix $(PIP_ROOT)/,$(filter-out +%,$(PIP_F_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PIP_ROOT)/,$(patsubst +incdir+%,%,$(filter \
  +incdir+%,$(PIP_F_WORDS))))
# Constraints: pip_top.sdc, or syn/$(PIP_SDC) when set (make pnr SYN_TOP=<block> sets
# block.sdc, the partition budget of a block laid out on its own)
export SDC_FILE = $(PIP_ROOT)/syn/$(or $(PIP_SDC),pip_top.sdc)

# Synthesis: slang front end; SYNTHESIS drops the assertions, PIP_ASAP7_CELLS selects the
# ASAP7 clock-gate cell and RAM macros behind the common wrappers.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_DEFINES = -D SYNTHESIS -D PIP_ASAP7_CELLS
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
# Hierarchical synthesis: modules above SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents stay modules,
# so the report of syn/synth_timing.tcl gives cells, flops and area per unit instance, and the
# flow's ABC runs work on one module at a time instead of the flat netlist. The netlist is still
# timed whole.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000

# Corners: map at the slow corner, time at the slow (WC) and fast (BC) corners. The macro
# libraries have one corner and are read at both.
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PIP_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(PIP_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout (make pnr)
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
# Hold repair aims 20 ps above zero: the routed design is re-timed with extracted parasitics,
# where a repair to exactly 0 ps left -0.4 ps at the fast corner.
export HOLD_SLACK_MARGIN ?= 20
