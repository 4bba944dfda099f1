# Layout targets, included by the top-level Makefile after targets.mk
#
# Each block is synthesized by gatesyn with the layout settings of synth.tcl
# and its units kept as modules, proved equal to its RTL unit by unit by
# eqcheck (eq_units.py), its flat netlist proved equal to the hierarchical
# one, laid out by the stock flow with laypnr in place of openroad, and its
# routed netlist proved equal to the flat one. A block's top, parameters,
# units and macros are settings of the layout configuration.

PNR_DIR     ?= $(BUILD)/pnr
PNR_BLOCKS  ?= mimo_s_small jobdma qrd sorter
PNR_CONFIG   = syn/pnr/config.mk
PNR_CORES   ?= $(JOBS)
PNR_THREADS ?= $(PNR_CORES)
EQ_WALL_S   ?= 3600
EQ_RESET_CYCLES ?= 8
EQ_RSS_GB   ?= 12
EQ_UNITS_RSS_GB ?= $(EQ_RSS_GB)
EQ_JOBS     ?= 4
EQ_GATE_SHARES ?= 3
EQ_GATE_ENGINE ?= eqcheck

# Settings of one block, read from the layout configuration when a recipe runs
PNR_SETTING  = MAKEFLAGS= $(MAKE) --no-print-directory -s -f $(PNR_CONFIG) -f tools/pnr_setting.mk
pnr_setting  = $(shell $(PNR_SETTING) BLOCK=$(1) setting-$(2))
pnr_module   = $(call pnr_setting,$(1),DESIGN_NAME)
pnr_params   = $(call pnr_setting,$(1),params)
pnr_units    = $(call pnr_setting,$(1),SYNTH_KEEP_MODULES)
pnr_shared   = $(call pnr_setting,$(1),SYNTH_SHARED_MODULES)
pnr_leaves   = $(call pnr_setting,$(1),EQ_LEAF_MODULES)
pnr_hinted   = $(call pnr_setting,$(1),EQ_HINTED_MODULES)

# Stock flow with laypnr and the layout constraints
pnr_flow_dir = $(abspath $(PNR_DIR))/$(1)/flow
pnr_results  = $(call pnr_flow_dir,$(1))/results/asap7/$(1)/base
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
               OPENROAD_EXE=$(shell command -v laypnr) \
               MAX_CORES=$(PNR_THREADS) -j1

# Corner libraries for eqcheck, as the flow reads them
PNR_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_WC_LIBS  = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
               $(PNR_LIB_DIR)/asap7sc7p5t_$(group))
PNR_EQ_LIBS  = $(PNR_WC_LIBS) $(sort $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib))
PNR_CELL_LIBS = $(filter-out $(PNR_LIB_DIR)/fake%,$(PNR_EQ_LIBS))
PNR_MACRO_LIBS = $(filter $(PNR_LIB_DIR)/fake%,$(PNR_EQ_LIBS))

# One equivalence step: tools/eq_step.py writes the job, runs it and fails on
# anything but a proof
EQ_STEP = python3 tools/eq_step.py --threads $(PNR_THREADS) --wall $(EQ_WALL_S) --rss $(EQ_RSS_GB)

# The RTL against the synthesized netlist, unit by unit. A leaf unit is run
# through every input value by Poppy with the cell models (eq_leaf.py) in place
# of eqcheck. A unit of EQ_HINTED_MODULES takes as hints the stages of its
# module synthesized alone (unit_stages.tcl), within its wall budget. Mode
# replace holds each power-up of the netlist to one of the RTL, after
# EQ_RESET_CYCLES clocks of reset. Up to EQ_JOBS steps run side by side and
# share PNR_THREADS threads and EQ_UNITS_RSS_GB of memory. Under make -j each
# step beyond the first also takes a slot of that make.
EQ_RTL_SETTINGS = --set 'mode: replace' --set 'reset: {i_rst_n: 0}' \
                  --set 'reset_cycles: $(EQ_RESET_CYCLES)' --set 'golden_x: free' \
                  --set 'coarse_cells: true'
