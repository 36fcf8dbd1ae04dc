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
