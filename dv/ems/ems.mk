# EMS WIDTH STUDY AND ERROR RATES (outside CI)
EMS_TOOL_DIR    := $(BUILD)/ems
WIDTH_SECTIONS  ?= inc spa ems hard nand
WIDTH_FRAMES    ?= 50
WIDTH_ERRORS    ?= 50
WIDTH_MAX_FRAMES ?= 5000
WIDTH_CURVE_FRAMES ?= 5000
WIDTH_POINTS    ?=
WIDTH_THREADS   ?= $(shell nproc)
FER_FRAMES      ?= 5000
FER_SEARCH      ?= 300
FER_THREADS     ?= $(shell nproc)
FER_AWGN_POINTS ?= 4.5 4.55 4.6 4.65 4.7 4.75 4.8
FER_NAND_POINTS ?= 0.078 0.077 0.076 0.075 0.074 0.073 0.072

$(EMS_TOOL_DIR)/%: dv/model/tools/%.cpp $(MODEL_LIB)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -pthread $< $(MODEL_LIB) -o $@

.PHONY: widths fer
# Each section writes its own log, named after its points when they are given, so sections
# and points can be run one at a time.
WIDTH_LOG_POINTS = $(subst $() ,,$(foreach point,$(WIDTH_POINTS),_$(point)))
widths: $(EMS_TOOL_DIR)/widths
	set -o pipefail; for section in $(WIDTH_SECTIONS); do \
	  $(EMS_TOOL_DIR)/widths $$section $(WIDTH_FRAMES) $(WIDTH_THREADS) $(WIDTH_ERRORS) $(WIDTH_MAX_FRAMES) \
	    $(WIDTH_CURVE_FRAMES) $(WIDTH_POINTS) | tee $(EMS_TOOL_DIR)/widths_$${section}$(WIDTH_LOG_POINTS).txt || exit 1; \
	done

fer: $(EMS_TOOL_DIR)/fer
	set -o pipefail; $(EMS_TOOL_DIR)/fer awgn $(FER_FRAMES) $(FER_THREADS) $(FER_SEARCH) $(FER_AWGN_POINTS) | tee $(EMS_TOOL_DIR)/fer_awgn.txt
	set -o pipefail; $(EMS_TOOL_DIR)/fer nand $(FER_FRAMES) $(FER_THREADS) $(FER_SEARCH) $(FER_NAND_POINTS) | tee $(EMS_TOOL_DIR)/fer_nand.txt