EQ_UNITS = python3 tools/eq_units.py --threads $(PNR_THREADS) --jobs $(EQ_JOBS) --wall $(EQ_WALL_S) \
           --rss $(EQ_UNITS_RSS_GB) --libs $(PNR_EQ_LIBS) --cell-models $(CELL_MODELS)
LEAF_BENCHES = $(wildcard dv/leaf/tb_*.sv)

# Netlist against netlist, gate to gate, with registers paired one to one: the
# flat netlist against the hierarchical one, and the routed netlist against
# the flat one. EQ_GATE_ENGINE=dsec runs yosys-abc's dsec for the second
# instead, for a block on which eqcheck fails to decide it.
EQ_GATE_SETTINGS_eqcheck = --libs $(PNR_EQ_LIBS) --set 'mode: strict'
EQ_GATE_SETTINGS_dsec    = --engine dsec --cell-libs $(PNR_CELL_LIBS) --macro-libs $(PNR_MACRO_LIBS)
EQ_GATE_SETTINGS = $(EQ_GATE_SETTINGS_$(EQ_GATE_ENGINE))

.PHONY: pnr

# Every block's chain side by side under one make -j of PNR_CORES slots, each
# step on one thread and one slot. Each unit step gets EQ_RSS_GB over
# PNR_CORES of memory, so the unit steps that hold slots at one time stay
# within EQ_RSS_GB. A block's two netlist-to-netlist steps get EQ_RSS_GB over
# EQ_GATE_SHARES (4 GB), because they take a minute or less, seldom meet those
# of another block, and the largest (qrd's flat step) peaks near 3 GB. Layouts take no more than their slot because the flow runs
# its stages one at a time.
pnr_share = $(shell awk 'BEGIN { printf "%.1f", $(1) / $(2) }')
PNR_SIDE_BY_SIDE = PNR_THREADS=1 \
                   EQ_UNITS_RSS_GB=$(call pnr_share,$(EQ_RSS_GB) * $(EQ_JOBS),$(PNR_CORES)) \
                   EQ_RSS_GB=$(call pnr_share,$(EQ_RSS_GB),$(EQ_GATE_SHARES))

# Layout and equivalence of every block, each to its end even where another
# fails or one of its own steps does, then the gate-level runs and the table of
# results; make pnr fails if any block or any criterion does
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_CORES) $(PNR_SIDE_BY_SIDE) \
	  $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(block)/eq/pass) || status=1; \
	for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_DIR)/$$block/eq/pass || { echo "pnr: $$block failed"; status=1; }; \
	done; \
	$(MAKE) --no-print-directory gatesim || { echo "pnr: gate-level run failed"; status=1; }; \
	$(MAKE) --no-print-directory gatesim-routed || { echo "pnr: routed gate-level run failed"; status=1; }; \
	python3 syn/pnr_report.py $(foreach block,$(PNR_BLOCKS),$(call pnr_flow_dir,$(block))) || status=1; \
	exit $$status

define pnr_block
$(PNR_DIR)/$(1)/synth/netlist.v: $(SYNTH_INPUTS) tools/design_inputs.tcl $(PNR_CONFIG)
	@test -n "$$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	rm -rf $(PNR_DIR)/$(1)/synth $(PNR_DIR)/$(1)/eq/pass
	mkdir -p $(PNR_DIR)/$(1)/synth
	SYNTH_LAYOUT=1 SYNTH_THREADS=$(PNR_THREADS) SYNTH_KEEP_MODULES="$$(call pnr_units,$(1))" \
		SYNTH_SHARED_MODULES="$$(call pnr_shared,$(1))" \
		/usr/bin/time -f "synthesis: %e s wall, %U s user, %M kB" \
		gatesyn tools/synth.tcl $$(call pnr_module,$(1)) $(PNR_DIR)/$(1)/synth $$(call pnr_params,$(1)) \
		> $(PNR_DIR)/$(1)/synth/synth.log 2>&1 || { tail -20 $(PNR_DIR)/$(1)/synth/synth.log; exit 1; }

