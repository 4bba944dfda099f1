# One setting of the layout configuration, for pnr.mk:
#   make -s -f syn/pnr/config.mk -f tools/pnr_setting.mk BLOCK=B setting-NAME
# setting-params prints VERILOG_TOP_PARAMS as NAME=VALUE words.

setting_pairs = $(if $(1),$(firstword $(1))=$(word 2,$(1)) $(call setting_pairs,$(wordlist 3,$(words $(1)),$(1))))

setting-params:
	@echo '$(strip $(call setting_pairs,$(VERILOG_TOP_PARAMS)))'

setting-%:
	@echo '$(strip $($*))'
