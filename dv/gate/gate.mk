# GATE-LEVEL CHECKS
IVERILOG   ?= iverilog
VVP        ?= vvp
GATE_SEED  ?= 1
GATE_CELLS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_PORTS := dv/gate/control_ports.txt
GATE_MACROS := dv/common/ram_macro_shells.v dv/gate/gate_macros.v
GATE_MACRO_DEFINES := -DBGN_FAKERAM_MODEL=gate_fakeram -DBGN_FAKEREGFILE_MODEL=gate_fakeregfile

# Small units first
GATE_UNITS := pwr sch_v2c_lane reg sch_vnu_lane cmd syn llr cnu enc hdd sch dma

# Cycles of random traffic after the first reset, and half as many after the second
GATE_CYCLES           ?= 400
GATE_CYCLES_cnu       ?= 200
GATE_CYCLES_hdd       ?= 200
GATE_CYCLES_dma       ?= 200
GATE_CYCLES_sch       ?= 100

# bgn_sch with the platform's models needs more memory in the Icarus build than this machine has
# spare, so it runs on the cells as Yosys imports them from Liberty (see the top-level test). Their
# flip-flops take an unknown reset as inactive, which the checks never give after the first reset.
GATE_CELLS_sch = $(BUILD)/gate-cells/cells.v

# Units whose traffic must keep to a protocol that the random draw cannot
GATE_PROTOCOL_cmd := dv/gate/protocol_cmd.vh

# bgn_sch holds its 32 lanes as black boxes. Their netlists would more than double the cells of the
# run, and each lane has its own check, so they stand in as RTL.
GATE_EXTRA_sch := rtl/sch/bgn_sch_v2c_lane.v rtl/sch/bgn_sch_vnu_lane.v rtl/common/bgn_gf_mul.v rtl/common/bgn_gf_inv.v

$(BUILD)/synth-%/netlist.v:
	$(MAKE) --no-print-directory synth-$*

define gate_rule
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/synth-$(1)/netlist.v $(GATE_EXTRA_$(1)) $(GATE_PROTOCOL_$(1)) $$(GATE_CELLS_$(1))
	@test -n "$$(GATE_CELLS)" || { echo "gate-$(1): no cell models under $$(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }
	@command -v $(IVERILOG) > /dev/null || { echo "gate-$(1): $(IVERILOG) not found"; exit 1; }
	@mkdir -p $(BUILD)/gate-$(1)
	@start=$$$$(date +%s); out=$(BUILD)/gate-$(1); \
	$(PYTHON) dv/gate/gate_tb.py --netlist $(BUILD)/synth-$(1)/netlist.v --top $$(SYN_TOP_$(1)) \
	  --ports $(GATE_PORTS) $$(if $$(GATE_PROTOCOL_$(1)),--protocol $$(abspath $$(GATE_PROTOCOL_$(1)))) \
	  > $$$$out/tb_gate.v || exit 1; \
	$(IVERILOG) -g2005 -Irtl/include $(GATE_MACRO_DEFINES) -o $$$$out/tb_gate.vvp $$$$out/tb_gate.v $(BUILD)/synth-$(1)/netlist.v \
	  $(GATE_EXTRA_$(1)) $(GATE_MACROS) $$(or $$(GATE_CELLS_$(1)),$$(GATE_CELLS)) > $$$$out/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $$$$out/build.log | tail -n 20; echo "gate-$(1): Icarus build failed"; exit 1; }; \
	$(VVP) -n $$$$out/tb_gate.vvp +seed=$(GATE_SEED) +cycles=$$(or $$(GATE_CYCLES_$(1)),$$(GATE_CYCLES)) \
	  > $$$$out/sim.log 2>&1; \
	grep -E '^(X |PASS|FAIL|bgn_|active)' $$$$out/sim.log | head -n 40; \
	grep -q '^PASS gate' $$$$out/sim.log || { echo "gate-$(1): failed, see $$$$out/sim.log"; exit 1; }; \
	echo "gate-$(1): $$$$(( $$$$(date +%s) - start )) s"
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_rule,$(unit))))

.PHONY: gate gate-units
gate-units: $(addprefix gate-,$(GATE_UNITS))
gate: gate-units gate-top