# The flow writes 6_final.v before its last steps, so a failed run removes it
# and the next make pnr lays the block out again.
$(call pnr_results,$(1))/6_final.v: $(PNR_DIR)/$(1)/synth/netlist.v $(PNR_CONFIG) syn/pnr/reset_timing.tcl \
		syn/pnr/final_report.tcl syn/pnr/macro_columns.tcl
	rm -rf $(call pnr_flow_dir,$(1)) $(PNR_DIR)/$(1)/eq/gate $(PNR_DIR)/$(1)/eq/pass
	mkdir -p $(call pnr_flow_dir,$(1))
	/usr/bin/time -f "layout: %e s wall, %U s user, %M kB" \
		$(PNR_FLOW) BLOCK=$(1) WORK_HOME=$(call pnr_flow_dir,$(1)) \
		SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/netlist.v) \
		> $(call pnr_flow_dir,$(1))/flow.log 2>&1 || { tail -30 $(call pnr_flow_dir,$(1))/flow.log; rm -f $$@; exit 1; }

# Equivalence in three steps. The RTL against the hierarchical netlist, one
# kept module at a time, and the flat netlist against the hierarchical one
# need no layout. The flat netlist against the routed one is gate to gate,
# register by register. Each step leaves result.txt for the report, and pass
# only on a proof. The previous run's unit folder stays as units.last, so a
# module whose inputs and job have not changed keeps its proof.
$(PNR_DIR)/$(1)/eq/units/pass: $(PNR_DIR)/$(1)/synth/netlist.v tools/eq_units.py tools/eq_step.py \
		tools/unit_ref.tcl tools/unit_stages.tcl tools/eq_leaf.py $(LEAF_BENCHES)
	rm -rf $(PNR_DIR)/$(1)/eq/units.last $(PNR_DIR)/$(1)/eq/pass
	if [ -d $(PNR_DIR)/$(1)/eq/units ]; then mv $(PNR_DIR)/$(1)/eq/units $(PNR_DIR)/$(1)/eq/units.last; fi
	$(EQ_UNITS) --dir $(PNR_DIR)/$(1)/eq/units --reuse $(PNR_DIR)/$(1)/eq/units.last \
		--netlist $(PNR_DIR)/$(1)/synth/netlist_hier.v \
		--top $$(call pnr_module,$(1)) --params $$(call pnr_params,$(1)) --units $$(call pnr_units,$(1)) $$(call pnr_shared,$(1)) \
		--leaves $$(call pnr_leaves,$(1)) --own-stages-for $$(call pnr_hinted,$(1)) \
		$$(if $$(wildcard $(PNR_DIR)/$(1)/synth/stages),--hints $(PNR_DIR)/$(1)/synth/stages) $(EQ_RTL_SETTINGS)
	touch $$@

$(PNR_DIR)/$(1)/eq/flat/pass: $(PNR_DIR)/$(1)/synth/netlist.v tools/eq_step.py
	rm -rf $(PNR_DIR)/$(1)/eq/flat $(PNR_DIR)/$(1)/eq/pass
	$(EQ_STEP) --name flat_to_hierarchical --dir $(PNR_DIR)/$(1)/eq/flat --top $$(call pnr_module,$(1)) \
		--golden $(PNR_DIR)/$(1)/synth/netlist_hier.v --candidate $(PNR_DIR)/$(1)/synth/netlist.v \
		$(EQ_GATE_SETTINGS_eqcheck)
	touch $$@

$(PNR_DIR)/$(1)/eq/gate/pass: $(call pnr_results,$(1))/6_final.v $(PNR_DIR)/$(1)/synth/netlist.v \
		tools/eq_step.py tools/gate_aig.tcl
	rm -rf $(PNR_DIR)/$(1)/eq/gate $(PNR_DIR)/$(1)/eq/pass
	$(EQ_STEP) --name netlist_to_routed --dir $(PNR_DIR)/$(1)/eq/gate --top $$(call pnr_module,$(1)) \
		--golden $(PNR_DIR)/$(1)/synth/netlist.v --candidate $$< $(EQ_GATE_SETTINGS)
	touch $$@

