# Bongor-NBLDPC build, lint and test entry points.
SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
JOBS       ?= $(shell nproc)
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
CXXFLAGS_MODEL := -O2 -std=c++17 -Wall -Wextra

# Verilated C++ goes through ccache when it is installed, so mutant builds that
# change one module recompile only that module's files
export OBJCACHE       ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR = 1

VFLAGS := --cc --exe --build -j $(JOBS) --assert --timing -Wall -Wno-fatal \
          -Irtl/include -CFLAGS "-O1 -std=c++17" -O2 --x-assign unique --x-initial unique

# Each unit's fragment appends to these.
TEST_TARGETS  :=
LINT_BUILDS   :=
ELAB_TOPS     :=
MUTANT_UNITS  :=

# The model fragment comes first because the others name its library in prerequisites
include dv/model/model.mk
include $(filter-out dv/model/model.mk,$(sort $(wildcard dv/*/*.mk syn/*.mk)))

.PHONY: all lint test elab mutants clean $(TEST_TARGETS)
all: lint test elab

test: $(TEST_TARGETS)
	@echo "test: $(words $(TEST_TARGETS)) test targets passed"

# LINT: every shipped build, as top:filelist pairs
LINT_WAIVERS = rtl/lint.vlt $(wildcard rtl/*/*.vlt)
lint:
	@set -e; for b in $(LINT_BUILDS); do \
	  top=$${b%%:*}; f=$${b#*:}; \
	  echo "lint $$top ($$f)"; \
	  $(VERILATOR) --lint-only -Wall -Irtl/include -f $$f --top-module $$top $(LINT_WAIVERS); \
	  $(SLANG) -q -Irtl/include -f $$f --top $$top; \
	done

# ELAB: Yosys reads each top through slang and must find no latch, loop, undriven or multiply driven net.
# The latch of the clock-gate cell is the one intended latch, so it is taken out of the check by its source.
elab:
	@set -e; mkdir -p $(BUILD)/elab; for b in $(ELAB_TOPS); do \
	  top=$${b%%:*}; f=$${b#*:}; \
	  echo "elab $$top"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$top.log -p "read_slang -Irtl/include -f $$f --top $$top; \
	    hierarchy -top $$top; proc; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr %u %u a:src=rtl/common/bgn_clk_gate.v* %d; \
	    flatten; opt_clean; check -assert -noinit"; \
	done

# MUTANTS: deliberate one-line test bugs of the table, each on a copy of the tree
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