# TOP-LEVEL TEST ON THE NETLIST
# The instance's netlist is the rest run of make synth-top, with the units as hierarchy and the
# lanes as black boxes. Sixteen netlists of each lane would be millions of cells, too many for a
# Verilated build here, so the lanes stand in as their Verilated RTL libraries. Verilator reads
# the cells as Yosys imports them from the Liberty functions, because it cannot read the
# platform's primitive tables, and the soft and power groups are left out (tb_gate_groups.cpp).
# gate-top-mixed builds bgn_top from its RTL with the units of GATE_MIXED_UNITS as the netlists
# of their own synthesis runs, for a machine on which the whole netlist does not fit. A lane of
# GATE_MIXED_LANES stands as its netlist in all sixteen instances. GATE_TOP_TEST is a list of
# test:seed pairs, run one after another on the same model with the plusargs of GATE_TOP_ARGS
# (for example +length=17 for a short random test). GATE_REDUCED=1 builds the RTL
# and every netlist with BGN_REDUCED and loads code 0 from GATE_REDUCED_CODE, because the default
# code's circulant does not fit that configuration.
GATE_TOP_NETLIST ?= $(BUILD)/synth-top-rest/netlist.v
GATE_TOP_TEST    ?= correctable:seed_light_errors
GATE_MIXED_UNITS ?= hdd
GATE_MIXED_LANES ?=
GATE_REDUCED     ?=
GATE_REDUCED_CODE ?= dv/tests/cases/reduced_code.txt
GATE_VERILATOR_FLAGS ?=
GATE_TOP_ARGS    ?=
GATE_TOP_SRCS    := $(filter-out dv/top/tb_power.cpp dv/top/tb_soft.cpp,$(sort $(wildcard dv/top/*.cpp))) \
                    dv/gate/tb_gate_groups.cpp
GATE_TOP_LANES   := $(foreach lane,$(LANE_MODULES),$(BUILD)/lane-$(lane)/$(lane).sv)

# With bgn_pwr and bgn_dma as RTL, the clock enables and the probe's wires are there, so the mixed
# model takes every group and the probe. The encoder's loopback test (encode) is in the soft file.
GATE_MIXED_ALL_GROUPS = $(if $(filter pwr dma,$(GATE_MIXED_UNITS)),,yes)
GATE_MIXED_SRCS  = $(if $(GATE_MIXED_ALL_GROUPS),$(sort $(wildcard dv/top/*.cpp)),$(GATE_TOP_SRCS))
GATE_MIXED_PROBE = $(if $(GATE_MIXED_ALL_GROUPS),dv/top/tb_probe.sv)
GATE_TOP_MODELS  := dv/gate/gate_icg.v $(GATE_MACROS)

# REDUCED CONFIGURATION
# make synth-<unit>-reduced synthesizes a unit with BGN_REDUCED into a folder of its own
GATE_REDUCED_SUFFIX := $(if $(filter 1,$(GATE_REDUCED)),-reduced)
GATE_REDUCED_DEFINES := $(if $(GATE_REDUCED_SUFFIX),-DBGN_REDUCED)
GATE_REDUCED_ARGS := $(if $(GATE_REDUCED_SUFFIX),+code_table=$(abspath $(GATE_REDUCED_CODE)))

define gate_reduced_unit
SYN_TOP_$(1)-reduced = $$(SYN_TOP_$(1))
SYN_FILELISTS_$(1)-reduced = $$(SYN_FILELISTS_$(1))
SYN_DEFINES_$(1)-reduced = $$(SYN_DEFINES_$(1)) BGN_REDUCED
SYN_BLACKBOX_$(1)-reduced = $$(SYN_BLACKBOX_$(1))
SYN_KEEP_$(1)-reduced = $$(SYN_KEEP_$(1))
SYN_BUDGETS_$(1)-reduced = $$(SYN_BUDGETS_$(1))
SYN_INPUT_MACROS_$(1)-reduced = $$(SYN_INPUT_MACROS_$(1))
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_reduced_unit,$(unit))))

# LANES AND LIBRARIES
# A netlisted lane is Verilated once as a library, like the RTL lanes, and linked into all sixteen
# instances. A unit of GATE_MIXED_LIBRARIES is Verilated alone in the same way, so that a large
# netlist is built and compiled once for every run that holds it. bgn_sch cannot be one, because
# its netlist holds the lanes as black boxes.
GATE_MIXED_LIBRARIES ?=
GATE_LANE_NAMES   := $(patsubst bgn_%,%,$(LANE_MODULES))
GATE_LIB_UNITS    := $(filter-out cnu sch $(GATE_LANE_NAMES),$(GATE_UNITS))
# The check-node lane is the top of the cnu synthesis run
GATE_SYNTH_cnu_lane := cnu
gate_lib_dir = $(BUILD)/gate-lib$(GATE_REDUCED_SUFFIX)/bgn_$(1)
gate_rtl_lane_dir = $(if $(GATE_REDUCED_SUFFIX),$(BUILD)/gate-reduced/lane-$(1),$(BUILD)/lane-$(1))
gate_lane_dir = $(if $(filter $(patsubst bgn_%,%,$(1)),$(GATE_MIXED_LANES)),$(call gate_lib_dir,$(patsubst bgn_%,%,$(1))),$(call gate_rtl_lane_dir,$(1)))
GATE_MIXED_STUBS = $(foreach lane,$(LANE_MODULES),$(call gate_lane_dir,$(lane))/$(lane).sv) \
                   $(foreach unit,$(GATE_MIXED_LIBRARIES),$(call gate_lib_dir,$(unit))/bgn_$(unit).sv)
GATE_MIXED_LIBS  = $(foreach lane,$(LANE_MODULES),$(call gate_lane_dir,$(lane))/lib$(lane).a) \
                   $(foreach unit,$(GATE_MIXED_LIBRARIES),$(call gate_lib_dir,$(unit))/libbgn_$(unit).a)

define gate_lib_rule
$(call gate_lib_dir,$(1))/libbgn_$(1).a: $(BUILD)/gate-flat/$(or $(GATE_SYNTH_$(1)),$(1))$(GATE_REDUCED_SUFFIX).v $(GATE_TOP_MODELS)
	@mkdir -p $$(@D)
	$$(VERILATOR) $$(VFLAGS_LIB) -Wno-lint -Wno-style -Wno-MULTIDRIVEN $$(GATE_VERILATOR_FLAGS) --top-module bgn_$(1) \
	  --lib-create bgn_$(1) --Mdir $$(@D) $$< $(GATE_MACRO_DEFINES) $(GATE_TOP_MODELS) \
	  > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; echo "$$@: build failed"; exit 1; }
	$$(PYTHON) dv/gate/gate_params.py --ast $$(<:.v=.params.json) --top bgn_$(1) $$(@D)/bgn_$(1).sv || { rm -f $$@; exit 1; }
endef
$(foreach part,$(GATE_LANE_NAMES) $(GATE_LIB_UNITS),$(eval $(call gate_lib_rule,$(part))))

$(foreach lane,$(LANE_MODULES),$(eval $(call lane_rule,$(lane),$(BUILD)/gate-reduced,-DBGN_REDUCED)))

# MIXED BUILD
# Only the file of each unit's top module gives way to its netlist, because other units share some
# of its modules (bgn_dma takes the population count of bgn_hdd), and the netlist is flat.
GATE_MIXED_FLAT   = $(filter-out $(GATE_MIXED_LIBRARIES),$(GATE_MIXED_UNITS))
GATE_MIXED_RTL    = $(filter-out $(LANE_SRCS) $(foreach unit,$(GATE_MIXED_UNITS),rtl/$(unit)/$(SYN_TOP_$(unit)).v), \
                      $(call flist_files,rtl/bgn_top.f))
GATE_MIXED_NETLISTS = $(foreach unit,$(GATE_MIXED_FLAT),$(BUILD)/gate-flat/$(unit)$(GATE_REDUCED_SUFFIX).v)
# Each set of units and lanes builds in a folder of its own, so that a model of another set is never reused
GATE_MIXED_PARTS   = $(foreach unit,$(GATE_MIXED_UNITS),$(if $(filter $(unit),$(GATE_MIXED_LIBRARIES)),$(unit).lib,$(unit))) \
                     $(GATE_MIXED_LANES)
GATE_MIXED_DIR     = $(BUILD)/gate-top-mixed$(GATE_REDUCED_SUFFIX)/$(subst $(eval) ,-,$(strip $(GATE_MIXED_PARTS)))

# Cells as Yosys imports them from the Liberty files of the synthesis runs. Each function is mapped
# to simple gates, because the imported sum of products takes a quarter more memory in Verilator.
# The Liberty copies come with any synthesis run, so the smallest run is asked for.
$(BUILD)/gate-cells/cells.v: | $(BUILD)/synth-pwr/netlist.v
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/cells.log -p "read_liberty -ignore_miss_func $(SYN_LIBS); proc; opt -full; \
	  abc -g AND,NAND,OR,NOR,XOR,XNOR,ANDNOT,ORNOT,MUX; opt_clean -purge; write_verilog -noattr $@" \
	  || { echo "gate: cell import failed"; exit 1; }

# Yosys flattens each netlist onto the imported cells before Verilator reads it. Verilator's own
# inlining of the cell instances ran for over half an hour on one check-node lane (216,000 cells)
# without finishing. RAM macros, clock gates and the black-box lanes of bgn_sch stay instances.
# A netlist has no parameters, so an override on its instance (bgn_top sets USER_W of bgn_llr)
# would fail the build. slang elaborates the top module alone as the synthesis run read it, and
# every parameter it can take from outside is declared in the flat netlist with that value and a
# $fatal for any other, which GATE_PARAMETER_CHECK makes an error.
# Source attributes, the names inside each cell and the scope records of flatten are dropped before
# flattening, because the full-size bgn_sch otherwise takes over 6 GB in Yosys.
GATE_PARAMETER_CHECK := -Werror-USERFATAL
gate_top_file = $(filter %/$(SYN_TOP_$(1)).v,$(call flist_files,$(SYN_FILELISTS_$(1))))

$(BUILD)/gate-flat/%.v: $(BUILD)/synth-%/netlist.v $(BUILD)/gate-cells/cells.v $(GATE_TOP_MODELS) dv/gate/gate_params.py
	@mkdir -p $(@D)
	@test -n "$(call gate_top_file,$*)" || { echo "$@: no file $(SYN_TOP_$*).v in $(SYN_FILELISTS_$*)"; exit 1; }
	$(SLANG) -q -DSYNTHESIS -DBGN_ICG_CELL -DBGN_RAM_MACROS $(addprefix -D,$(SYN_DEFINES_$*)) -Irtl/include \
	  --ignore-unknown-modules --top $(SYN_TOP_$*) $(call gate_top_file,$*) \
	  --ast-json $(@D)/$*.params.json --ast-json-scope $(SYN_TOP_$*) \
	  || { echo "$@: slang could not elaborate $(SYN_TOP_$*)"; exit 1; }
	$(YOSYS) -q -l $(@D)/$*.log -p "read_verilog -lib $(GATE_MACRO_DEFINES) $(GATE_TOP_MODELS) \
	  $(if $(SYN_BLACKBOX_$*),$(BUILD)/synth-$*/boxes.v); read_verilog $(BUILD)/gate-cells/cells.v $<; \
	  hierarchy -check -top $(SYN_TOP_$*); proc; setattr -unset src; setattr -mod -unset src; \
	  rename -hide t:*_ASAP7_75t_R; rename -hide *_ASAP7_75t_R/w:*; flatten -noscopeinfo; opt_clean -purge; \
	  write_verilog -noattr $@.tmp" \
	  || { echo "$@: flattening failed, see $(@D)/$*.log"; exit 1; }
	$(PYTHON) dv/gate/gate_params.py --ast $(@D)/$*.params.json --top $(SYN_TOP_$*) $@.tmp && mv $@.tmp $@

# Both are reached only through patterns, so make would delete them as intermediate files
.PRECIOUS: $(BUILD)/synth-%/netlist.v $(BUILD)/gate-flat/%.v

# Verilated top-level model: directory, Verilog sources, library stubs, libraries, defines, C++ sources
# Verilator stays resident at its peak (4.8 GB for the full-size bgn_sch) through a build that it
# runs itself, so the C++ is compiled in a step of its own with the optimization of VFLAGS_LIB.
GATE_TOP_VFLAGS = $(filter-out --build,$(VFLAGS))
define gate_top_build
	@mkdir -p $(1)
	$(VERILATOR) $(GATE_TOP_VFLAGS) -Wno-lint -Wno-style -Wno-MULTIDRIVEN $(GATE_PARAMETER_CHECK) $(GATE_VERILATOR_FLAGS) --top-module bgn_top -Irtl/include $(5) \
	  $(3) $(2) $(BUILD)/gate-cells/cells.v $(GATE_MACRO_DEFINES) $(GATE_TOP_MODELS) \
	  $(abspath $(4)) --Mdir $(1)/obj -o $(abspath $(1))/Vbgn_top \
	  -CFLAGS "-I$(abspath $(MODEL_DIR)) -I$(abspath dv/top)" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  $(abspath $(6)) > $(1)/build.log 2>&1 \
	  || { tail -n 40 $(1)/build.log; echo "$(1): build failed"; exit 1; }
	$(MAKE) -C $(1)/obj -f Vbgn_top.mk -j $(JOBS) $(VERILATOR_CXX_OPT) >> $(1)/build.log 2>&1 \
	  || { tail -n 40 $(1)/build.log; echo "$(1): C++ build failed"; exit 1; }
endef

# Runs each test:seed of GATE_TOP_TEST on the model in directory $(1) with the plusargs $(2), and
# fails at the end if any of them failed
define gate_top_run
	@failed=0; for case in $(GATE_TOP_TEST); do \
	  start=$$(date +%s); test=$${case%%:*}; seed=$${case#*:}; \
	  $(1)/Vbgn_top +verilator+rand+reset+2 $(2) +test=$$test +seed=$$seed > $(1)/$$test.log 2>&1; rc=$$?; \
	  grep -E '^(PASS|FAIL)' $(1)/$$test.log; \
	  if test $$rc -eq 0 && grep -q '^PASS' $(1)/$$test.log; then echo "$(1): $$test $$(( $$(date +%s) - start )) s"; \
	  else echo "$(1): $$test failed, see $(1)/$$test.log"; failed=1; fi; \
	done; test $$failed -eq 0
endef

$(BUILD)/gate-top/Vbgn_top: $(GATE_TOP_NETLIST) $(BUILD)/gate-cells/cells.v $(GATE_TOP_MODELS) $(GATE_TOP_SRCS) \
                            $(wildcard dv/top/*.h) $(LANE_LIBS) $(MODEL_LIB)
	$(call gate_top_build,$(BUILD)/gate-top,$(GATE_TOP_NETLIST),$(GATE_TOP_LANES),$(LANE_LIBS),,$(GATE_TOP_SRCS))

$(GATE_MIXED_DIR)/Vbgn_top: $(GATE_MIXED_NETLISTS) $(BUILD)/gate-cells/cells.v $(GATE_TOP_MODELS) \
                                  $(GATE_MIXED_SRCS) $(GATE_MIXED_PROBE) $(wildcard dv/top/*.h) $(GATE_MIXED_LIBS) $(MODEL_LIB) $(LANE_DEPS)
	$(call gate_top_build,$(GATE_MIXED_DIR),$(GATE_MIXED_RTL) $(GATE_MIXED_NETLISTS) $(GATE_MIXED_PROBE),$(GATE_MIXED_STUBS),$(GATE_MIXED_LIBS),$(GATE_REDUCED_DEFINES),$(GATE_MIXED_SRCS))

# A name that matches no unit or lane would leave that part as RTL and pass unnoticed. The
# check-node unit's netlist is its lane, so it is given as the lane cnu_lane.
.PHONY: gate-top gate-top-mixed gate-mixed-names
gate-mixed-names:
	@for unit in $(GATE_MIXED_UNITS); do case " $(filter-out cnu $(GATE_LANE_NAMES),$(GATE_UNITS)) " in *" $$unit "*) ;; \
	  *) echo "gate-top-mixed: $$unit cannot stand as a netlist in GATE_MIXED_UNITS (lanes, cnu_lane among them, go in GATE_MIXED_LANES)"; exit 1;; esac; done
	@for unit in $(GATE_MIXED_LIBRARIES); do case " $(filter $(GATE_LIB_UNITS),$(GATE_MIXED_UNITS)) " in *" $$unit "*) ;; \
	  *) echo "gate-top-mixed: $$unit of GATE_MIXED_LIBRARIES is not in GATE_MIXED_UNITS or cannot be a library"; exit 1;; esac; done
	@for lane in $(GATE_MIXED_LANES); do case " $(GATE_LANE_NAMES) " in *" $$lane "*) ;; \
	  *) echo "gate-top-mixed: $$lane is not one of the lanes $(GATE_LANE_NAMES)"; exit 1;; esac; done
	@test -n "$(strip $(GATE_MIXED_UNITS) $(GATE_MIXED_LANES))" || { echo "gate-top-mixed: no unit or lane as netlist"; exit 1; }
	@test -n "$(strip $(GATE_TOP_TEST))" || { echo "gate-top-mixed: no test in GATE_TOP_TEST"; exit 1; }
	@case "$(GATE_REDUCED)" in ""|1) ;; *) echo "gate-top-mixed: GATE_REDUCED is 1 or empty"; exit 1;; esac
	@test -z "$(GATE_REDUCED_SUFFIX)" -o -f "$(GATE_REDUCED_CODE)" || { echo "gate-top-mixed: no code table $(GATE_REDUCED_CODE)"; exit 1; }

gate-top: $(BUILD)/gate-top/Vbgn_top
	$(call gate_top_run,$(BUILD)/gate-top,$(GATE_TOP_ARGS))

gate-top-mixed: gate-mixed-names
	@$(MAKE) --no-print-directory $(GATE_MIXED_DIR)/Vbgn_top
	$(call gate_top_run,$(GATE_MIXED_DIR),$(GATE_REDUCED_ARGS) $(GATE_TOP_ARGS))
