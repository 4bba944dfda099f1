# Team tool commands, included by the top-level Makefile

# Simulator
SIM          ?= poppy sim
SIM_VERSION   = poppy --version
SIM_RANDOM    = --two-state=random:$(SEED) --two-state-module $(TOP)

# Build parameters of the small build
SMALL_PARAMS  = -G N_ANT=2 -G QAM_MAX=1 -G KMAX=4

# Macro models stay black boxes, so only their ports are read
MACRO_NAMES   = $(basename $(notdir $(file < rtl/macros.f)))
BLACKBOXES    = $(addprefix --blackbox ,$(MACRO_NAMES))

# Synthesis front end for make elab, full build then small build
ELAB_TOOL     = gatesyn
ELAB_CHECK    = gatesyn lint --top $(TOP) --rules chip --no-latches --no-async \
                --rising-only --no-three-state --portable $(BLACKBOXES) -f $(RTL_F)
ELAB          = { $(ELAB_CHECK) && $(ELAB_CHECK) $(SMALL_PARAMS); }
