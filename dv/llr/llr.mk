# DEMAPPER UNIT TESTBENCH
# Not yet in TEST_TARGETS: it joins once rtl/llr builds.
LLR_TB_DIR := $(BUILD)/test-llr
LLR_TB_BIN := $(LLR_TB_DIR)/Vbgn_llr
LLR_TB_SRC := dv/llr/tb_llr.cpp dv/model/demap.cpp

$(LLR_TB_BIN): $(LLR_TB_SRC) dv/model/demap.h dv/model/job.h rtl/llr/llr.f $(wildcard rtl/llr/*.v rtl/include/*.vh)
	@mkdir -p $(LLR_TB_DIR)
	$(VERILATOR) $(VFLAGS) -f rtl/llr/llr.f --top-module bgn_llr --Mdir $(LLR_TB_DIR) -o Vbgn_llr \
	  -CFLAGS -I$(abspath dv/model) $(abspath $(LLR_TB_SRC))

.PHONY: test-llr
test-llr: $(LLR_TB_BIN)
	timeout 300 $(LLR_TB_BIN) +verilator+rand+reset+2 +verilator+seed+13
