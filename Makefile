SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
JOBS       ?= 2
MUTANT_JOBS ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))
# Plusargs of every simulation run. The mutant runner sets them in its copies of the tree only.
MUTANT_ARGS ?=
CXXFLAGS_MODEL := -O2 -std=c++17 -Wall -Wextra

# Verilated C++ goes through ccache when it is installed, so mutant builds that
# change one module recompile only that module's files. Every copy of the tree
# keeps the first CCACHE_DIR but takes its own directory as the base, so that
# the copies hash the same relative paths.
export OBJCACHE       ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR = 1

# Verilator groups its C++ into a few large files when it builds in parallel. That is
# turned off, so that ccache sees every class file on its own and a mutant recompiles
# only the files it changes.
# The code that runs every cycle is compiled at -O1 and the code that runs once at start
# (the __Slow files, a third of the top model) at -O0, which compiles three times faster.
# -Os, Verilator's default for the first, compiles slower than -O1 on these files.
VERILATOR_CXX_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS_LIB := --cc --build -j $(JOBS) --assert --timing -Wall -Wno-fatal --output-groups 0 \
              -Irtl/include -CFLAGS -std=c++17 -MAKEFLAGS "$(VERILATOR_CXX_OPT)" \
              -O2 --x-assign unique --x-initial unique
VFLAGS     := $(VFLAGS_LIB) --exe

# LANE LIBRARIES
# The sixteen-lane units (check-node lanes, v2c and variable-node lanes) are each Verilated
# once per run as a library and linked into every build that holds them, so the lane code is
# compiled once instead of once per instance. Verilator's own --hierarchical run cannot be
# used, because it binds the lane checker to the library stub and fails, so lane_sources
# swaps the stubs in for the lane sources by hand.
LANE_MODULES := bgn_cnu_lane bgn_sch_v2c_lane bgn_sch_vnu_lane

LANE_INPUTS_bgn_cnu_lane     := -f rtl/cnu/cnu_lint.f -f rtl/cnu/cnu_chk.f
LANE_SRCS_bgn_cnu_lane       := rtl/cnu/bgn_cnu_lane.v rtl/cnu/bgn_cnu_lane_chk.sv
LANE_INPUTS_bgn_sch_v2c_lane := -f rtl/common/common.f rtl/sch/bgn_sch_v2c_lane.v
LANE_SRCS_bgn_sch_v2c_lane   := rtl/sch/bgn_sch_v2c_lane.v
LANE_INPUTS_bgn_sch_vnu_lane := -f rtl/common/common.f rtl/sch/bgn_sch_vnu_lane.v
LANE_SRCS_bgn_sch_vnu_lane   := rtl/sch/bgn_sch_vnu_lane.v

