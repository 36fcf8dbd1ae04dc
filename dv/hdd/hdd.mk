# FAST-PATH UNIT TESTBENCH
HDD_TB_DIR  := $(BUILD)/test-hdd
HDD_TB_SEED ?= 11
HDD_TB_BIN  := $(HDD_TB_DIR)/obj/tb_hdd
HDD_TB_RTL  := $(wildcard rtl/hdd/*.v rtl/hdd/*.sv rtl/hdd/*.f rtl/common/*.v)

$(HDD_TB_BIN): dv/hdd/tb_hdd.cpp dv/common/tb_unit.h $(MODEL_LIB) $(HDD_TB_RTL)
	@mkdir -p $(HDD_TB_DIR)
	$(VERILATOR) $(VFLAGS) --top-module bgn_hdd -Mdir $(HDD_TB_DIR)/obj \
	  -f rtl/hdd/hdd_lint.f -f rtl/hdd/hdd_chk.f dv/hdd/tb_hdd.cpp \
	  -CFLAGS "-I$(abspath $(MODEL_DIR)) -I$(abspath dv/common)" -LDFLAGS $(abspath $(MODEL_LIB)) -o tb_hdd \
	  > $(HDD_TB_DIR)/build.log 2>&1 || { tail -40 $(HDD_TB_DIR)/build.log; exit 1; }

.PHONY: test-hdd
test-hdd: $(HDD_TB_BIN)
	timeout 600 $(HDD_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+$(HDD_TB_SEED)
TEST_TARGETS += test-hdd

# REDUCED CONFIGURATION
# The units that are laid out at reduced size are also tested at that size. These targets run
# their testbenches again with BGN_REDUCED defined for the RTL and for the testbench C++, so the
# column words shrink to Z = 32 and only codes at Z = 32 are drawn. They are not in make test.
# The fragments of the syndrome unit and the scheduler add their own targets.
TB_REDUCED_BUILD := $(BUILD)/reduced
TB_REDUCED_MAKE   = $(MAKE) --no-print-directory BUILD=$(TB_REDUCED_BUILD) \
                    VERILATOR="$(VERILATOR) -DBGN_REDUCED -CFLAGS -DBGN_REDUCED"

.PHONY: test-hdd-reduced test-reduced
test-hdd-reduced:
	$(TB_REDUCED_MAKE) test-hdd

# One sub-make for all, so the reduced model and lane libraries are built once
test-reduced:
	$(TB_REDUCED_MAKE) test-hdd test-syn test-sch-syn test-sch-v2c test-sch-vnu test-sch \
	  SCH_TB_TESTS="$(SCH_REDUCED_TESTS)"
