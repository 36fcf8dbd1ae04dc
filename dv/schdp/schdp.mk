# SCHEDULER DATAPATH UNITS
# The three units are linted inside bgn_sch, which holds them without parameter overrides.
SCHDP_DIR    := $(BUILD)/schdp
SCHDP_RTL    := rtl/sch/sch_dp.f rtl/sch/sch_dp_chk.f $(wildcard rtl/sch/bgn_sch_v2c*.v rtl/sch/bgn_sch_vnu*.v \
                rtl/sch/bgn_sch_syn*.v rtl/sch/bgn_sch_v2c*.sv rtl/sch/bgn_sch_vnu*.sv rtl/sch/bgn_sch_syn*.sv \
                rtl/common/*.v rtl/include/*.vh)
SCHDP_TB_HDR := dv/schdp/tb_schdp.h dv/common/tb_unit.h dv/model/ems.h dv/model/gf64.h

# The v2c former and the variable-node update link the shared lane libraries
SCHDP_LISTS     := rtl/common/common.f rtl/sch/sch_dp.f rtl/sch/sch_dp_chk.f
SCHDP_LANE_LIBS := $(call lane_libs,$(SCHDP_LISTS))

# Build of one unit: top, testbench source, lanes, Verilator inputs
define SCHDP_BUILD
	@mkdir -p $(SCHDP_DIR)/$(1)
	$(VERILATOR) $(VFLAGS) --top-module $(1) --Mdir $(SCHDP_DIR)/$(1) -o V$(1) -GLANES=$(3) \
	  $(4) $(abspath $(2)) \
	  -CFLAGS "-I$(abspath dv/model) -I$(abspath dv/common) -DSCHDP_LANES=$(3)" -LDFLAGS $(abspath $(MODEL_LIB)) \
	  > $(SCHDP_DIR)/$(1)/build.log 2>&1 || { tail -40 $(SCHDP_DIR)/$(1)/build.log; exit 1; }
endef

# v2c former
SCH_V2C_BIN := $(SCHDP_DIR)/bgn_sch_v2c/Vbgn_sch_v2c

$(SCH_V2C_BIN): dv/schdp/tb_sch_v2c.cpp $(SCHDP_TB_HDR) $(SCHDP_RTL) $(SCHDP_LANE_LIBS) $(MODEL_LIB)
	$(call SCHDP_BUILD,bgn_sch_v2c,dv/schdp/tb_sch_v2c.cpp,16,$(call lane_sources,$(SCHDP_LISTS)))

.PHONY: test-sch-v2c
test-sch-v2c: $(SCH_V2C_BIN)
	timeout 300 $(SCH_V2C_BIN) +verilator+rand+reset+2 +verilator+seed+21

TEST_TARGETS += test-sch-v2c

# variable-node update
SCH_VNU_BIN := $(SCHDP_DIR)/bgn_sch_vnu/Vbgn_sch_vnu
SCH_VNU_TB_LANES ?= 16

$(SCH_VNU_BIN): dv/schdp/tb_sch_vnu.cpp $(SCHDP_TB_HDR) $(SCHDP_RTL) $(SCHDP_LANE_LIBS) $(MODEL_LIB)
	$(call SCHDP_BUILD,bgn_sch_vnu,dv/schdp/tb_sch_vnu.cpp,$(SCH_VNU_TB_LANES),$(call lane_sources,$(SCHDP_LISTS)))

.PHONY: test-sch-vnu
test-sch-vnu: $(SCH_VNU_BIN)
	timeout 300 $(SCH_VNU_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+22

TEST_TARGETS += test-sch-vnu

# syndrome tracker
SCH_SYN_BIN := $(SCHDP_DIR)/bgn_sch_syn/Vbgn_sch_syn

$(SCH_SYN_BIN): dv/schdp/tb_sch_syn.cpp $(SCHDP_TB_HDR) dv/model/code.h dv/model/job.h $(SCHDP_RTL) $(MODEL_LIB)
	$(call SCHDP_BUILD,bgn_sch_syn,dv/schdp/tb_sch_syn.cpp,16,$(addprefix -f ,$(SCHDP_LISTS)))

.PHONY: test-sch-syn
test-sch-syn: $(SCH_SYN_BIN)
	timeout 300 $(SCH_SYN_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+23

TEST_TARGETS += test-sch-syn
