TOP_SYN_TOP             ?= bgn_top
TOP_SYN_FILELISTS       ?= rtl/bgn_top.f
TOP_SYN_LANE            ?= bgn_cnu_lane
TOP_SYN_LANE_FILELISTS  ?= rtl/common/common.f rtl/cnu/cnu.f
TOP_SYN_HIER            ?= $(if $(shell grep -sE 'rtl/(cnu|sch)/' $(TOP_SYN_FILELISTS)),1,0)
TOP_SYN_BLACKBOX        := $(BUILD)/synth-opts/$(TOP_SYN_LANE)_blackbox.f

# One line per run: cells, macros, cell area, macro area and worst slack. Macro area is read from
# the macro libraries because the Yosys report counts standard cells only.
define top_syn_figures
figures() { \
  awk -v dir=$(SYN_LIB_DIR) -v lane=$(TOP_SYN_LANE) ' \
    /cells$$/ && $$1 ~ /^[0-9]+$$/ && cells == "" { cells = $$1 } \
    /Chip area/ && area == "" { area = $$NF } \
    $$NF == lane { lanes += $$1 } \
    $$NF ~ /^fake(ram|regfile)/ { \
      macros += $$1; file = dir "/" $$NF ".lib"; each = ""; \
      while ((getline line < file) > 0) \
        if (line ~ /^[ \t]*area[ \t]*:/) { sub(/^[^:]*:[ \t]*/, "", line); each = line + 0; break } \
      close(file); \
      if (each == "") { print "no area for " $$NF > "/dev/stderr"; bad = 1 } \
      macro_area += $$1 * each } \
    END { if (bad || cells == "") exit 1; if (area == "") area = 0; \
          printf "%d %d %s %.1f %d\n", cells, macros, area, macro_area, lanes }' $$1/synth_stat.txt \
  && awk '/^worst slack/ { print $$NF; found = 1; exit } END { exit !found }' $$1/sta_worst.txt; }
endef

.PHONY: synth synth-top
synth: synth-top

# WHOLE INSTANCE
# A flat run with sixteen CNU lanes is several million cells, so once the top carries the lanes
# one lane is synthesized alone, the rest of the instance is synthesized with every lane as a
# black box, and the figures are summed.
ifeq ($(TOP_SYN_HIER),0)
SYN_UNITS += top-flat
SYN_TOP_top-flat := $(TOP_SYN_TOP)
SYN_FILELISTS_top-flat := $(TOP_SYN_FILELISTS)

synth-top: synth-top-flat
	@$(top_syn_figures); \
	set -- $$(figures $(BUILD)/synth-top-flat) && test $$# -eq 6 \
	  || { echo "synth-top: figures missing from the reports in $(BUILD)/synth-top-flat" >&2; exit 1; }; \
	echo "synth-top: $(TOP_SYN_TOP) flat, $$1 cells, $$2 macros, cell area $$3 um2, macro area $$4 um2, worst setup slack $$6 ps at 2500 ps"
else
SYN_UNITS += top-lane
SYN_TOP_top-lane := $(TOP_SYN_LANE)
SYN_FILELISTS_top-lane := $(TOP_SYN_LANE_FILELISTS)
SYN_TOP_top-rest := $(TOP_SYN_TOP)
SYN_FILELISTS_top-rest := $(TOP_SYN_BLACKBOX) $(TOP_SYN_FILELISTS)

# The slang frontend takes options from a file list, so the black box goes in as one
$(TOP_SYN_BLACKBOX):
	@mkdir -p $(@D)
	echo "--blackboxed-module $(TOP_SYN_LANE)" > $@

# OpenSTA reads no parameter overrides, so they are taken off the black-box instances before timing
synth-top-rest: $(SYN_LIBS) $(TOP_SYN_BLACKBOX)
	@rm -rf $(BUILD)/synth-top-rest && mkdir -p $(BUILD)/synth-top-rest
	@start=$$(date +%s); out=$(BUILD)/synth-top-rest; \
	SYN_TOP=$(TOP_SYN_TOP) SYN_FILELISTS="$(SYN_FILELISTS_top-rest)" SYN_OUT=$$out SYN_LIBS="$(SYN_LIBS)" \
	  SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" TMPDIR=/tmp $(YOSYS) -q -l $$out/yosys.log -c syn/synth_unit.tcl \
	  || { echo "synth-top-rest: synthesis failed, see $$out/yosys.log" >&2; exit 1; }; \
	mv $$out/netlist.v $$out/netlist_params.v; \
	awk -v lane=$(TOP_SYN_LANE) ' \
	  skip && /^ *\) / { sub(/^ *\) /, "  " lane " "); skip = 0; print; next } \
	  skip { next } \
	  $$1 == lane && $$2 == "#(" { skip = 1; next } \
	  { print }' $$out/netlist_params.v > $$out/netlist.v; \
	SYN_TOP=$(TOP_SYN_TOP) SYN_OUT=$$out SYN_LIBS="$(SYN_LIBS)" SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  $(STA) -no_init -no_splash -exit syn/sta_unit.tcl > $$out/sta.log 2>&1 \
	  || { tail -20 $$out/sta.log; echo "synth-top-rest: timing failed" >&2; exit 1; }; \
	echo "synth-top-rest: $(TOP_SYN_TOP) with $(TOP_SYN_LANE) as a black box, $$(( $$(date +%s) - start )) s"

# Paths through a lane's ports are cut at the black box and timed only inside the lane run.
synth-top: synth-top-lane synth-top-rest
	@$(top_syn_figures); \
	set -- $$(figures $(BUILD)/synth-top-lane) && test $$# -eq 6 \
	  || { echo "synth-top: figures missing from the reports in $(BUILD)/synth-top-lane" >&2; exit 1; }; \
	lane="$$*"; \
	set -- $$(figures $(BUILD)/synth-top-rest) && test $$# -eq 6 \
	  || { echo "synth-top: figures missing from the reports in $(BUILD)/synth-top-rest" >&2; exit 1; }; \
	rest="$$*"; \
	test $$5 -gt 0 || { echo "synth-top: no $(TOP_SYN_LANE) black box in the $(TOP_SYN_TOP) netlist" >&2; exit 1; }; \
	awk -v lane="$$lane" -v rest="$$rest" -v lane_top=$(TOP_SYN_LANE) -v top=$(TOP_SYN_TOP) 'BEGIN { \
	  split(lane, l, " "); split(rest, r, " "); n = r[5]; \
	  line = "synth-top: %-14s %9d cells, %5d macros, cell area %12.1f um2, macro area %12.1f um2, worst setup slack %s ps\n"; \
	  printf line, lane_top, l[1], l[2], l[3], l[4], l[6]; \
	  printf line, top " rest", r[1] - n, r[2], r[3], r[4], r[6]; \
	  worst = r[6] == "INF" || (l[6] != "INF" && l[6] + 0 < r[6] + 0) ? l[6] : r[6]; \
	  printf line, "instance", r[1] - n + n * l[1], r[2] + n * l[2], r[3] + n * l[3], r[4] + n * l[4], worst; \
	  printf "synth-top: %d lanes summed, clock 2500 ps\n", n }'
endif
