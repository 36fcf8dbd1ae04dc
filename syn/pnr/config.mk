UNIT ?= bgn_pwr

BGN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# UNIT SOURCES
PNR_LISTS_bgn_reg          = rtl/common/common.f rtl/reg/reg.f
PNR_LISTS_bgn_cmd          = rtl/common/common.f rtl/cmd/cmd.f
PNR_LISTS_bgn_enc          = rtl/common/common.f rtl/enc/enc.f
PNR_LISTS_bgn_llr          = rtl/llr/llr.f
PNR_LISTS_bgn_llr_sym      = rtl/llr/llr.f
PNR_LISTS_bgn_hdd          = rtl/common/common.f rtl/hdd/hdd.f
PNR_LISTS_bgn_cnu          = rtl/common/common.f rtl/cnu/cnu.f
PNR_LISTS_bgn_sch          = rtl/common/common.f rtl/sch/sch.f
PNR_LISTS_bgn_syn          = rtl/common/common.f rtl/syn/syn.f
PNR_LISTS_bgn_dma          = rtl/dma/dma_lint.f
PNR_LISTS_bgn_pwr          = rtl/common/common.f rtl/pwr/pwr.f
PNR_LISTS_bgn_cnu_lane     = rtl/common/common.f rtl/cnu/cnu.f
PNR_LISTS_bgn_sch_v2c_lane = rtl/common/common.f rtl/sch/sch_dp.f
PNR_LISTS_bgn_sch_vnu_lane = rtl/common/common.f rtl/sch/sch_dp.f

ifeq ($(PNR_LISTS_$(UNIT)),)
  $(error no unit $(UNIT) in syn/pnr/config.mk)
endif

# Nested file lists are walked here because the flow takes a flat list of absolute paths
PNR_FILES := $(shell cd $(BGN_ROOT) && awk 'function walk(file, line, word) { \
  while ((getline line < file) > 0) { \
    if (split(line, word) == 0) continue; \
    if (word[1] == "-f") walk(word[2]); else if (!seen[word[1]]++) print word[1] } \
  close(file) } \
  BEGIN { for (i = 1; i < ARGC; i++) walk(ARGV[i]) }' rtl/common/ram_macros.f $(PNR_LISTS_$(UNIT)))

# REDUCED CONFIGURATION
# Units that do not route on this machine at full size are laid out at a reduced size of the same
# RTL: the largest circulant at 32 (BGN_REDUCED) or the message length at 4 (BGN_REDUCED_NM).
PNR_SIZE_bgn_cmd      = -DBGN_REDUCED
PNR_SIZE_bgn_syn      = -DBGN_REDUCED
PNR_SIZE_bgn_hdd      = -DBGN_REDUCED
PNR_SIZE_bgn_dma      = -DBGN_REDUCED
PNR_SIZE_bgn_enc      = -DBGN_REDUCED
PNR_SIZE_bgn_sch      = -DBGN_REDUCED
PNR_SIZE_bgn_cnu_lane = -DBGN_REDUCED_NM
PNR_SIZE_bgn_cnu      = -DBGN_REDUCED_NM

export VERILOG_FILES        = $(addprefix $(BGN_ROOT)/,$(PNR_FILES))
export VERILOG_INCLUDE_DIRS = $(BGN_ROOT)/rtl/include
export VERILOG_DEFINES      = -DBGN_ICG_CELL -DBGN_RAM_MACROS $(PNR_SIZE_$(UNIT))
export SDC_FILE             = $(BGN_ROOT)/syn/pnr/constraint.sdc
export BGN_PORT_BUDGETS     = $(BGN_ROOT)/syn/port_budgets.tcl
export BGN_PORT_DELAYS      = $(BGN_ROOT)/syn/pnr/port_delays.tcl

# PORT CLOCK
# After CTS the ports are timed from a register clock pin of the unit, and the flow's timing
# repair of that stage runs after the move, in the same script.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(BGN_ROOT)/syn/pnr/cts_ports.tcl

# An output must now hold for the budgeted 100 ps after the clock at the reference register,
# which the repair meets to the picosecond. The margin keeps the routed wires from undoing it.
export HOLD_SLACK_MARGIN = 20

# DETAILED ROUTING THREADS
# PNR_ROUTE_THREADS lowers the detailed router's threads alone, which sets its peak memory
export BGN_ROUTE_THREADS     = $(PNR_ROUTE_THREADS)
export PRE_DETAIL_ROUTE_TCL  = $(BGN_ROOT)/syn/pnr/route_threads.tcl

# HIERARCHICAL UNITS
# The lanes and symbol blocks of these units are laid out first, each once with its own settings
# above, and the unit places their abstracts as hard macros. A block run takes the block's name as
# UNIT and the flow's name <unit>_<block> as DESIGN_NICKNAME, so its results are where the flow's
# BLOCKS looks for them, and make pnr runs the blocks before the unit.
PNR_BLOCKS_bgn_llr = bgn_llr_sym
PNR_BLOCKS_bgn_cnu = bgn_cnu_lane
PNR_BLOCKS_bgn_sch = bgn_sch_v2c_lane bgn_sch_vnu_lane
export BLOCKS           = $(PNR_BLOCKS_$(UNIT))
export SYNTH_BLACKBOXES = $(BLOCKS)

# BLOCK RUNS
# The abstract obstructs every layer that the block uses, and the unit's grid reaches the block's
# power pins on M5 from its own M6 straps. A block run therefore takes the platform's macro grid
# (pins on M5, ring on M4 and M5) and routes no higher than M5. The flat run of a lane keeps the
# default grid, which puts its pins on M6 and obstructs M7 in an abstract.
ifneq ($(DESIGN_NICKNAME),$(UNIT))
  export PDN_TCL           = $(PNR_PLATFORM)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
