# Synthesis targets, included by the top-level Makefile after tools.mk

SYNTH_DIR     ?= $(BUILD)/synth
SYNTH_THREADS ?= $(JOBS)

# Units of the full build alone, the QRD at two antennas, the small build whole,
# the DMA, then the whole full-size tops. Parameters follow the module name
# after @, so ank_mcu@STAGE=7 is the MCU of stage 7.
SMALL_SYNTH  = @N_ANT=2@QAM_MAX=1@KMAX=4
SYNTH_UNITS ?= ank_regs ank_ingest ank_qrd ank_qrd@N_ANT=2 ank_rstore ank_rotate ank_prior_line \
               ank_mcu@STAGE=1 ank_mcu@STAGE=2 ank_mcu@STAGE=7 \
               ank_sorter ank_paths@STAGE=7 ank_layer@STAGE=7 \
               ank_llr ank_pilot ank_out ank_jobdma ank_mimo_s$(SMALL_SYNTH) ank_mimo_s ank_mimo_j

# The eight-stream build unit by unit, under make synth-eight. The whole
# eight-antenna top and ank_qrd@N_ANT=8 need far more memory than the rest
# (tools/README.rst), so run this list one unit at a time.
EIGHT_SYNTH  = @N_ANT=8
SYNTH_EIGHT ?= ank_regs$(EIGHT_SYNTH) ank_ingest$(EIGHT_SYNTH) ank_qrd$(EIGHT_SYNTH) \
               ank_rstore$(EIGHT_SYNTH) ank_rotate$(EIGHT_SYNTH) ank_prior_line$(EIGHT_SYNTH) \
               ank_layer@STAGE=1$(EIGHT_SYNTH) ank_layer@STAGE=2$(EIGHT_SYNTH) \
               ank_layer@STAGE=3$(EIGHT_SYNTH) ank_layer@STAGE=15$(EIGHT_SYNTH) \
               ank_layer@STAGE=16$(EIGHT_SYNTH) \
               ank_llr$(EIGHT_SYNTH) ank_pilot$(EIGHT_SYNTH) ank_out$(EIGHT_SYNTH)
SYNTH_SUMMARY ?= $(SYNTH_DIR)/summary.txt

# Split runs of the eight-stream build. An entry is UNIT:FILE, whose run reads
# syn/split/FILE.sdc after the release constraints, so that the ports named
# there take their share of the period. The letter before the first _ of FILE
# names the split, and make synth-split-E runs the entries of split E into
# build/synth/split/E/ with its table in build/synth/split/summary_E.txt.
SPLIT_DIR   ?= $(SYNTH_DIR)/split
SPLIT_EIGHT ?= ank_pilot$(EIGHT_SYNTH):E_pilot ank_rotate$(EIGHT_SYNTH):E_rotate \
               ank_layer@STAGE=1$(EIGHT_SYNTH):E_layer ank_layer@STAGE=3$(EIGHT_SYNTH):E_layer \
               ank_layer@STAGE=15$(EIGHT_SYNTH):E_layer ank_ingest$(EIGHT_SYNTH):E_ingest \
               ank_rstore$(EIGHT_SYNTH):E_rstore

synth_name    = $(subst =,,$(subst @,_,$(1)))
synth_module  = $(firstword $(subst @, ,$(1)))
synth_params  = $(wordlist 2,99,$(subst @, ,$(1)))
SYNTH_RESULTS = $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(call synth_name,$(unit))/synth.log)
SYNTH_INPUTS  = $(shell cat rtl/ank_core.f rtl/ank_mimo_s.f rtl/ank_mimo_j.f rtl/macros.f | grep -v '^-f' | sort -u) \
                rtl/ank_core.f rtl/ank_mimo_s.f rtl/ank_mimo_j.f rtl/macros.f \
                syn/ank.sdc tools/synth.tcl tools/design_inputs.tcl

split_unit    = $(firstword $(subst :, ,$(1)))
split_sdc     = syn/split/$(lastword $(subst :, ,$(1))).sdc
split_name    = $(firstword $(subst _, ,$(lastword $(subst :, ,$(1)))))
split_log     = $(SPLIT_DIR)/$(call split_name,$(1))/$(call synth_name,$(call split_unit,$(1)))/synth.log
split_logs    = $(foreach entry,$(SPLIT_EIGHT),$(if $(filter $(1),$(call split_name,$(entry))),$(call split_log,$(entry))))
SPLIT_NAMES   = $(sort $(foreach entry,$(SPLIT_EIGHT),$(call split_name,$(entry))))

.PHONY: synth synth-eight $(addprefix synth-split-,$(SPLIT_NAMES))

# Slow corner synthesis and timing, outside CI
synth: $(SYNTH_RESULTS)
	python3 tools/synth_summary.py --out $(SYNTH_SUMMARY) $(dir $(SYNTH_RESULTS))

synth-eight:
	$(MAKE) -j1 synth SYNTH_UNITS="$(SYNTH_EIGHT)" SYNTH_SUMMARY=$(SYNTH_DIR)/summary_eight.txt

define synth_unit
$(SYNTH_DIR)/$(call synth_name,$(1))/synth.log: $(SYNTH_INPUTS)
	@test -n "$$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	mkdir -p $$(@D)
	SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl $(call synth_module,$(1)) $$(@D) \
		$(call synth_params,$(1)) > $$@.part 2>&1 || { tail -20 $$@.part; exit 1; }
	mv $$@.part $$@
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_unit,$(unit))))

define split_unit_run
$(call split_log,$(1)): $(SYNTH_INPUTS) $(call split_sdc,$(1))
	@test -n "$$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts"; exit 1; }
	mkdir -p $$(@D)
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_SPLIT_SDC=$(call split_sdc,$(1)) gatesyn tools/synth.tcl \
		$(call synth_module,$(call split_unit,$(1))) $$(@D) $(call synth_params,$(call split_unit,$(1))) \
		> $$@.part 2>&1 || { tail -20 $$@.part; exit 1; }
	mv $$@.part $$@
endef

define split_target
synth-split-$(1): $(call split_logs,$(1))
	python3 tools/synth_summary.py --out $(SPLIT_DIR)/summary_$(1).txt $$(dir $$^)
endef

$(foreach entry,$(SPLIT_EIGHT),$(eval $(call split_unit_run,$(entry))))
$(foreach name,$(SPLIT_NAMES),$(eval $(call split_target,$(name))))
