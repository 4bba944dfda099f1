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
               ank_layer@STAGE=15$(EIGHT_SYNTH) ank_layer@STAGE=16$(EIGHT_SYNTH) \
               ank_llr$(EIGHT_SYNTH) ank_pilot$(EIGHT_SYNTH) ank_out$(EIGHT_SYNTH)
SYNTH_SUMMARY ?= $(SYNTH_DIR)/summary.txt

synth_name    = $(subst =,,$(subst @,_,$(1)))
synth_module  = $(firstword $(subst @, ,$(1)))
synth_params  = $(wordlist 2,99,$(subst @, ,$(1)))
SYNTH_RESULTS = $(foreach unit,$(SYNTH_UNITS),$(SYNTH_DIR)/$(call synth_name,$(unit))/synth.log)
SYNTH_INPUTS  = $(shell cat rtl/ank_core.f rtl/ank_mimo_s.f rtl/ank_mimo_j.f rtl/macros.f | grep -v '^-f' | sort -u) \
                syn/ank.sdc tools/synth.tcl

.PHONY: synth synth-eight

# Slow corner synthesis and timing, outside CI
synth: $(SYNTH_RESULTS)
	python3 tools/synth_summary.py --out $(SYNTH_SUMMARY) $(dir $(SYNTH_RESULTS))
	cat $(SYNTH_SUMMARY)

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