endif

# The platform's grid for a unit of blocks connects every macro on M5 and M6 only, which leaves
# the M4 pins of a RAM macro open, so a unit of blocks takes its own grid with a RAM macro grid.
ifneq ($(BLOCKS),)
  export PDN_TCL = $(BGN_ROOT)/syn/pnr/pdn_blocks.tcl
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export ADDER_MAP_FILE        =
export ABC_CLOCK_PERIOD_IN_PS = 2500

# RAM MACROS
PNR_PLATFORM := $(FLOW_HOME)/platforms/asap7
PNR_MACROS   := $(sort $(basename $(notdir $(wildcard $(PNR_PLATFORM)/lef/fakeram7_*.lef $(PNR_PLATFORM)/lef/fakeregfile_*.lef))))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PNR_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PNR_PLATFORM)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macro libraries have one corner only, so the same files are read at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The abstract of a block has one timing model per corner (<block>_WC.lib, <block>_BC.lib), but
# the flow adds a <block>_typ.lib that is never written to ADDITIONAL_LIBS, which every corner and
# the synthesis read. ADDITIONAL_LIBS is therefore held at the RAM macros, and each corner reads
# its own model of every block. Synthesis black-boxes the blocks by name (SYNTH_BLACKBOXES).
ifneq ($(BLOCKS),)
  PNR_BLOCK_LIBS = $(foreach block,$(BLOCKS),$(WORK_HOME)/results/$(PLATFORM)/$(UNIT)_$(block)/base/$(block)_$(1).lib)
  override ADDITIONAL_LIBS := $(ADDITIONAL_LIBS)
  export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call PNR_BLOCK_LIBS,WC)
  export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(call PNR_BLOCK_LIBS,BC)
endif

# FLOORPLAN
PNR_UTIL_bgn_pwr = 5
PNR_UTIL_bgn_reg = 35
PNR_UTIL_bgn_cmd = 30
PNR_UTIL_bgn_sch = 35
PNR_UTIL_bgn_hdd = 40
PNR_UTIL_bgn_dma = 40
# The variable-node lane stalled on one violation at 40% and the reduced check-node lane kept
# thousands of violations in its early passes at 45%, so both get more room between their cells.
PNR_UTIL_bgn_cnu_lane = 35
PNR_UTIL_bgn_sch_vnu_lane = 30
export CORE_UTILIZATION  = $(or $(PNR_UTIL_$(UNIT)),50)

# PIN PLACEMENT
# The pin placer spread the ports of bgn_cmd's budgeted port-to-port paths around the die, and
# about 300 ps of the worst such path (684.7 ps against its 500 ps share) was wire between them.
# A unit with an edge here gets the ports of those paths as one pin group on that edge.
PNR_PATH_PIN_EDGE_bgn_cmd = bottom
ifneq ($(PNR_PATH_PIN_EDGE_$(UNIT)),)
  export BGN_PATH_PIN_EDGE = $(PNR_PATH_PIN_EDGE_$(UNIT))
  export BGN_PIN_LAYER_H   = $(IO_PLACER_H)
  export BGN_PIN_LAYER_V   = $(IO_PLACER_V)
  export IO_CONSTRAINTS    = $(BGN_ROOT)/syn/pnr/path_pins.tcl
endif

# MACRO HALO
# RAM macros get 2 um on every side. A unit of blocks gets 5 um, so that two neighbouring blocks
# leave a channel of 10 um for the nets to their pins and the parent's own cells stay out of it.
PNR_HALO_bgn_llr = 5 5
PNR_HALO_bgn_cnu = 5 5
PNR_HALO_bgn_sch = 5 5
export MACRO_PLACE_HALO = $(or $(PNR_HALO_$(UNIT)),2 2)

# DETAILED PLACEMENT
# Among bgn_cmd's 144 page macros, detailed placement found no legal site within its default reach
# (500 sites, 100 rows) for 1,919 buffers of the placement repair, so bgn_cmd gets a wider reach
# and a lower utilization. The reach is read in microns, and this one did not finish in 26 minutes.
PNR_DPL_ARGS_bgn_cmd = -max_displacement {3000 600}
export DETAIL_PLACEMENT_ARGS = $(PNR_DPL_ARGS_$(UNIT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# CELL PADDING
# The variable-node lane's violations are M2 end-of-line and shorts between the pins of
# neighbouring cells, which a larger die did not spread apart, so its cells are padded by sites.
# The padded cells need its 30% floorplan to stay under the placement density.
PNR_GPL_PAD_bgn_sch_vnu_lane = 2
PNR_DPL_PAD_bgn_sch_vnu_lane = 1
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(or $(PNR_GPL_PAD_$(UNIT)),0)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(or $(PNR_DPL_PAD_$(UNIT)),0)

export NUM_CORES ?= $(shell nproc)

# GLOBAL ROUTING
# bgn_reg's incremental route inside the timing repair after global routing overflowed one
# gcell by one track, at the platform's 25% adjustment and again at 20%, and stopped the flow.
# The repair was then working on APB paths from input to output that it could not fix, which
# now start and end at registers. The repair after global routing is skipped for this unit,
# and the final report times the routed design.
PNR_LAYER_ADJUSTMENT_bgn_reg = 0.20
PNR_SKIP_GRT_REPAIR_bgn_reg  = 1
export BGN_LAYER_ADJUSTMENT    = $(or $(PNR_LAYER_ADJUSTMENT_$(UNIT)),0.25)
export SKIP_INCREMENTAL_REPAIR = $(or $(PNR_SKIP_GRT_REPAIR_$(UNIT)),0)
export FASTROUTE_TCL        = $(BGN_ROOT)/syn/pnr/fastroute.tcl
