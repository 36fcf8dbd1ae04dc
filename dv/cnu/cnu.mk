# CNU UNIT TESTBENCH
CNU_TB_DIR   := $(BUILD)/test-cnu
CNU_TB_BIN   := $(CNU_TB_DIR)/Vbgn_cnu
CNU_TB_SRC   := dv/cnu/tb_cnu.cpp dv/model/ems.cpp
CNU_TB_LANES ?= 16

# The lanes come from the shared lane library, so the full sixteen cost little more than two
$(CNU_TB_BIN): $(CNU_TB_SRC) dv/model/ems.h dv/common/tb_unit.h $(call lane_libs,rtl/cnu/cnu_lint.f) $(LANE_DEPS)
	@mkdir -p $(CNU_TB_DIR)
	$(VERILATOR) $(VFLAGS) --top-module bgn_cnu -GLANES=$(CNU_TB_LANES) --Mdir $(CNU_TB_DIR) -o Vbgn_cnu \
	  $(call lane_sources,rtl/cnu/cnu_lint.f rtl/cnu/cnu_chk.f) \
	  -CFLAGS "-I$(abspath dv/model) -I$(abspath dv/common) -DCNU_LANES=$(CNU_TB_LANES)" $(abspath $(CNU_TB_SRC)) \
	  > $(CNU_TB_DIR)/build.log 2>&1 || { tail -n 40 $(CNU_TB_DIR)/build.log; exit 1; }

.PHONY: test-cnu
test-cnu: $(CNU_TB_BIN)
	timeout 300 $(CNU_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+11

TEST_TARGETS += test-cnu
TEST_MODEL_test-cnu := $(CNU_TB_BIN)
