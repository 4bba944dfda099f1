# Gate-level run of the small build, included by the top-level Makefile after targets.mk

GATESIM_UNIT    = ank_mimo_s$(SMALL_SYNTH)
GATESIM_DIR     = $(SYNTH_DIR)/$(call synth_name,$(GATESIM_UNIT))
GATESIM_NETLIST = $(GATESIM_DIR)/netlist.v
GATESIM_PARAMS  = $(foreach param,$(call synth_params,$(GATESIM_UNIT)),-G $(param))

# Functional models of the RVT cells the netlist uses, plus empty bodies of the
# physical-only cells. dff.v beside them is left out because it defines the
# flip-flops a second time.
CELL_MODEL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS     = $(sort $(wildcard $(CELL_MODEL_DIR)/*_RVT_*.v)) $(CELL_MODEL_DIR)/empty.v

# Four states from X, no random start. -nospecify drops the cells' zero delays
# and timing checks, and their delayed data and clock nets then follow the pins.
GATESIM_SIM     = poppy sim --timescale 1ns/10ps -nospecify \
                  $(addprefix -v ,$(CELL_MODELS)) $(GATESIM_NETLIST)

.PHONY: gatesim

# One build S test on the netlist, bit-exact with the model, control outputs
# checked for X out of reset. Every failure counts, even of a test that the
# known issues list.
gatesim: $(GATESIM_DIR)/synth.log
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@test -s $(GATESIM_NETLIST) || { echo "no netlist at $(GATESIM_NETLIST)"; exit 1; }
	@for model in $(CELL_MODELS); do \
		test -s $$model || { echo "no cell model $$model"; exit 1; }; done
	SIM="$(GATESIM_SIM)" SIM_SMALL="$(GATESIM_PARAMS)" python3 dv/run_tests.py \
		--build $(BUILD)/gatesim --seed $(SEED) --jobs 1 --no-units --no-known-issues \
		--list dv/tb/tests_gate.txt --files dv/tb/files_gate.f --timeout 3600

# The same test on the routed small build that make pnr leaves behind
GATESIM_ROUTED  = $(call pnr_results,mimo_s_small)/6_final.v

.PHONY: gatesim-routed

gatesim-routed:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	@test -s $(GATESIM_ROUTED) || { echo "no routed netlist at $(GATESIM_ROUTED)"; exit 1; }
	SIM="$(subst $(GATESIM_NETLIST),$(GATESIM_ROUTED),$(GATESIM_SIM))" SIM_SMALL="$(GATESIM_PARAMS)" \
		python3 dv/run_tests.py --build $(BUILD)/gatesim-routed --seed $(SEED) --jobs 1 --no-units --no-known-issues \
		--list dv/tb/tests_gate.txt --files dv/tb/files_gate.f --timeout 3600
