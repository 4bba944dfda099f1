# Layout targets, included by the top-level Makefile after targets.mk
#
# Each block is synthesized by gatesyn with the layout settings of synth.tcl,
# laid out by the stock flow with laypnr in place of openroad, and its routed
# netlist proved against the RTL by eqcheck.

PNR_DIR     ?= $(BUILD)/pnr
PNR_BLOCKS  ?= mimo_s_small jobdma qrd
PNR_CONFIG   = syn/pnr/config.mk
PNR_CORES   ?= $(JOBS)
EQ_WALL_S   ?= 3600
EQ_RESET_CYCLES ?= 8
EQ_RSS_GB   ?= 12

pnr_module_mimo_s_small = ank_mimo_s
pnr_module_qrd          = ank_qrd
pnr_module_qrd2         = ank_qrd
pnr_module_jobdma       = ank_jobdma
pnr_params_mimo_s_small = N_ANT=2 QAM_MAX=1 KMAX=4
pnr_params_qrd          = N_ANT=4
pnr_params_qrd2         = N_ANT=2

# Stock flow with laypnr and the layout constraints
pnr_flow_dir = $(abspath $(PNR_DIR))/$(1)/flow
pnr_results  = $(call pnr_flow_dir,$(1))/results/asap7/$(1)/base
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
               OPENROAD_EXE=$(shell command -v laypnr) \
               MAX_CORES=$(PNR_CORES)

# The DMA's macros are placed by a script of their own
$(call pnr_results,jobdma)/6_final.v: syn/pnr/jobdma_macros.tcl

# Corner libraries for eqcheck, as the flow reads them
PNR_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_WC_LIBS  = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
               $(PNR_LIB_DIR)/asap7sc7p5t_$(group))
PNR_EQ_LIBS  = $(PNR_WC_LIBS) $(sort $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib))
comma := ,
space := $(subst ,, )

.PHONY: pnr

# Layout of every block, each to its end even where another fails, then the
# gate-level runs and the table of results; make pnr fails if any block or any
# criterion does
pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$block/eq/pass || { echo "pnr: $$block failed"; status=1; }; \
	done; \
	$(MAKE) --no-print-directory gatesim || { echo "pnr: gate-level run failed"; status=1; }; \
	$(MAKE) --no-print-directory gatesim-routed || { echo "pnr: routed gate-level run failed"; status=1; }; \
	python3 syn/pnr_report.py $(foreach block,$(PNR_BLOCKS),$(call pnr_flow_dir,$(block))) || status=1; \
	exit $$status

define pnr_block
$(PNR_DIR)/$(1)/synth/netlist.v: $(SYNTH_INPUTS)
	@test -n "$$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	rm -rf $(PNR_DIR)/$(1)/synth
	mkdir -p $(PNR_DIR)/$(1)/synth
	SYNTH_LAYOUT=1 SYNTH_THREADS=$(PNR_CORES) gatesyn tools/synth.tcl $(pnr_module_$(1)) \
		$(PNR_DIR)/$(1)/synth $(pnr_params_$(1)) > $(PNR_DIR)/$(1)/synth/synth.log 2>&1 \
		|| { tail -20 $(PNR_DIR)/$(1)/synth/synth.log; exit 1; }

$(call pnr_results,$(1))/6_final.v: $(PNR_DIR)/$(1)/synth/netlist.v $(PNR_CONFIG) syn/pnr/reset_timing.tcl \
		syn/pnr/final_report.tcl
	rm -rf $(call pnr_flow_dir,$(1)) $(PNR_DIR)/$(1)/eq
	mkdir -p $(call pnr_flow_dir,$(1))
	$(PNR_FLOW) BLOCK=$(1) WORK_HOME=$(call pnr_flow_dir,$(1)) \
		SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/synth/netlist.v) \
		> $(call pnr_flow_dir,$(1))/flow.log 2>&1 || { tail -30 $(call pnr_flow_dir,$(1))/flow.log; exit 1; }

# eqcheck takes no input in its working folder, so the files go one folder below
$(PNR_DIR)/$(1)/eq/pass: $(call pnr_results,$(1))/6_final.v
	rm -rf $(PNR_DIR)/$(1)/eq
	mkdir -p $(PNR_DIR)/$(1)/eq/in
	cp $(PNR_DIR)/$(1)/synth/reference.v $(PNR_DIR)/$(1)/synth/reference.v.boxes $$< $(PNR_DIR)/$(1)/eq/in/
	cp -r $(PNR_DIR)/$(1)/synth/stages $(PNR_DIR)/$(1)/eq/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/6_final.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(pnr_module_$(1))'"; \
	  echo "verilog_design2_top: '$(pnr_module_$(1))'"; \
	  echo "liberty_files: [$(subst $(space),$(comma) ,$(strip $(PNR_EQ_LIBS)))]"; \
	  echo "mode: reset"; \
	  echo "reset: {i_rst_n: 0}"; \
	  echo "reset_cycles: $(EQ_RESET_CYCLES)"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['i_clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(EQ_WALL_S)"; \
	  echo "budget_rss_gb: $(EQ_RSS_GB)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $(PNR_DIR)/$(1)/eq/job.yaml
	cd $(PNR_DIR)/$(1)/eq && eqcheck --config job.yaml > run.log 2>&1 \
		|| { tail -20 run.log; exit 1; }
	touch $$@
endef

$(foreach block,$(PNR_BLOCKS) qrd2,$(eval $(call pnr_block,$(block))))
