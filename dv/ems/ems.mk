# EMS WIDTH STUDY AND ERROR RATES (outside CI)
EMS_TOOL_DIR    := $(BUILD)/ems
WIDTH_SECTIONS  ?= inc spa ems hard nand
WIDTH_FRAMES    ?= 50
WIDTH_ERRORS    ?= 50
WIDTH_MAX_FRAMES ?= 5000
WIDTH_CURVE_FRAMES ?= 5000
WIDTH_POINTS    ?=
WIDTH_THREADS   ?= $(shell nproc)
WIDTH_STORE     ?= $(EMS_TOOL_DIR)/widths_points.tsv
FER_FRAMES      ?= 5000
FER_SEARCH      ?= 300
FER_THREADS     ?= $(shell nproc)
FER_AWGN_POINTS ?= 4.5 4.55 4.6 4.65 4.7 4.75 4.8
FER_NAND_POINTS ?= 0.078 0.077 0.076 0.075 0.074 0.073 0.072

$(EMS_TOOL_DIR)/%: dv/model/tools/%.cpp $(MODEL_LIB)
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -pthread $< $(MODEL_LIB) -o $@

# The width study keys its stored points by a fingerprint of what the tool is made from: its
# source, the model sources whose objects the linker takes from the library (listed by a first
# link with -t), every header that either includes, the model makefile with the object flags, and
# the compiler. A change elsewhere in the model keeps the stored points.
$(EMS_TOOL_DIR)/widths: dv/model/tools/widths.cpp $(MODEL_LIB) $(MODEL_DIR)/model.mk
	@mkdir -p $(@D)
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -pthread -DWIDTHS_FINGERPRINT=\"probe\" $< $(MODEL_LIB) \
	  -Wl,-t,-t -o $@.probe > $@.link
	rm -f $@.probe
	set -eo pipefail; \
	members=$$(sed -n 's|^($(MODEL_LIB))\(.*\)\.o$$|$(MODEL_DIR)/\1.cpp|p' $@.link); \
	test -n "$$members"; \
	fingerprint=$$({ $(CXX) $(MODEL_INC) -DWIDTHS_FINGERPRINT -MM $< $$members | tr ' \\' '\n\n' | grep -E '\.(cpp|h|inc)$$' | sort -u | \
	  xargs sha256sum; sha256sum $(MODEL_DIR)/model.mk; echo '$(CXXFLAGS_MODEL)'; $(CXX) --version | head -1; } | \
	  sha256sum | cut -c1-16); \
	echo "widths fingerprint $$fingerprint from" $$members; \
	$(CXX) $(CXXFLAGS_MODEL) $(MODEL_INC) -pthread -DWIDTHS_FINGERPRINT=\"$$fingerprint\" $< $(MODEL_LIB) -o $@

.PHONY: widths fer
# Each section writes its own log, named after its points when they are given, so sections
# and points can be run one at a time. Finished points go to WIDTH_STORE (none when empty).
WIDTH_LOG_POINTS = $(subst $() ,,$(foreach point,$(WIDTH_POINTS),_$(point)))
widths: $(EMS_TOOL_DIR)/widths
	set -o pipefail; for section in $(WIDTH_SECTIONS); do \
	  $(EMS_TOOL_DIR)/widths $(if $(WIDTH_STORE),--store $(WIDTH_STORE)) $$section $(WIDTH_FRAMES) $(WIDTH_THREADS) $(WIDTH_ERRORS) $(WIDTH_MAX_FRAMES) \
	    $(WIDTH_CURVE_FRAMES) $(WIDTH_POINTS) | tee $(EMS_TOOL_DIR)/widths_$${section}$(WIDTH_LOG_POINTS).txt || exit 1; \
	done

fer: $(EMS_TOOL_DIR)/fer
	set -o pipefail; $(EMS_TOOL_DIR)/fer awgn $(FER_FRAMES) $(FER_THREADS) $(FER_SEARCH) $(FER_AWGN_POINTS) | tee $(EMS_TOOL_DIR)/fer_awgn.txt
	set -o pipefail; $(EMS_TOOL_DIR)/fer nand $(FER_FRAMES) $(FER_THREADS) $(FER_SEARCH) $(FER_NAND_POINTS) | tee $(EMS_TOOL_DIR)/fer_nand.txt
