# Test programs of dv/tests/cases on Spike (included by the top Makefile, or run alone with
# make -f dv/spike/programs.mk <target>):
#   programs         ELF files, build/kernels/<program>.elf
#   traces           Spike runs with commit logging at both VLENs: per configuration
#                    build/kernels/<config>/<program>.{trace,mem,final.mem}; a program whose
#                    self-check fails stops the build
#   model-vs-spike   replays every trace through the C++ reference model (standalone tool)
# doc/units/programs.rst specifies the programs, the trace format and the installation.

KERNELS ?= build/kernels
RV_CC ?= riscv64-unknown-elf-gcc
RV_CFLAGS := -march=rv64gcv -mabi=lp64d -nostdlib -nostartfiles -static \
  -I dv/tests/cases/common -T dv/tests/cases/common/link.ld
RV_COMMON := dv/tests/cases/common/crt0.S dv/tests/cases/common/pip_test.h \
  dv/tests/cases/common/link.ld
PROGRAMS := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.S))))
PROGRAM_CONFIGS := edge_dsp sensor_hub
VLEN_edge_dsp := 512
VLEN_sensor_hub := 128
LANES_edge_dsp := 4
LANES_sensor_hub := 2
AXI_BYTES_edge_dsp := 32
AXI_BYTES_sensor_hub := 16
TRACES := $(foreach c,$(PROGRAM_CONFIGS),$(PROGRAMS:%=$(KERNELS)/$(c)/%.trace))
MODEL_SRC := $(filter-out %_dpi.cpp,$(wildcard dv/model/*.cpp))
MODEL_VS_SPIKE := $(KERNELS)/model_vs_spike

.PHONY: programs traces model-vs-spike
.DELETE_ON_ERROR:
.SECONDARY: $(PROGRAMS:%=$(KERNELS)/%.elf)

programs: $(PROGRAMS:%=$(KERNELS)/%.elf)

traces: $(TRACES)

$(KERNELS)/%.elf: dv/tests/cases/%.S $(RV_COMMON)
	@mkdir -p $(@D)
	$(RV_CC) $(RV_CFLAGS) dv/tests/cases/common/crt0.S $< -o $@

define trace_rule
$(KERNELS)/$(1)/%.trace: $(KERNELS)/%.elf dv/spike/trace.py
	python3 dv/spike/trace.py $$< $(KERNELS)/$(1)/$$* --vlen $(VLEN_$(1))
endef
$(foreach c,$(PROGRAM_CONFIGS),$(eval $(call trace_rule,$(c))))

$(MODEL_VS_SPIKE): dv/spike/model_vs_spike.cpp $(MODEL_SRC) $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	g++ -std=c++17 -O2 -Wall -Wextra -I . -DPIP_MODEL_VS_SPIKE_MAIN -o $@ \
	  dv/spike/model_vs_spike.cpp $(MODEL_SRC)

# Every program at every configuration; the last line counts them, as the test runner does.
model-vs-spike: $(MODEL_VS_SPIKE) $(TRACES)
	@pass=0; fail=0; \
	for c in $(PROGRAM_CONFIGS); do for p in $(PROGRAMS); do \
	  case $$c in edge_dsp) a="$(VLEN_edge_dsp) $(LANES_edge_dsp) $(AXI_BYTES_edge_dsp)";; \
	    *) a="$(VLEN_sensor_hub) $(LANES_sensor_hub) $(AXI_BYTES_sensor_hub)";; esac; \
	  if $(MODEL_VS_SPIKE) $(KERNELS)/$$c/$$p $$a > $(KERNELS)/$$c/$$p.model.log; then \
	    pass=$$((pass + 1)); echo "PASS $$c/$$p"; \
	  else fail=$$((fail + 1)); echo "FAIL $$c/$$p: $$(grep -m1 -v MISMATCH \
	    $(KERNELS)/$$c/$$p.model.log) ($(KERNELS)/$$c/$$p.model.log)"; fi; \
	done; done; echo "model-vs-spike: $$pass passed, $$fail failed"; test $$fail -eq 0
