# GATE-LEVEL CHECKS
# gate-<unit> simulates the netlist of make synth-<unit> in Icarus from X, through reset, its
# release and random traffic, and fails when a control output of dv/gate/control_ports.txt is
# unknown. A missing netlist is synthesized first. The cells are the platform's own Verilog models
# and the RAM macros those of dv/gate/gate_macros.v.
IVERILOG   ?= iverilog
VVP        ?= vvp
GATE_SEED  ?= 1
GATE_CELLS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_PORTS := dv/gate/control_ports.txt

# Small units first
GATE_UNITS := pwr reg syn llr enc dma hdd cmd sch_v2c_lane sch_vnu_lane cnu sch

# Cycles of random traffic after the first reset, and half as many after the second
GATE_CYCLES           ?= 400
GATE_CYCLES_cnu       ?= 200
GATE_CYCLES_sch       ?= 100

# bgn_sch holds its lanes as black boxes, so their own netlists are simulated with it
GATE_EXTRA_sch := $(BUILD)/synth-sch_v2c_lane/netlist.v $(BUILD)/synth-sch_vnu_lane/netlist.v

$(BUILD)/synth-%/netlist.v:
	$(MAKE) --no-print-directory synth-$*

define gate_rule
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/synth-$(1)/netlist.v $(GATE_EXTRA_$(1))
	@test -n "$$(GATE_CELLS)" || { echo "gate-$(1): no cell models under $$(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }
	@command -v $(IVERILOG) > /dev/null || { echo "gate-$(1): $(IVERILOG) not found"; exit 1; }
	@mkdir -p $(BUILD)/gate-$(1)
	@start=$$$$(date +%s); out=$(BUILD)/gate-$(1); \
	$(PYTHON) dv/gate/gate_tb.py --netlist $(BUILD)/synth-$(1)/netlist.v --top $$(SYN_TOP_$(1)) \
	  --ports $(GATE_PORTS) > $$$$out/tb_gate.v || exit 1; \
	$(IVERILOG) -g2005 -o $$$$out/tb_gate.vvp $$$$out/tb_gate.v $(BUILD)/synth-$(1)/netlist.v $(GATE_EXTRA_$(1)) \
	  dv/gate/gate_macros.v $$(GATE_CELLS) > $$$$out/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $$$$out/build.log | tail -n 20; echo "gate-$(1): Icarus build failed"; exit 1; }; \
	$(VVP) -n $$$$out/tb_gate.vvp +seed=$(GATE_SEED) +cycles=$$(or $$(GATE_CYCLES_$(1)),$$(GATE_CYCLES)) \
	  > $$$$out/sim.log 2>&1; \
	grep -E '^(X |PASS|FAIL|bgn_|active)' $$$$out/sim.log | head -n 40; \
	grep -q '^PASS gate' $$$$out/sim.log || { echo "gate-$(1): failed, see $$$$out/sim.log"; exit 1; }; \
	echo "gate-$(1): $$$$(( $$$$(date +%s) - start )) s"
endef
$(foreach unit,$(GATE_UNITS),$(eval $(call gate_rule,$(unit))))

.PHONY: gate gate-units
gate-units: $(addprefix gate-,$(GATE_UNITS))
gate: gate-units
