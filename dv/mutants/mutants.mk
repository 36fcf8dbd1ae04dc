# Units whose share of the mutant table runs in CI
MUTANT_UNITS += cnu llr common enc cmd reg dma syn hdd pwr sch

# SCHEDULER TESTBENCH ON RAM MACROS
# The scheduler testbench with every RAM over 4,096 bits tiled onto the behavioural macro models,
# and a read of the word that a two-port macro writes in the same cycle returning random data.
# The lane libraries keep their flip-flop arrays. The scheduler lists are named here because
# this fragment is read before the scheduler's own.
SCH_MACRO_DIR   := $(BUILD)/test-sch-macros
SCH_MACRO_BIN   := $(SCH_MACRO_DIR)/Vtb_sch_top
SCH_MACRO_LISTS := rtl/common/common.f rtl/sch/sch.f rtl/cnu/cnu.f rtl/llr/llr.f \
                   rtl/common/common_chk.f rtl/sch/sch_chk.f rtl/cnu/cnu_chk.f rtl/llr/llr_chk.f
SCH_MACRO_TB    := dv/ramtile/ramtile_dpi_pkg.sv dv/ramtile/ramtile_fakeram.sv dv/ramtile/ramtile_fakeregfile.sv \
                   dv/common/ram_macro_shells.v
SCH_MACRO_SRCS  := dv/sch/tb_sch_bench.cpp dv/sch/tb_sch_tests.cpp dv/sch/tb_sch_macro_hooks.cpp

$(SCH_MACRO_BIN): $(SCH_MACRO_SRCS) dv/sch/tb_sch_bench.h dv/sch/tb_sch_top.v $(SCH_MACRO_TB) rtl/common/ram_macros.f \
                  $(call lane_libs,$(SCH_MACRO_LISTS)) $(LANE_DEPS) $(MODEL_LIB) \
                  $(wildcard rtl/sch/*.f rtl/sch/*.v rtl/sch/*.sv rtl/llr/*.f rtl/llr/*.v rtl/llr/*.sv rtl/common/*_macro.v)
	@mkdir -p $(SCH_MACRO_DIR)
	$(VERILATOR) $(VFLAGS) -DBGN_RAM_MACROS $(RAMTILE_DEFINES) -Wno-UNUSEDSIGNAL --top-module tb_sch_top \
	  --Mdir $(SCH_MACRO_DIR)/obj \
	  -o $(abspath $(SCH_MACRO_BIN)) -f rtl/common/ram_macros.f $(SCH_MACRO_TB) \
	  $(call lane_sources,$(SCH_MACRO_LISTS)) dv/sch/tb_sch_top.v \
	  -CFLAGS "-I$(abspath $(MODEL_DIR))" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  $(abspath $(SCH_MACRO_SRCS)) > $(SCH_MACRO_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(SCH_MACRO_DIR)/build.log; exit 1; }

# The run reuses the scheduler testbench's runner with the macro model and its plusarg
.PHONY: test-sch-macros
test-sch-macros: SCH_TB_BIN := $(SCH_MACRO_BIN) +ramtile_strict_collision
test-sch-macros: SCH_TB_DIR := $(SCH_MACRO_DIR)
test-sch-macros: $(SCH_MACRO_BIN)
	$(call sch_tb_run,$(call sch_tb_entries,$(SCH_TB_TESTS)),test-sch-macros)

TEST_MODEL_test-sch-macros := $(SCH_MACRO_BIN)

# MODELS OF THE SCHEDULER DATAPATH TESTS
# Expanded once every fragment is read, because the datapath fragment comes after this one
TEST_MODEL_test-sch-v2c = $(SCH_V2C_BIN)
TEST_MODEL_test-sch-vnu = $(SCH_VNU_BIN)
TEST_MODEL_test-sch-syn = $(SCH_SYN_BIN)
