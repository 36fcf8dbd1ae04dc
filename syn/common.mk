# Unit synthesis and timing: make synth-<unit> for every unit with a syn/<unit>.mk.
# A fragment sets SYN_TOP_<unit> and SYN_FILELISTS_<unit>, optionally
# SYN_DEFINES_<unit>, and appends <unit> to SYN_UNITS.
FLOW_HOME ?= /opt/orfs/flow
STA       ?= sta
SYN_UNITS ?=

SYN_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIB_SRC := $(SYN_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
               $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
               $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_LIBS := $(patsubst %.gz,%,$(addprefix $(BUILD)/synth-lib/,$(notdir $(SYN_LIB_SRC))))
SYN_MACRO_LIBS := $(wildcard $(SYN_LIB_DIR)/fakeram7_*.lib $(SYN_LIB_DIR)/fakeregfile_*.lib)

# Uncompressed copies of the slow-corner libraries, shared by every unit
$(BUILD)/synth-lib/%.lib: $(SYN_LIB_DIR)/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@
$(BUILD)/synth-lib/%.lib: $(SYN_LIB_DIR)/%.lib
	@mkdir -p $(@D)
	cp $< $@

synth-%: $(SYN_LIBS)
	@test -n "$(SYN_TOP_$*)" || { echo "synth-$*: no unit $* in syn/*.mk" >&2; exit 1; }
	@rm -rf $(BUILD)/synth-$* && mkdir -p $(BUILD)/synth-$*
	@start=$$(date +%s); \
	SYN_TOP=$(SYN_TOP_$*) SYN_FILELISTS="$(SYN_FILELISTS_$*)" SYN_DEFINES="$(SYN_DEFINES_$*)" \
	  SYN_OUT=$(BUILD)/synth-$* SYN_LIBS="$(SYN_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/synth-$*/yosys.log -c syn/synth_unit.tcl \
	  || { echo "synth-$*: synthesis failed, see $(BUILD)/synth-$*/yosys.log" >&2; exit 1; }; \
	SYN_TOP=$(SYN_TOP_$*) SYN_OUT=$(BUILD)/synth-$* SYN_LIBS="$(SYN_LIBS)" \
	  SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" $(STA) -no_init -no_splash -exit syn/sta_unit.tcl > $(BUILD)/synth-$*/sta.log 2>&1 \
	  || { tail -20 $(BUILD)/synth-$*/sta.log; echo "synth-$*: timing failed" >&2; exit 1; }; \
	cells=$$(awk '/cells$$/ && $$1 ~ /^[0-9]+$$/ {print $$1; exit}' $(BUILD)/synth-$*/synth_stat.txt); \
	area=$$(awk '/Chip area/ {print $$NF; exit}' $(BUILD)/synth-$*/synth_stat.txt); \
	slack=$$(awk '/^worst slack/ {print $$NF; exit}' $(BUILD)/synth-$*/sta_worst.txt); \
	test -n "$$cells" && test -n "$$slack" \
	  || { echo "synth-$*: cells or slack missing from the reports" >&2; exit 1; }; \
	echo "synth-$*: $(SYN_TOP_$*) $$cells cells, area $$area um2, worst setup slack $$slack ps at 2500 ps, $$(( $$(date +%s) - start )) s"

# Column accumulator, the widest shared primitive
SYN_UNITS += col_acc
SYN_TOP_col_acc := bgn_col_acc
SYN_FILELISTS_col_acc := rtl/common/common.f
