# CNU UNIT TESTBENCH
CNU_TB_DIR := $(BUILD)/test-cnu
CNU_TB_BIN := $(CNU_TB_DIR)/Vbgn_cnu
CNU_TB_SRC := dv/cnu/tb_cnu.cpp dv/model/ems.cpp
# Lanes run in lockstep from one sequencer, so two lanes keep the lane interaction
# under test while the Verilator build stays within minutes instead of half an hour
CNU_TB_LANES ?= 2

$(CNU_TB_BIN): $(CNU_TB_SRC) dv/model/ems.h rtl/cnu/cnu.f rtl/cnu/cnu_chk.f $(wildcard rtl/cnu/*.v rtl/cnu/*.sv rtl/common/*.v rtl/include/*.vh)
	@mkdir -p $(CNU_TB_DIR)
	$(VERILATOR) $(VFLAGS) -f rtl/cnu/cnu_lint.f -f rtl/cnu/cnu_chk.f --top-module bgn_cnu -GLANES=$(CNU_TB_LANES) --Mdir $(CNU_TB_DIR) -o Vbgn_cnu \
	  -CFLAGS "-I$(abspath dv/model) -DCNU_LANES=$(CNU_TB_LANES)" $(abspath $(CNU_TB_SRC))

.PHONY: test-cnu
test-cnu: $(CNU_TB_BIN)
	timeout 300 $(CNU_TB_BIN) +verilator+rand+reset+2 +verilator+seed+11

TEST_TARGETS += test-cnu
