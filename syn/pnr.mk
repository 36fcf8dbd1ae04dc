# LAYOUT
# make pnr UNIT=<unit> runs the OpenROAD flow on one unit, outside CI. PNR_TARGET picks the
# last flow stage (finish by default, place_repair_timing for the units too large to route here).
UNIT       ?= bgn_pwr
PNR_TARGET ?= finish
PNR_WORK   := $(abspath $(BUILD))/pnr

# Result and SDC of the last stage of each target
PNR_STAGE_place               := 3_place 3_place
PNR_STAGE_place_repair_timing := 3_6_place_repair_timing 3_place
PNR_STAGE_cts                 := 4_cts 4_cts
PNR_STAGE_route               := 5_route 5_route
PNR_STAGE_finish              := 6_final 6_final
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
              DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_WORK) UNIT=$(UNIT) \
              $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

.PHONY: pnr pnr-clean pnr-report
pnr:
	@test -n "$(PNR_STAGE_$(PNR_TARGET))" || { echo "pnr: no target $(PNR_TARGET)" >&2; exit 1; }
	@mkdir -p $(PNR_WORK)/logs
	@echo "$(UNIT) $(PNR_TARGET) $$(git rev-parse HEAD) $$(date -u +%FT%TZ)" >> $(PNR_WORK)/runs.txt
	TMPDIR=/tmp $(PNR_FLOW) $(PNR_TARGET)
	PNR_STAGE=$(word 1,$(PNR_STAGE_$(PNR_TARGET))) PNR_SDC=$(word 2,$(PNR_STAGE_$(PNR_TARGET))) \
	  $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl RUN_LOG_NAME_STEM=bgn_corners > /dev/null

pnr-clean:
	$(PNR_FLOW) clean_all

pnr-report:
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_WORK) $(PNR_UNITS)
