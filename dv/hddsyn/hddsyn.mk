# SYNDROME UNIT TESTBENCH
# The model library is named by its path, because its variable is set by a
# fragment read after this one.
SYN_TB_DIR   := $(BUILD)/test-syn
SYN_TB_BIN   := $(SYN_TB_DIR)/obj/tb_syn
SYN_TB_MODEL := $(BUILD)/model/libbgnmodel.a

$(SYN_TB_BIN): dv/hddsyn/tb_syn.cpp $(SYN_TB_MODEL) $(wildcard rtl/syn/*.v rtl/syn/*.sv rtl/syn/*.f rtl/common/*.v)
	@mkdir -p $(SYN_TB_DIR)
	$(VERILATOR) $(VFLAGS) --top-module bgn_syn -Mdir $(SYN_TB_DIR)/obj \
	  -f rtl/syn/syn_lint.f -f rtl/syn/syn_chk.f rtl/common/bgn_col_acc_chk.sv dv/hddsyn/tb_syn.cpp \
	  -CFLAGS -I$(abspath dv/model) -LDFLAGS $(abspath $(SYN_TB_MODEL)) -o tb_syn \
	  > $(SYN_TB_DIR)/build.log 2>&1 || { tail -40 $(SYN_TB_DIR)/build.log; exit 1; }

.PHONY: test-syn
test-syn: $(SYN_TB_BIN)
	timeout 300 $(SYN_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+7
TEST_TARGETS += test-syn
TEST_MODEL_test-syn := $(SYN_TB_BIN)

# The fast-path testbench fragment is read just before this one
TEST_MODEL_test-hdd := $(HDD_TB_BIN)

# Reduced configuration, see the fast-path fragment
.PHONY: test-syn-reduced
test-syn-reduced:
	$(TB_REDUCED_MAKE) test-syn
