# REFERENCE MODEL LIBRARY
MODEL_DIR   := dv/model
MODEL_SRCS  := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_OBJS  := $(patsubst $(MODEL_DIR)/%.cpp,$(BUILD)/model/obj/%.o,$(MODEL_SRCS))
MODEL_LIB   := $(BUILD)/model/libbgnmodel.a
MODEL_INC   := -I$(MODEL_DIR)

MODEL_TEST_SRCS := $(sort $(wildcard $(MODEL_DIR)/tests/test_*.cpp))
MODEL_TEST_BINS := $(patsubst $(MODEL_DIR)/tests/%.cpp,$(BUILD)/model/tests/%,$(MODEL_TEST_SRCS))
MODEL_WORDS     := $(BUILD)/model/words

$(BUILD)/model/obj/%.o: $(MODEL_DIR)/%.cpp
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -MMD -MP -c $< -o $@

# The sum-product convolution has an AVX-512 kernel that must round like the portable one, so
# its multiplies and adds are never fused into FMA instructions.
$(BUILD)/model/obj/spa.o: CXXFLAGS_MODEL += -ffp-contract=off

$(MODEL_LIB): $(MODEL_OBJS)
	@mkdir -p $(@D)
	rm -f $@
	$(AR) rcs $@ $^

$(BUILD)/model/tests/%: $(MODEL_DIR)/tests/%.cpp $(MODEL_LIB)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -MMD -MP $< $(MODEL_LIB) -o $@

$(BUILD)/model/tools/%: $(MODEL_DIR)/tools/%.cpp $(MODEL_LIB)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -MMD -MP $< $(MODEL_LIB) -o $@

-include $(MODEL_OBJS:.o=.d) $(MODEL_TEST_BINS:=.d)

# Every test binary prints its tally and exits non-zero on any failure.
# The encoder test writes its codewords for the galois check.
.PHONY: test-model
test-model: $(MODEL_TEST_BINS)
	@test -n "$(MODEL_TEST_BINS)" || { echo "test-model: no model tests found"; exit 1; }
	@rm -rf $(MODEL_WORDS) && mkdir -p $(MODEL_WORDS)
	@status=0; for t in $(MODEL_TEST_BINS); do \
	  echo "run $$t"; \
	  timeout 120 $$t $(BUILD)/model || { echo "FAILED: $$t"; status=1; }; \
	done; exit $$status

TEST_TARGETS += test-model

# Fast-path frame error rates on the default code, outside CI.
.PHONY: model-hdd-rates
model-hdd-rates: $(BUILD)/model/tools/hdd_rates
	$(BUILD)/model/tools/hdd_rates $(HDD_RATE_FRAMES)
HDD_RATE_FRAMES ?= 1000