LANE_SRCS := $(foreach lane,$(LANE_MODULES),$(LANE_SRCS_$(lane)))
LANE_LIBS := $(foreach lane,$(LANE_MODULES),$(BUILD)/lane-$(lane)/lib$(lane).a)
LANE_DEPS := $(wildcard rtl/*/*.f rtl/cnu/*.v rtl/cnu/*.sv rtl/sch/*_lane.v rtl/common/*.v rtl/include/*.vh)

# Source files of nested file lists, each once and in order
flist_files = $(shell awk 'function walk(file, line, word) { \
  while ((getline line < file) > 0) { \
    if (split(line, word) == 0) continue; \
    if (word[1] == "-f") walk(word[2]); else if (!seen[word[1]]++) print word[1] } \
  close(file) } \
  BEGIN { for (i = 1; i < ARGC; i++) walk(ARGV[i]) }' $(1))

# Lanes whose first source file the given lists hold
lanes_in = $(foreach lane,$(LANE_MODULES),$(if $(filter $(firstword $(LANE_SRCS_$(lane))),$(2)),$(lane)))

# Verilator inputs for file lists, with each lane they hold replaced by its stub and library,
# taken from the build folder or from the folder given second
lane_sources = $(foreach lane,$(call lanes_in,,$(call flist_files,$(1))),$(or $(2),$(BUILD))/lane-$(lane)/$(lane).sv) \
               $(filter-out $(LANE_SRCS),$(call flist_files,$(1))) \
               $(foreach lane,$(call lanes_in,,$(call flist_files,$(1))),$(abspath $(or $(2),$(BUILD))/lane-$(lane)/lib$(lane).a))

# Library prerequisites of the given file lists
lane_libs = $(foreach lane,$(call lanes_in,,$(call flist_files,$(1))),$(BUILD)/lane-$(lane)/lib$(lane).a)

# Library of lane $(1) in folder $(2), built with the Verilator defines $(3) after the checks $(4).
# A configuration other than the default takes a folder of its own.
define lane_rule
$(2)/lane-$(1)/lib$(1).a: $(LANE_DEPS) $(if $(4),| $(4))
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS_LIB) $(3) --top-module $(1) --lib-create $(1) --Mdir $$(@D) $$(LANE_INPUTS_$(1)) \
	  > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach lane,$(LANE_MODULES),$(eval $(call lane_rule,$(lane),$(BUILD))))

# Each unit's fragment appends to these.
TEST_TARGETS  :=
REGRESS_TARGETS :=
LINT_BUILDS   :=
ELAB_TOPS     :=
MUTANT_UNITS  :=

# The model fragment comes first because the others name its library in prerequisites
include dv/model/model.mk
include $(filter-out dv/model/model.mk,$(sort $(wildcard dv/*/*.mk syn/*.mk)))

# MODELS ALONE
# model-<test> builds the model of a test target without running it, so the mutant
# runner can tell a build failure from a kill
MODEL_TARGETS := $(patsubst TEST_MODEL_%,model-%,$(filter TEST_MODEL_%,$(.VARIABLES)))
$(foreach target,$(MODEL_TARGETS),$(eval $(target): $(TEST_MODEL_$(target:model-%=%))))

.PHONY: all lint test elab mutants regress clean $(TEST_TARGETS) $(MODEL_TARGETS)
all: lint test elab

test: $(TEST_TARGETS)
	@echo "test: $(words $(TEST_TARGETS)) test targets passed"

# Long random runs, outside CI
regress: $(REGRESS_TARGETS)
	@echo "regress: $(words $(REGRESS_TARGETS)) targets passed"

# LINT: every shipped build, as top:filelist pairs
# Each pair is its own target, numbered, so that the pairs run in parallel under make -j.
# A list made in the build folder is built first.
LINT_WAIVERS = rtl/lint.vlt $(wildcard rtl/*/*.vlt)
LINT_TARGETS := $(addprefix lint-,$(shell seq 1 $(words $(LINT_BUILDS))))

define lint_rule
.PHONY: lint-$(1)
lint-$(1): $(filter $(BUILD)/%,$(3))
	@echo "lint $(2) ($(3))"
	@$(VERILATOR) --lint-only -Wall -Irtl/include -f $(3) --top-module $(2) $(LINT_WAIVERS)
	@$(SLANG) -q -Irtl/include -f $(3) --top $(2)
endef
$(foreach n,$(shell seq 1 $(words $(LINT_BUILDS))),$(eval $(call lint_rule,$(n),$(firstword $(subst :, ,$(word $(n),$(LINT_BUILDS)))),$(lastword $(subst :, ,$(word $(n),$(LINT_BUILDS)))))))

lint: $(LINT_TARGETS)

# ELAB: Yosys reads each top through slang and must find no latch, loop, undriven or multiply driven net.
# ELAB_OPTS_<top> adds slang options for one top.
# The latch of the clock-gate cell is the one intended latch, so it is taken out of the check by its source.
ELAB_TARGETS := $(addprefix elab-,$(shell seq 1 $(words $(ELAB_TOPS))))

define elab_rule
.PHONY: elab-$(1)
elab-$(1): $(filter $(BUILD)/%,$(3))
	@mkdir -p $(BUILD)/elab
	@echo "elab $(2)"
	@$(YOSYS) -q -l $(BUILD)/elab/$(2)-$(notdir $(basename $(3))).log -p "read_slang -Irtl/include $(ELAB_OPTS_$(2)) -f $(3) --top $(2); \
	  hierarchy -top $(2); proc; \
	  select -assert-none t:\$$$$dlatch t:\$$$$adlatch t:\$$$$dlatchsr %u %u a:src=rtl/common/bgn_clk_gate.v* %d; \
	  flatten; opt_clean; check -assert -noinit"
endef
$(foreach n,$(shell seq 1 $(words $(ELAB_TOPS))),$(eval $(call elab_rule,$(n),$(firstword $(subst :, ,$(word $(n),$(ELAB_TOPS)))),$(lastword $(subst :, ,$(word $(n),$(ELAB_TOPS)))))))

elab: $(ELAB_TARGETS)

# MUTANTS: deliberate one-line test bugs of the table, each on a copy of the tree
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