$(PNR_DIR)/$(1)/eq/pass: $(PNR_DIR)/$(1)/eq/units/pass $(PNR_DIR)/$(1)/eq/flat/pass \
		$(PNR_DIR)/$(1)/eq/gate/pass
	touch $$@
endef

$(foreach block,$(PNR_BLOCKS) qrd2,$(eval $(call pnr_block,$(block))))

# Some units of one block alone, with the jobs of the unit step, in a folder
# that leaves the block's own verdict as it was. EQ_ONLY names each unit by its
# netlist module or as MODULE@NAME=VALUE, for instance
#   make eq-only EQ_BLOCK=qrd EQ_ONLY=ank_qrd_stage@STAGE=0 EQ_WALL_S=7200 EQ_RSS_GB=8 PNR_THREADS=2
# With EQ_OWN_STAGES=1 each unit's job also gets the stages of its module
# synthesized alone as hints, which guide the search through arithmetic such
# as the squarers of ank_qrd's stages.
EQ_BLOCK ?= qrd
EQ_ONLY  ?=
EQ_OWN_STAGES ?= 1

.PHONY: eq-only

eq-only: $(PNR_DIR)/$(EQ_BLOCK)/synth/netlist.v tools/unit_stages.tcl
	@test -n "$(EQ_ONLY)" || { echo "EQ_ONLY must name the units to prove"; exit 1; }
	$(EQ_UNITS) --dir $(PNR_DIR)/$(EQ_BLOCK)/eq/only --netlist $(PNR_DIR)/$(EQ_BLOCK)/synth/netlist_hier.v \
		--top $(call pnr_module,$(EQ_BLOCK)) --params $(call pnr_params,$(EQ_BLOCK)) \
		--units $(call pnr_units,$(EQ_BLOCK)) $(call pnr_shared,$(EQ_BLOCK)) --only $(EQ_ONLY) \
		--leaves $(call pnr_leaves,$(EQ_BLOCK)) \
		$(if $(filter 1,$(EQ_OWN_STAGES)),--own-stages) \
		$(if $(wildcard $(PNR_DIR)/$(EQ_BLOCK)/synth/stages),--hints $(PNR_DIR)/$(EQ_BLOCK)/synth/stages) \
		$(EQ_RTL_SETTINGS)

# Self-test of the equivalence steps.
#
# On tools/eq_selftest/eq_selftest.sv, a register without reset that synthesis
# drops in front of a RAM macro: a proof of the whole design in mode replace
# must pass and mode reset must find the first-clock difference, and the RTL
# step, the gate step and dsec must each find a planted fault (the first
# inverter made a buffer).
#
# On tools/eq_selftest/eq_unit_top.sv, two instances of one unit with unlike
# parameters, synthesized with the unit kept: the unit steps and the flat
# netlist against the hierarchical one must pass, and must each fail on a
# planted fault (an inverter made a buffer in a unit, in the top, and in the
# flat netlist, and the two units' modules swapped in the top).
#
# On the squarer leaf, synthesized alone: the run of every input value must
# pass, and must fail on a planted fault, on a missing netlist and on a run
# that is given no time.
EQ_SELFTEST_DIR = $(PNR_DIR)/eq_selftest
EQ_UNIT_SELFTEST = $(EQ_SELFTEST_DIR)/units
eq_expect = verdict=$$(sed -n 's/.* verdict=\([a-z]*\) .*/\1/p' $(EQ_SELFTEST_DIR)/$(1)/result.txt); \
            test "$$verdict" = $(2) || { echo "eq-selftest: $(1) gave '$$verdict', not $(2)"; exit 1; }
EQ_SELFTEST_UNITS = RTL_LISTS=tools/eq_selftest/units.f $(EQ_UNITS) --top eq_unit_top --units eq_unit_sum \
                    $(EQ_RTL_SETTINGS)
EQ_SELFTEST_LEAF = python3 tools/eq_leaf.py --module ank_qrd_square --cell-models $(CELL_MODELS)

.PHONY: eq-selftest

