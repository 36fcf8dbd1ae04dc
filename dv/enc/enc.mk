# ENCODER UNIT TESTBENCH
ENC_TB_DIR  := $(BUILD)/test-enc
ENC_TB_SEED ?= 5
ENC_TB_BIN  := $(ENC_TB_DIR)/obj/tb_enc
ENC_TB_RTL  := $(wildcard rtl/enc/*.v rtl/enc/*.sv rtl/enc/*.f rtl/dma/bgn_dma_rd.v rtl/dma/bgn_dma_rd_chk.sv rtl/common/*.v rtl/common/*.sv)

# The model fragment is read after this one, so its library is named here in full
$(ENC_TB_BIN): dv/enc/tb_enc.cpp dv/enc/tb_enc.v dv/common/tb_unit.h $(BUILD)/model/libbgnmodel.a $(ENC_TB_RTL)
	@mkdir -p $(ENC_TB_DIR)
	$(VERILATOR) $(VFLAGS) --top-module tb_enc -Mdir $(ENC_TB_DIR)/obj \
	  -f rtl/enc/enc_lint.f -f rtl/common/common_chk.f -f rtl/enc/enc_chk.f dv/enc/tb_enc.v dv/enc/tb_enc.cpp \
	  -CFLAGS "-I$(abspath dv/model) -I$(abspath dv/common)" -LDFLAGS $(abspath $(BUILD)/model/libbgnmodel.a) -o tb_enc \
	  > $(ENC_TB_DIR)/build.log 2>&1 || { tail -40 $(ENC_TB_DIR)/build.log; exit 1; }

# Every good frame is kept as a word file for test-galois-enc
ENC_TB_WORDS := $(ENC_TB_DIR)/words

.PHONY: test-enc
test-enc: $(ENC_TB_BIN)
	@rm -rf $(ENC_TB_WORDS)
	timeout 300 $(ENC_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+$(ENC_TB_SEED) +words=$(ENC_TB_WORDS)
TEST_TARGETS += test-enc
TEST_MODEL_test-enc := $(ENC_TB_BIN)
