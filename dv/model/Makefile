# Builds the reference model library and runs its self-test (output in build/model/).
# Usage from the repository root: make -C dv/model test
ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
OUT   := $(ROOT)/build/model
CXX   ?= g++
FLAGS := -std=c++17 -O2 -Wall -Wextra
SRCS  := pip_model.cpp pip_model_decode.cpp pip_model_exec.cpp pip_model_mem.cpp \
         pip_model_fp.cpp
OBJS  := $(SRCS:%.cpp=$(OUT)/%.o)

.PHONY: all test clean
all: $(OUT)/libpip_model.a

$(OUT)/%.o: %.cpp pip_model.h pip_model_int.h
	@mkdir -p $(OUT)
	$(CXX) $(FLAGS) -c $< -o $@

$(OUT)/libpip_model.a: $(OBJS)
	ar rcs $@ $^

$(OUT)/pip_model_test: test/pip_model_test.cpp $(OUT)/libpip_model.a pip_model.h
	$(CXX) $(FLAGS) $< -L$(OUT) -lpip_model -o $@

# The FP test compares with the host FPU: its arithmetic must honour the dynamic rounding mode.
$(OUT)/pip_model_fp_test: test/pip_model_fp_test.cpp $(OUT)/libpip_model.a pip_model_int.h
	$(CXX) $(FLAGS) -frounding-math -ffp-contract=off $< -L$(OUT) -lpip_model -lm -o $@

test: $(OUT)/pip_model_test $(OUT)/pip_model_fp_test
	$(OUT)/pip_model_test
	$(OUT)/pip_model_fp_test

clean:
	rm -rf $(OUT)
