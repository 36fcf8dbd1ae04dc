# INDEPENDENT FIELD AND CODE CHECKS
GALOIS_OUT := $(BUILD)/galois

.PHONY: test-galois
test-galois: test-model $(BUILD)/model/tools/dump_tables
	@mkdir -p $(GALOIS_OUT)
	$(BUILD)/model/tools/dump_tables $(GALOIS_OUT)/gf_tables.txt
	$(PYTHON) dv/galois/check_code.py --tables $(GALOIS_OUT)/gf_tables.txt \
	  --code dv/tests/cases/default_code.txt --words $(BUILD)/model/words

TEST_TARGETS += test-galois

# H c = 0 on every good frame of the encoder unit testbench
.PHONY: test-galois-enc
test-galois-enc: test-enc
	$(PYTHON) dv/galois/check_code.py --words $(ENC_TB_WORDS) --word-count $(ENC_TB_WORDS)/word_count

TEST_TARGETS += test-galois-enc
