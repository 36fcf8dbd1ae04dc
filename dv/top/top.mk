# TOP-LEVEL TESTBENCH
TOP_DIR      := dv/top
TOP_FLISTS   ?= rtl/bgn_top.f rtl/bgn_top_chk.f
TOP_SIM_DIR  := $(BUILD)/top-sim
TOP_SIM      := $(TOP_SIM_DIR)/Vbgn_top
TOP_SRCS     := $(sort $(wildcard $(TOP_DIR)/*.cpp))
TOP_DEPS     := $(TOP_SRCS) $(wildcard $(TOP_DIR)/*.h) $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.v rtl/*/*.sv rtl/include/*.vh)

# The soft-engine and encoder groups need those units in the top's file lists.
TOP_SOFT     := $(if $(shell grep -s 'rtl/sch/' rtl/bgn_top.f),1,0)
TOP_ENC      := $(if $(shell grep -s 'rtl/enc/' rtl/bgn_top.f),1,0)
TOP_TIMEOUT  ?= 1800
TOP_PLUSARGS := +verilator+rand+reset+2 +soft_engine=$(TOP_SOFT) +encoder=$(TOP_ENC)

$(TOP_SIM): $(TOP_DEPS) $(MODEL_LIB)
	@for f in $(TOP_FLISTS); do test -f $$f || { echo "top-level testbench: file list $$f not found"; exit 1; }; done
	@mkdir -p $(TOP_SIM_DIR)
	$(VERILATOR) $(VFLAGS) --top-module bgn_top $(addprefix -f ,$(TOP_FLISTS)) \
	  --Mdir $(TOP_SIM_DIR)/obj -o $(abspath $(TOP_SIM)) \
	  -CFLAGS "-I$(abspath $(MODEL_DIR)) -I$(abspath $(TOP_DIR))" \
	  -LDFLAGS "$(abspath $(MODEL_LIB))" \
	  $(abspath $(TOP_SRCS)) > $(TOP_SIM_DIR)/build.log 2>&1 \
	  || { tail -n 40 $(TOP_SIM_DIR)/build.log; exit 1; }

# Runs every test:seed pair of a group, one process each, TOP_PAR at a time, and fails on any failure.
TOP_PAR      ?= 4
define top_group
	@mkdir -p $(BUILD)/$(2) && rm -f $(BUILD)/$(2)/*.rc
	@list=$$($(TOP_SIM) +list=$(1)) || { echo "$(2): no tests in group $(1)"; exit 1; }; \
	printf '%s\n' $$list | xargs -P $(TOP_PAR) -I{} sh -c \
	  'entry={}; test=$${entry%%:*}; seed=$${entry#*:}; log=$(BUILD)/$(2)/$$test.$$seed; \
	   timeout $(TOP_TIMEOUT) $(TOP_SIM) $(TOP_PLUSARGS) +test=$$test +seed=$$seed > $$log.log 2>&1; \
	   echo $$? > $$log.rc'; \
	fail=0; for entry in $$list; do \
	  test=$${entry%%:*}; seed=$${entry#*:}; log=$(BUILD)/$(2)/$$test.$$seed; \
	  grep -E '^(PASS|FAIL|\[)' $$log.log | grep -v '^\[.*Verilator' ; \
	  rc=$$(cat $$log.rc 2>/dev/null || echo missing); \
	  if [ "$$rc" != 0 ]; then fail=1; grep -q '^FAIL' $$log.log || { echo "FAIL $$test $$seed: exit $$rc"; tail -n 15 $$log.log; }; fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "$(2): failures, logs in $(BUILD)/$(2)"; exit 1; }
endef

.PHONY: test-top test-top-random test-top-soft test-top-encode perf-fast perf-soft perf-power
test-top: $(TOP_SIM)
	$(call top_group,directed,test-top)

test-top-random: $(TOP_SIM)
	$(call top_group,random,test-top-random)

test-top-soft: $(TOP_SIM)
	@[ $(TOP_SOFT) -eq 1 ] || { echo "test-top-soft: the soft engine is not in the top's file lists"; exit 1; }
	$(call top_group,soft,test-top-soft)

test-top-encode: $(TOP_SIM)
	@[ $(TOP_ENC) -eq 1 ] || { echo "test-top-encode: the encoder is not in the top's file lists"; exit 1; }
	$(call top_group,encode,test-top-encode)

perf-power: $(TOP_SIM)
	@[ $(TOP_SOFT) -eq 1 ] || { echo "perf-power: the soft engine is not in the top's file lists"; exit 1; }
	$(call top_group,power,perf-power)

perf-fast: $(TOP_SIM)
	$(call top_group,perf,perf-fast)

perf-soft: $(TOP_SIM)
	@[ $(TOP_SOFT) -eq 1 ] || { echo "perf-soft: the soft engine is not in the top's file lists"; exit 1; }
	$(call top_group,perf_soft,perf-soft)

TEST_TARGETS += test-top test-top-random perf-fast
ifeq ($(TOP_ENC),1)
TEST_TARGETS += test-top-encode
endif
ifeq ($(TOP_SOFT),1)
TEST_TARGETS += test-top-soft perf-soft perf-power
endif
