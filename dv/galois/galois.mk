# INDEPENDENT FIELD AND CODE CHECKS
GALOIS_OUT := $(BUILD)/galois

.PHONY: test-galois
test-galois: test-model $(BUILD)/model/tools/dump_tables
	@mkdir -p $(GALOIS_OUT)
	$(BUILD)/model/tools/dump_tables $(GALOIS_OUT)/gf_tables.txt
	$(PYTHON) dv/galois/check_code.py --tables $(GALOIS_OUT)/gf_tables.txt \
	  --code dv/tests/cases/default_code.txt --words $(BUILD)/model/words

TEST_TARGETS += test-galois
