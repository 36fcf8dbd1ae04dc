# DEMAPPER UNIT TESTBENCH
LLR_TB_DIR := $(BUILD)/test-llr
LLR_TB_BIN := $(LLR_TB_DIR)/Vbgn_llr
LLR_TB_SRC := dv/llr/tb_llr.cpp dv/model/demap.cpp

# The user field carries a 16-bit beat number, so USER_W is raised from its default.
$(LLR_TB_BIN): $(LLR_TB_SRC) dv/model/demap.h dv/model/job.h dv/common/tb_unit.h rtl/llr/llr.f rtl/llr/llr_chk.f $(wildcard rtl/llr/*.v rtl/llr/*.sv rtl/include/*.vh)
	@mkdir -p $(LLR_TB_DIR)
	$(VERILATOR) $(VFLAGS) -f rtl/llr/llr.f -f rtl/llr/llr_chk.f --top-module bgn_llr -GUSER_W=16 --Mdir $(LLR_TB_DIR) -o Vbgn_llr \
	  -CFLAGS "-I$(abspath dv/model) -I$(abspath dv/common)" $(abspath $(LLR_TB_SRC))

.PHONY: test-llr
test-llr: $(LLR_TB_BIN)
	timeout 300 $(LLR_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+13

TEST_TARGETS += test-llr
TEST_MODEL_test-llr := $(LLR_TB_BIN)