eq-selftest:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	rm -rf $(EQ_SELFTEST_DIR)
	mkdir -p $(EQ_SELFTEST_DIR) $(EQ_UNIT_SELFTEST)
	gatesyn tools/eq_selftest/synth.tcl $(EQ_SELFTEST_DIR)/synth > $(EQ_SELFTEST_DIR)/synth.log 2>&1 \
		|| { tail -20 $(EQ_SELFTEST_DIR)/synth.log; exit 1; }
	sed '0,/INVx1_ASAP7_75t_R/s//BUFx2_ASAP7_75t_R/' $(EQ_SELFTEST_DIR)/synth/netlist.v \
		> $(EQ_SELFTEST_DIR)/fault.v
	! cmp -s $(EQ_SELFTEST_DIR)/synth/netlist.v $(EQ_SELFTEST_DIR)/fault.v
	$(EQ_STEP) --name replace --dir $(EQ_SELFTEST_DIR)/replace --top eq_selftest \
		--golden $(EQ_SELFTEST_DIR)/synth/reference.v --boxes $(EQ_SELFTEST_DIR)/synth/reference.v.boxes \
		--candidate $(EQ_SELFTEST_DIR)/synth/netlist.v --hints $(EQ_SELFTEST_DIR)/synth/stages \
		--libs $(PNR_EQ_LIBS) $(EQ_RTL_SETTINGS) || true
	$(EQ_STEP) --name reset --dir $(EQ_SELFTEST_DIR)/reset --top eq_selftest \
		--golden $(EQ_SELFTEST_DIR)/synth/reference.v --boxes $(EQ_SELFTEST_DIR)/synth/reference.v.boxes \
		--candidate $(EQ_SELFTEST_DIR)/synth/netlist.v --hints $(EQ_SELFTEST_DIR)/synth/stages \
		--libs $(PNR_EQ_LIBS) $(subst mode: replace,mode: reset,$(EQ_RTL_SETTINGS)) || true
	$(EQ_STEP) --name replace_fault --dir $(EQ_SELFTEST_DIR)/replace_fault --top eq_selftest \
		--golden $(EQ_SELFTEST_DIR)/synth/reference.v --boxes $(EQ_SELFTEST_DIR)/synth/reference.v.boxes \
		--candidate $(EQ_SELFTEST_DIR)/fault.v --hints $(EQ_SELFTEST_DIR)/synth/stages \
		--libs $(PNR_EQ_LIBS) $(EQ_RTL_SETTINGS) || true
	$(EQ_STEP) --name gate_fault --dir $(EQ_SELFTEST_DIR)/gate_fault --top eq_selftest \
		--golden $(EQ_SELFTEST_DIR)/synth/netlist.v --candidate $(EQ_SELFTEST_DIR)/fault.v \
		$(EQ_GATE_SETTINGS_eqcheck) || true
	$(EQ_STEP) --name gate_fault_dsec --dir $(EQ_SELFTEST_DIR)/gate_fault_dsec --top eq_selftest \
		--golden $(EQ_SELFTEST_DIR)/synth/netlist.v --candidate $(EQ_SELFTEST_DIR)/fault.v \
		$(EQ_GATE_SETTINGS_dsec) || true
	RTL_LISTS=tools/eq_selftest/units.f SYNTH_LAYOUT=1 SYNTH_KEEP_MODULES=eq_unit_sum \
		gatesyn tools/synth.tcl eq_unit_top $(EQ_UNIT_SELFTEST) > $(EQ_UNIT_SELFTEST)/synth.log 2>&1 \
		|| { tail -20 $(EQ_UNIT_SELFTEST)/synth.log; exit 1; }
	python3 tools/eq_fault.py --invert eq_unit_sum $(EQ_UNIT_SELFTEST)/netlist_hier.v \
		$(EQ_UNIT_SELFTEST)/fault_unit.v
	python3 tools/eq_fault.py --invert eq_unit_top $(EQ_UNIT_SELFTEST)/netlist_hier.v \
		$(EQ_UNIT_SELFTEST)/fault_top.v
	python3 tools/eq_fault.py --swap eq_unit_top $(EQ_UNIT_SELFTEST)/netlist_hier.v \
		$(EQ_UNIT_SELFTEST)/fault_swap.v
	python3 tools/eq_fault.py --invert eq_unit_top $(EQ_UNIT_SELFTEST)/netlist.v \
		$(EQ_UNIT_SELFTEST)/fault_flat.v
	$(EQ_SELFTEST_UNITS) --dir $(EQ_SELFTEST_DIR)/units_clean --netlist $(EQ_UNIT_SELFTEST)/netlist_hier.v || true
	$(EQ_SELFTEST_UNITS) --dir $(EQ_SELFTEST_DIR)/units_fault_unit --netlist $(EQ_UNIT_SELFTEST)/fault_unit.v || true
	$(EQ_SELFTEST_UNITS) --dir $(EQ_SELFTEST_DIR)/units_fault_top --netlist $(EQ_UNIT_SELFTEST)/fault_top.v || true
	$(EQ_SELFTEST_UNITS) --dir $(EQ_SELFTEST_DIR)/units_fault_swap --netlist $(EQ_UNIT_SELFTEST)/fault_swap.v || true
	$(EQ_STEP) --name flat --dir $(EQ_SELFTEST_DIR)/flat --top eq_unit_top \
		--golden $(EQ_UNIT_SELFTEST)/netlist_hier.v --candidate $(EQ_UNIT_SELFTEST)/netlist.v \
		$(EQ_GATE_SETTINGS_eqcheck) || true
	$(EQ_STEP) --name flat_fault --dir $(EQ_SELFTEST_DIR)/flat_fault --top eq_unit_top \
		--golden $(EQ_UNIT_SELFTEST)/netlist_hier.v --candidate $(EQ_UNIT_SELFTEST)/fault_flat.v \
		$(EQ_GATE_SETTINGS_eqcheck) || true
	SYNTH_LAYOUT=1 gatesyn tools/synth.tcl ank_qrd_square $(EQ_SELFTEST_DIR)/leaf \
		> $(EQ_SELFTEST_DIR)/leaf.log 2>&1 || { tail -20 $(EQ_SELFTEST_DIR)/leaf.log; exit 1; }
	python3 tools/eq_fault.py --invert ank_qrd_square $(EQ_SELFTEST_DIR)/leaf/netlist_hier.v \
		$(EQ_SELFTEST_DIR)/leaf/fault.v
	$(EQ_SELFTEST_LEAF) --name leaf --dir $(EQ_SELFTEST_DIR)/leaf_clean \
		--candidate $(EQ_SELFTEST_DIR)/leaf/netlist_hier.v || true
	$(EQ_SELFTEST_LEAF) --name leaf_fault --dir $(EQ_SELFTEST_DIR)/leaf_fault \
		--candidate $(EQ_SELFTEST_DIR)/leaf/fault.v || true
	$(EQ_SELFTEST_LEAF) --name leaf_missing --dir $(EQ_SELFTEST_DIR)/leaf_missing \
		--candidate $(EQ_SELFTEST_DIR)/leaf/missing.v || true
	$(EQ_SELFTEST_LEAF) --name leaf_time --dir $(EQ_SELFTEST_DIR)/leaf_time \
		--candidate $(EQ_SELFTEST_DIR)/leaf/netlist_hier.v --wall 0 || true
	@$(call eq_expect,replace,equal)
	@$(call eq_expect,reset,different)
	@$(call eq_expect,replace_fault,different)
	@$(call eq_expect,gate_fault,different)
	@$(call eq_expect,gate_fault_dsec,different)
	@$(call eq_expect,units_clean,equal)
	@$(call eq_expect,units_fault_unit,different)
	@$(call eq_expect,units_fault_top,different)
	@$(call eq_expect,units_fault_swap,different)
	@$(call eq_expect,flat,equal)
	@$(call eq_expect,flat_fault,different)
	@$(call eq_expect,leaf_clean,equal)
	@$(call eq_expect,leaf_fault,different)
	@$(call eq_expect,leaf_missing,failed)
	@$(call eq_expect,leaf_time,failed)
	@echo "eq-selftest: all fifteen steps gave the expected verdict"
