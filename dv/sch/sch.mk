# SCHEDULER UNIT TESTBENCH
SCH_TB_DIR     := $(BUILD)/test-sch
SCH_TB_BIN     := $(SCH_TB_DIR)/Vtb_sch_top
SCH_TB_SRCS    := dv/sch/tb_sch_bench.cpp dv/sch/tb_sch_tests.cpp
SCH_TB_LISTS   := rtl/common/common.f rtl/sch/sch.f rtl/cnu/cnu.f rtl/llr/llr.f \
                  rtl/common/common_chk.f rtl/sch/sch_chk.f rtl/cnu/cnu_chk.f rtl/llr/llr_chk.f
SCH_TB_DEPS    := $(SCH_TB_SRCS) dv/sch/tb_sch_bench.h dv/sch/tb_sch_top.v $(call lane_libs,$(SCH_TB_LISTS)) $(LANE_DEPS) \
                  $(wildcard rtl/sch/*.f rtl/sch/*.v rtl/sch/*.sv rtl/llr/*.f rtl/llr/*.v rtl/llr/*.sv)
SCH_TB_TIMEOUT ?= 900
SCH_TB_PAR     ?= 4
SCH_TB_JOBS    ?= 4
SCH_TB_TESTS   ?= soft_default fallback_default odd_codes back_to_back abort token iterations layer_stop throughput \
                  drain_wait

# The lanes link the shared lane libraries.
$(SCH_TB_BIN): $(SCH_TB_DEPS) $(MODEL_LIB)
	@for f in $(SCH_TB_LISTS); do test -f $$f || { echo "test-sch: file list $$f not found"; exit 1; }; done
	@mkdir -p $(SCH_TB_DIR)
	$(VERILATOR) $(VFLAGS) -j $(SCH_TB_JOBS) --top-module tb_sch_top --Mdir $(SCH_TB_DIR)/obj -o $(abspath $(SCH_TB_BIN)) \
	  $(call lane_sources,$(SCH_TB_LISTS)) dv/sch/tb_sch_top.v \
	  -CFLAGS "-I$(abspath $(MODEL_DIR))" -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  $(abspath $(SCH_TB_SRCS)) > $(SCH_TB_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(SCH_TB_DIR)/build.log; exit 1; }

# One process per test:seed entry, in parallel; every test prints PASS or FAIL with its seed.
define sch_tb_run
	@[ -n "$(strip $(1))" ] || { echo "$(2): no tests found"; exit 1; }
	@mkdir -p $(SCH_TB_DIR)/logs
	@printf '%s\n' $(1) | xargs -P $(SCH_TB_PAR) -I{} sh -c \
	  'entry={}; test=$${entry%%:*}; seed=$${entry#*:}; log=$(SCH_TB_DIR)/logs/$$test.$$seed; \
	   timeout $(SCH_TB_TIMEOUT) $(SCH_TB_BIN) +verilator+rand+reset+2 $(MUTANT_ARGS) +verilator+seed+$$(($$seed)) +test=$$test +seed=$$seed > $$log.log 2>&1; \
	   echo $$? > $$log.rc'
	@fail=0; for entry in $(1); do \
	  log=$(SCH_TB_DIR)/logs/$${entry%%:*}.$${entry#*:}; \
	  grep -E '^(PASS|FAIL|throughput|\[)' $$log.log; \
	  rc=$$(cat $$log.rc); \
	  if [ "$$rc" != 0 ]; then fail=1; grep -q '^FAIL' $$log.log || { echo "FAIL $$entry: exit $$rc"; tail -n 15 $$log.log; }; fi; \
	done; [ $$fail -eq 0 ] || { echo "$(2): failures, logs in $(SCH_TB_DIR)/logs"; exit 1; }
endef

sch_tb_entries = $(filter $(addsuffix :%,$(1)),$(shell $(SCH_TB_BIN) +list))

.PHONY: test-sch test-sch-long
test-sch: $(SCH_TB_BIN)
	@for t in $(SCH_TB_TESTS); do echo " $(call sch_tb_entries,$(SCH_TB_TESTS)) " | grep -q " $$t:" \
	  || { echo "test-sch: no test named $$t"; exit 1; }; done
	$(call sch_tb_run,$(call sch_tb_entries,$(SCH_TB_TESTS)),test-sch)

# Random traffic on several seeds, in make regress
test-sch-long: $(SCH_TB_BIN)
	$(call sch_tb_run,$(call sch_tb_entries,random),test-sch-long)

TEST_TARGETS += test-sch
REGRESS_TARGETS += test-sch-long
TEST_MODEL_test-sch := $(SCH_TB_BIN)

# Reduced configuration, see the fast-path fragment. The tests take the reduced code in place of
# the default code. drain_wait needs a circulant that is not a multiple of 16 and throughput the
# default code, so neither runs at Z = 32. The datapath units run in the same build.
SCH_REDUCED_TESTS ?= soft_default fallback_default odd_codes back_to_back abort token kill_sweep iterations \
                     layer_stop random

.PHONY: test-sch-reduced
test-sch-reduced:
	$(TB_REDUCED_MAKE) test-sch-syn test-sch-v2c test-sch-vnu test-sch SCH_TB_TESTS="$(SCH_REDUCED_TESTS)"
